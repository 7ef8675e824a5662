module olm_cfg_check
  import olm_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT
) ();

  localparam int unsigned SIDE_W = 64 * (CFG.num_layer + 1);

  if (CFG.sample_w != 16) begin : g_sample
    $error("olm_cfg_check: sample_w must be 16, the sample format of the streams");
  end

  if (CFG.gram_acc_w != 48 || CFG.mant_w != 24) begin : g_formats
    $error(
        "olm_cfg_check: gram_acc_w must be 48 and mant_w 24, the number formats of the weight path"
    );
  end

  if (CFG.num_ant != BEATS_PER_SC * CFG.ant_per_beat) begin : g_beats
    $error("olm_cfg_check: num_ant must be two beats of ant_per_beat antennas");
  end

  if (CFG.num_ant > 255) begin : g_hwcfg
    $error("olm_cfg_check: num_ant must fit the 8-bit antenna field of HWCFG");
  end

  if (CFG.ant_per_beat < 2 || (CFG.ant_per_beat & (CFG.ant_per_beat - 1)) != 0) begin : g_ant
    $error("olm_cfg_check: ant_per_beat must be a power of two of at least 2");
  end

  if (CFG.num_layer < 2 || CFG.num_layer > MAX_LAYER
      || (CFG.num_layer & (CFG.num_layer - 1)) != 0) begin : g_layer
    $error("olm_cfg_check: num_layer must be 2, 4, 8 or 16");
  end

  if (SIDE_W > CFG.num_ant * 2 * CFG.sample_w) begin : g_side
    $error(
        "olm_cfg_check: the uplink sideband row of num_layer + 1 words of 64 bits must fit one weight row of num_ant samples"
    );
  end

  if (CFG.max_prb < 1 || CFG.max_prb * SC_PER_PRB > 2 ** SC_W || CFG.max_prb >= 2 ** PRB_W) begin : g_prb
    $error(
        "olm_cfg_check: max_prb must be from 1 to 273 so that subcarrier and PRB fields hold it"
    );
  end

  if (CFG.prb_per_group != 4) begin : g_group
    $error("olm_cfg_check: prb_per_group must be 4");
  end

  if (olm_sizes(
          CFG
      ).max_group > 2 ** GROUP_W || CFG.ws_slots <= olm_sizes(
          CFG
      ).max_group) begin : g_slots
    $error(
        "olm_cfg_check: ws_slots must exceed the group count, and the group count must fit GROUP_W"
    );
  end

  if (CFG.dl_ws_slots < 2 * olm_sizes(CFG).max_group + 3) begin : g_dl_slots
    $error(
        "olm_cfg_check: dl_ws_slots must hold a current and a pending version of every group, one commit, one held slot and three frees in flight"
    );
  end

  if (CFG.num_job < 4 || CFG.num_job > 16 || (CFG.num_job & (CFG.num_job - 1)) != 0) begin : g_job
    $error("olm_cfg_check: num_job must be 4, 8 or 16");
  end

  if (CFG.dl_inflight_default < 1 || CFG.dl_inflight_default > CFG.num_job) begin : g_inflight
    $error("olm_cfg_check: dl_inflight_default must be from 1 to num_job");
  end

  if (CFG.out_fifo_depth < 4 || (CFG.out_fifo_depth & (CFG.out_fifo_depth - 1)) != 0) begin : g_fifo
    $error("olm_cfg_check: out_fifo_depth must be a power of two");
  end

endmodule
