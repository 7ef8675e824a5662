module olm_top_cover
  import olm_pkg::*;
  import olm_kbest_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    localparam sizes_t SZ = olm_sizes(CFG),
    localparam int unsigned KL = SZ.kbest_layers
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          soft_rst,
    input ctrl_t                         ctrl,
    input logic                          s_ul_ant_tvalid,
    input ul_ant_user_t                  s_ul_ant_tuser,
    input logic                          s_ce_tvalid,
    input ce_user_t                      s_ce_tuser,
    input logic                          s_ce_tlast,
    input logic                          m_ul_layer_tvalid,
    input logic                          m_ul_layer_tready,
    input olm_cfg#(CFG)::ul_layer_user_t m_ul_layer_tuser,
    input logic                          m_ul_layer_tlast,
    input logic                          s_dl_layer_tvalid,
    input dl_layer_user_t                s_dl_layer_tuser,
    input logic                          dl_valid,
    input dl_tag_t                       dl_tag,
    input logic                          m_dl_ant_tvalid,
    input logic                          m_dl_ant_tready,
    input dl_ant_user_t                  m_dl_ant_tuser,
    input logic                          m_dl_ant_tlast,
    input logic                          s_apb_psel,
    input logic                   [11:0] s_apb_paddr,
    input logic                          s_apb_pwrite,
    input logic                          s_apb_penable,
    input logic                          s_apb_pready,
    input logic                          s_apb_pslverr,
    input ing_evt_t                      ing_evt,
    input seq_evt_t                      seq_evt,
    input ulap_evt_t                     ulap_evt,
    input olm_cfg#(CFG)::dlap_evt_t      dlap_evt,
    input dl_sw_evt_t                    dl_sw_evt,
    input logic                          ws_ul_timeout,

    input logic                                          kbest_rec_valid,
    input logic                        [QUEUE_IDX_W-1:0] kbest_rec_index,
    input mods_t                                         kbest_rec_mods,
    input logic                                          kbest_in_valid,
    input logic                        [QUEUE_IDX_W-1:0] kbest_in_index,
    input logic                                          kbest_in_used,
    input logic                        [   LAYERS_W-1:0] kbest_in_layers,
    input logic                                          kbest_llr_valid,
    input logic                        [  SURVIVORS-1:0] kbest_llr_surv,
    input metric_t                     [  SURVIVORS-1:0] kbest_llr_metric,
    input olm_kbest_types#(KL)::path_t [  SURVIVORS-1:0] kbest_llr_path,
    input mod_e                        [         KL-1:0] kbest_llr_mod,
    input logic                        [   LAYERS_W-1:0] kbest_llr_layers,
    input logic                                          kbest_out_valid
);

  localparam int unsigned SPACING_W = $clog2(DL_OCC_SPACING + 1);
  localparam int unsigned HALF_SLOTS = 1 << (SLOT_W - 1);
  localparam int unsigned HALF_TIME = SYM_TIME_MOD / 2;
  localparam int unsigned WAIT_W = 8;
  localparam logic [11:0] WINDOW_FIRST = 12'h400;
  localparam logic [11:0] WINDOW_LAST = 12'h84C;
  localparam logic [11:0] ALLOC_CTRL_ADDR = 12'h040;

  typedef olm_cfg#(CFG)::ul_layer_user_t ul_layer_user_t;

  ul_layer_user_t user;
  logic           accepted;
  dl_ant_user_t   dl_user;
  logic           dl_accepted;

  assign user        = m_ul_layer_tuser;
  assign accepted    = m_ul_layer_tvalid && m_ul_layer_tready;
  assign dl_user     = m_dl_ant_tuser;
  assign dl_accepted = m_dl_ant_tvalid && m_dl_ant_tready;

  function automatic logic slot_newer(logic [SLOT_W-1:0] slot, logic [SLOT_W-1:0] than);
    logic [SLOT_W-1:0] delta;
    delta = slot - than;
    return (delta != '0) && (delta < SLOT_W'(HALF_SLOTS));
  endfunction

  function automatic logic [SYM_TIME_W-1:0] time_add(logic [SYM_TIME_W-1:0] a,
                                                     logic [SYM_TIME_W-1:0] b);
    logic [SYM_TIME_W:0] sum;
    sum = a + b;
    return (sum >= (SYM_TIME_W + 1)'(SYM_TIME_MOD)) ? SYM_TIME_W'(sum - SYM_TIME_MOD) :
        SYM_TIME_W'(sum);
  endfunction

  function automatic logic [SYM_TIME_W-1:0] time_sub(logic [SYM_TIME_W-1:0] a,
                                                     logic [SYM_TIME_W-1:0] b);
    return (a >= b) ? a - b : SYM_TIME_W'(a + SYM_TIME_MOD - b);
  endfunction

  function automatic logic [SYM_TIME_W-1:0] sym_time(logic [SLOT_W-1:0] slot,
                                                     logic [SYM_W-1:0] symbol);
    return SYM_TIME_W'((SYM_TIME_W + 4)'(slot) * SYM_PER_SLOT + symbol);
  endfunction

  // downlink occurrences at the precoding input
  logic               dl_start;
  logic               occ_valid;
  logic [GROUP_W-1:0] occ_group;
  logic [  SYM_W-1:0] occ_symbol;
  logic [ SLOT_W-1:0] occ_slot;
  logic               occ_retired;
  logic [   SC_W-1:0] last_subc;
  logic               dl_retire;

  assign dl_start = dl_valid && (!occ_valid || dl_tag.grp_first || (dl_tag.group != occ_group) ||
                                 (dl_tag.symbol != occ_symbol) || (dl_tag.slot != occ_slot));
  assign last_subc = SC_W'(ctrl.n_prb) * SC_W'(SC_PER_PRB) - 1'b1;
  assign dl_retire = seq_evt.retire && (seq_evt.dir == DIR_DL);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occ_valid   <= 1'b0;
      occ_group   <= '0;
      occ_symbol  <= '0;
      occ_slot    <= '0;
      occ_retired <= 1'b0;
    end else if (dl_start) begin
      occ_valid   <= 1'b1;
      occ_group   <= dl_tag.group;
      occ_symbol  <= dl_tag.symbol;
      occ_slot    <= dl_tag.slot;
      occ_retired <= 1'b0;
    end else if (dl_retire && occ_valid && (seq_evt.group == occ_group)) begin
      occ_retired <= 1'b1;
    end
  end

  // slot boundaries seen at the data ports
  logic              ul_accept;
  logic              dl_accept;
  logic              dl_accept_q;
  logic              ul_cause;
  logic              dl_cause;
  logic [SLOT_W-1:0] boundary_slot;
  logic [SLOT_W-1:0] table_slot  [3];
  logic              table_valid [3];

  assign ul_accept = s_ul_ant_tvalid && ctrl.enable && !soft_rst &&
      (s_ul_ant_tuser.subc <= last_subc);
  assign dl_accept = s_dl_layer_tvalid && ctrl.enable && !soft_rst && !dl_accept_q &&
      (s_dl_layer_tuser.subc <= last_subc);
  assign ul_cause = ul_accept &&
      (!table_valid[0] || slot_newer(s_ul_ant_tuser.slot, table_slot[0]));
  assign dl_cause = dl_accept &&
      (!table_valid[0] || slot_newer(s_dl_layer_tuser.slot, table_slot[0]));
  assign boundary_slot = (!ul_cause ||
                          (dl_cause && slot_newer(s_dl_layer_tuser.slot, s_ul_ant_tuser.slot))) ?
      s_dl_layer_tuser.slot : s_ul_ant_tuser.slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dl_accept_q <= 1'b0;
      for (int index = 0; index < 3; index++) begin
        table_slot[index]  <= '0;
        table_valid[index] <= 1'b0;
      end
    end else begin
      dl_accept_q <= dl_accept;
      if (ul_cause || dl_cause) begin
        table_slot[0]  <= boundary_slot;
        table_valid[0] <= 1'b1;
        for (int index = 1; index < 3; index++) begin
          table_slot[index]  <= table_slot[index-1];
          table_valid[index] <= table_valid[index-1];
        end
      end
    end
  end

  // first beats of CE groups at the port
  logic ce_first;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ce_first <= 1'b1;
    end else if (soft_rst) begin
      ce_first <= 1'b1;
    end else if (s_ce_tvalid) begin
      ce_first <= s_ce_tlast;
    end
  end

  // Downlink versions, tracked from the counted SRS groups and the occurrences. An SRS group
  // counts at its last CE beat unless a drop of a downlink group is reported three to five
  // cycles later. Occurrences are taken two cycles after the precoding input, so that an SRS
  // group reaches the tracker before every occurrence whose first beat was presented in the same
  // cycle as its last CE beat or later.
  localparam int unsigned COUNT_DELAY = 6;
  localparam int unsigned DROP_SPAN = 3;
  localparam int unsigned OCC_DELAY = 2;
  localparam int unsigned GROUP_SLOTS = 1 << GROUP_W;

  logic [ COUNT_DELAY-1:0] srs_last;
  logic [     GROUP_W-1:0] srs_group    [COUNT_DELAY];
  logic [  SYM_TIME_W-1:0] srs_time     [COUNT_DELAY];
  logic [   DROP_SPAN-1:0] dl_drop_seen;
  ce_user_t                ce_head;
  ce_user_t                ce_user;
  logic                    srs_count;
  logic [     GROUP_W-1:0] count_group;
  logic [  SYM_TIME_W-1:0] count_time;
  logic [   OCC_DELAY-1:0] occ_start_pipe;
  dl_tag_t                 occ_tag_pipe [OCC_DELAY];
  logic                    occ_start;
  dl_tag_t                 occ_tag;
  logic                    pend_valid   [GROUP_SLOTS];
  logic [  SYM_TIME_W-1:0] pend_time    [GROUP_SLOTS];
  logic [  SYM_TIME_W-1:0] occ_time;
  logic [  SYM_TIME_W-1:0] activation;
  logic                    due;
  logic                    promote;
  logic                    promote_late;
  logic                    prev_occ_valid;
  logic [      SLOT_W-1:0] prev_occ_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ce_head <= '0;
    end else if (s_ce_tvalid && ce_first) begin
      ce_head <= s_ce_tuser;
    end
  end

  assign ce_user = ce_first ? s_ce_tuser : ce_head;
  assign srs_count = srs_last[COUNT_DELAY-1] && (dl_drop_seen == '0);
  assign count_group = srs_group[COUNT_DELAY-1];
  assign count_time = srs_time[COUNT_DELAY-1];
  assign occ_start = occ_start_pipe[OCC_DELAY-1];
  assign occ_tag = occ_tag_pipe[OCC_DELAY-1];
  assign occ_time = sym_time(occ_tag.slot, occ_tag.symbol);
  assign activation = time_add(pend_time[occ_tag.group], SYM_TIME_W'(ctrl.dl_switch));
  assign due = pend_valid[occ_tag.group] &&
      (time_sub(occ_time, activation) < SYM_TIME_W'(HALF_TIME));
  assign promote = occ_start && due;
  // a gap of at least one whole slot without layer beats before the promoting occurrence
  assign promote_late = promote && prev_occ_valid &&
      (occ_tag.slot - prev_occ_slot >= SLOT_W'(2)) && slot_newer(occ_tag.slot, prev_occ_slot);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      srs_last       <= '0;
      dl_drop_seen   <= '0;
      occ_start_pipe <= '0;
      prev_occ_valid <= 1'b0;
      prev_occ_slot  <= '0;
      for (int index = 0; index < COUNT_DELAY; index++) begin
        srs_group[index] <= '0;
        srs_time[index]  <= '0;
      end
      for (int index = 0; index < OCC_DELAY; index++) begin
        occ_tag_pipe[index] <= '0;
      end
      for (int group = 0; group < GROUP_SLOTS; group++) begin
        pend_valid[group] <= 1'b0;
        pend_time[group]  <= '0;
      end
    end else begin
      srs_last <= {srs_last[COUNT_DELAY-2:0],
                   s_ce_tvalid && s_ce_tlast && ce_user.dir && ctrl.enable && !soft_rst};
      dl_drop_seen <= {dl_drop_seen[DROP_SPAN-2:0], ing_evt.ce_drop && (ing_evt.ce_dir == DIR_DL)};
      srs_group[0] <= ce_user.group;
      srs_time[0] <= sym_time(ce_user.slot, ce_user.symbol);
      for (int index = 1; index < COUNT_DELAY; index++) begin
        srs_group[index] <= srs_group[index-1];
        srs_time[index]  <= srs_time[index-1];
      end
      occ_start_pipe <= {occ_start_pipe[OCC_DELAY-2:0], dl_start};
      if (occ_start) begin
        prev_occ_valid <= 1'b1;
        prev_occ_slot  <= occ_tag.slot;
      end
      occ_tag_pipe[0] <= dl_tag;
      for (int index = 1; index < OCC_DELAY; index++) begin
        occ_tag_pipe[index] <= occ_tag_pipe[index-1];
      end
      if (soft_rst) begin
        for (int group = 0; group < GROUP_SLOTS; group++) begin
          pend_valid[group] <= 1'b0;
        end
      end else begin
        if (promote) begin
          pend_valid[occ_tag.group] <= 1'b0;
        end
        if (srs_count) begin
          pend_valid[count_group] <= 1'b1;
          pend_time[count_group]  <= count_time;
        end
      end
    end
  end

  // occurrences made missing by the spacing rule
  logic [SPACING_W-1:0] since_fetch;
  logic                 fetch_seen;
  logic                 spaced_out;

  assign spaced_out = dl_start && (dl_tag.layers != '0) && fetch_seen &&
      (since_fetch < SPACING_W'(DL_OCC_SPACING));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_fetch <= '0;
      fetch_seen  <= 1'b0;
    end else if (soft_rst) begin
      since_fetch <= '0;
      fetch_seen  <= 1'b0;
    end else if (dl_start && (dl_tag.layers != '0) && !spaced_out) begin
      since_fetch <= SPACING_W'(1);
      fetch_seen  <= 1'b1;
    end else if (since_fetch != SPACING_W'(DL_OCC_SPACING)) begin
      since_fetch <= since_fetch + 1'b1;
    end
  end

  // window transfers held by the shadow copy
  logic [WAIT_W-1:0] access_waits;
  logic              window_access;

  assign window_access = s_apb_psel && s_apb_penable &&
      (((s_apb_paddr >= WINDOW_FIRST) && (s_apb_paddr <= WINDOW_LAST + 12'd3)) ||
       (s_apb_pwrite && (s_apb_paddr[11:2] == ALLOC_CTRL_ADDR[11:2])));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_waits <= '0;
    end else if (!s_apb_psel || !s_apb_penable || s_apb_pready) begin
      access_waits <= '0;
    end else if (access_waits != '1) begin
      access_waits <= access_waits + 1'b1;
    end
  end

  // uplink occurrences at the antenna port, kept until their outputs leave
  // at CFG_DEFAULT an occurrence 24 to 50 cycles after the one before is loaded only when that one
  // started clear
  localparam int unsigned SC_PER_GROUP = SC_PER_PRB * CFG.prb_per_group;
  localparam int unsigned SHORT_GAP_FIRST = 24;
  localparam int unsigned SHORT_GAP_LAST = 50;
  localparam int unsigned SINCE_W = 6;
  localparam int unsigned KEPT = 8;
  localparam logic FULL_SIZE = (CFG == CFG_DEFAULT);

  typedef struct packed {
    logic               valid;
    logic [SLOT_W-1:0]  slot;
    logic [SYM_W-1:0]   symbol;
    logic [GROUP_W-1:0] group;
    logic               short_gap;
    logic               after_partial;
  } ul_occ_t;

  logic [ GROUP_W-1:0] ul_group;
  logic [ GROUP_W-1:0] ul_last_group;
  logic                ul_partial;
  logic                ul_start;
  ul_occ_t             ul_occ;
  ul_occ_t             ul_new;
  logic [ SINCE_W-1:0] ul_since;
  ul_occ_t             ul_kept      [KEPT];
  logic [$clog2(KEPT)-1:0] ul_kept_next;
  logic [ GROUP_W-1:0] out_group;
  logic                out_seen;
  logic [  SLOT_W-1:0] out_slot;
  logic [   SYM_W-1:0] out_symbol;
  logic [ GROUP_W-1:0] out_group_q;
  logic                out_start;
  logic                out_short_gap;
  logic                out_after_partial;
  logic                out_weights;

  assign ul_group = GROUP_W'(s_ul_ant_tuser.subc / SC_W'(SC_PER_GROUP));
  assign ul_last_group = GROUP_W'((ctrl.n_prb - 1'b1) / PRB_W'(CFG.prb_per_group));
  assign ul_partial = (ctrl.n_prb % PRB_W'(CFG.prb_per_group)) != '0;
  assign ul_start = ul_accept && (!ul_occ.valid || (ul_group != ul_occ.group) ||
                                  (s_ul_ant_tuser.symbol != ul_occ.symbol) ||
                                  (s_ul_ant_tuser.slot != ul_occ.slot));

  always_comb begin
    ul_new = '0;
    ul_new.valid = 1'b1;
    ul_new.slot = s_ul_ant_tuser.slot;
    ul_new.symbol = s_ul_ant_tuser.symbol;
    ul_new.group = ul_group;
    ul_new.short_gap = ul_occ.valid && (ul_since >= SINCE_W'(SHORT_GAP_FIRST)) &&
        (ul_since <= SINCE_W'(SHORT_GAP_LAST));
    ul_new.after_partial = ul_occ.valid && ul_partial && (ul_occ.group == ul_last_group) &&
        (ul_group == '0);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ul_occ       <= '0;
      ul_since     <= '0;
      ul_kept_next <= '0;
      for (int index = 0; index < KEPT; index++) begin
        ul_kept[index] <= '0;
      end
    end else begin
      if (ul_since != '1) begin
        ul_since <= ul_since + 1'b1;
      end
      if (soft_rst) begin
        ul_occ.valid <= 1'b0;
      end else if (ul_start) begin
        ul_occ                <= ul_new;
        ul_since              <= SINCE_W'(1);
        ul_kept[ul_kept_next] <= ul_new;
        ul_kept_next          <= ul_kept_next + 1'b1;
      end
    end
  end

  // first output of each occurrence, looked up among the kept ones
  assign out_group = GROUP_W'(user.subc / SC_W'(SC_PER_GROUP));
  assign out_start = accepted && (!out_seen || (out_group != out_group_q) ||
                                  (user.symbol != out_symbol) || (user.slot != out_slot));
  assign out_weights = user.ver.valid && !user.flags[FLAG_MISSING];

  always_comb begin
    out_short_gap = 1'b0;
    out_after_partial = 1'b0;
    for (int index = 0; index < KEPT; index++) begin
      if (ul_kept[index].valid && (ul_kept[index].slot == user.slot) &&
          (ul_kept[index].symbol == user.symbol) && (ul_kept[index].group == out_group)) begin
        out_short_gap = ul_kept[index].short_gap;
        out_after_partial = ul_kept[index].after_partial;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_seen    <= 1'b0;
      out_slot    <= '0;
      out_symbol  <= '0;
      out_group_q <= '0;
    end else if (accepted) begin
      out_seen    <= 1'b1;
      out_slot    <= user.slot;
      out_symbol  <= user.symbol;
      out_group_q <= out_group;
    end
  end

  // K-best search
  // Each subcarrier is followed from the input of olm_kbest to its output with the detector that
  // olm_ulapply chose for it. The last level reads the queue entry in cycle 5 KL - 2, and the LLR
  // stage limits the metric differences in cycle KBEST_DEPTH - 2.
  localparam int unsigned READ_LAST = 5 * KL - 2;
  localparam int unsigned LLR_CYCLE = KBEST_DEPTH - 2;

  typedef struct packed {
    logic                   valid;
    logic [QUEUE_IDX_W-1:0] index;
    logic                   used;
    logic [LAYERS_W-1:0]    layers;
    mods_t                  mods;
  } search_t;

  mods_t   queue_mods [QUEUE_DEPTH];
  search_t search_in;
  search_t search_q   [1:KBEST_DEPTH];
  search_t search_out;
  logic    two_records;
  logic    clip_positive;
  logic    clip_negative;

  function automatic logic search_mod(search_t search, mod_e mod);
    logic found;
    found = 1'b0;
    for (int layer = 0; layer < KL; layer++) begin
      if ((layer < int'(search.layers)) && (search.mods[layer] == mod)) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  always_comb begin
    search_in        = '0;
    search_in.valid  = kbest_in_valid;
    search_in.index  = kbest_in_index;
    search_in.used   = kbest_in_used;
    search_in.layers = kbest_in_layers;
    search_in.mods   = queue_mods[kbest_in_index];
  end

  assign search_out = search_q[KBEST_DEPTH];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int cycle = 1; cycle <= KBEST_DEPTH; cycle++) begin
        search_q[cycle] <= '0;
      end
    end else begin
      search_q[1] <= search_in;
      for (int cycle = 2; cycle <= KBEST_DEPTH; cycle++) begin
        search_q[cycle] <= search_q[cycle-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (kbest_rec_valid) begin
      queue_mods[kbest_rec_index] <= kbest_rec_mods;
    end
  end

  // a subcarrier whose entry differs from one that a subcarrier in the pipeline still reads
  always_comb begin
    two_records = 1'b0;
    for (int cycle = 1; cycle <= READ_LAST; cycle++) begin
      if (kbest_in_valid && search_q[cycle].valid &&
          (search_q[cycle].index != kbest_in_index)) begin
        two_records = 1'b1;
      end
    end
  end

  // Survivor 1 is the best survivor on the far side of every label bit in which it differs from
  // survivor 0, so when its metric distance exceeds LLR_CLIP each such LLR is limited, positive
  // where survivor 0 has the bit at 0.
  always_comb begin
    logic signed [METRIC_W:0] distance;
    logic        [       3:0] bits_first;
    logic        [       3:0] bits_second;
    clip_positive = 1'b0;
    clip_negative = 1'b0;
    bits_first = '0;
    bits_second = '0;
    distance = (METRIC_W + 1)'($signed(kbest_llr_metric[1])) -
        (METRIC_W + 1)'($signed(kbest_llr_metric[0]));
    if (kbest_llr_valid && search_q[LLR_CYCLE].used && (ctrl.llr_clip != '0) &&
        kbest_llr_surv[1] && (distance > $signed((METRIC_W + 1)'(ctrl.llr_clip)))) begin
      for (int level = 0; level < KL; level++) begin
        if (level < int'(kbest_llr_layers)) begin
          bits_first = coord_bits(kbest_llr_path[0].point[level].re, kbest_llr_mod[level]);
          bits_second = coord_bits(kbest_llr_path[1].point[level].re, kbest_llr_mod[level]);
          clip_positive |= |(~bits_first & bits_second);
          clip_negative |= |(bits_first & ~bits_second);
          bits_first = coord_bits(kbest_llr_path[0].point[level].im, kbest_llr_mod[level]);
          bits_second = coord_bits(kbest_llr_path[1].point[level].im, kbest_llr_mod[level]);
          clip_positive |= |(~bits_first & bits_second);
          clip_negative |= |(bits_first & ~bits_second);
        end
      end
    end
  end

  // detector of the occurrence before, at the output port
  logic out_prev_weights;
  logic out_prev_llr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_prev_weights <= 1'b0;
      out_prev_llr     <= 1'b0;
    end else if (accepted) begin
      out_prev_weights <= out_weights;
      out_prev_llr     <= user.flags[FLAG_LLR];
    end
  end

  // Uplink groups marked K-best that were accepted as linear jobs, by group and slot. The
  // sideband of such a job has det at 0, so its outputs are found by the version's slot.
  logic [GROUP_W-1:0] ul_ce_group;
  logic [ SLOT_W-1:0] ul_ce_slot;
  logic               linear_valid [GROUP_SLOTS];
  logic [ SLOT_W-1:0] linear_slot  [GROUP_SLOTS];
  logic               linear_output;

  assign linear_output = out_start && out_weights && !user.flags[FLAG_LLR] &&
      linear_valid[out_group] && (user.ver.slot == linear_slot[out_group]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ul_ce_group <= '0;
      ul_ce_slot  <= '0;
      for (int group = 0; group < GROUP_SLOTS; group++) begin
        linear_valid[group] <= 1'b0;
        linear_slot[group]  <= '0;
      end
    end else begin
      if (s_ce_tvalid && s_ce_tlast && (ce_user.dir == DIR_UL)) begin
        ul_ce_group <= ce_user.group;
        ul_ce_slot  <= ce_user.slot;
      end
      if (soft_rst) begin
        for (int group = 0; group < GROUP_SLOTS; group++) begin
          linear_valid[group] <= 1'b0;
        end
      end else if (ing_evt.kbest_linear) begin
        linear_valid[ul_ce_group] <= 1'b1;
        linear_slot[ul_ce_group]  <= ul_ce_slot;
      end else if (ing_evt.kbest_accept) begin
        linear_valid[ul_ce_group] <= 1'b0;
      end
    end
  end

  // output occurrences
  c_out_weights :
  cover property (@(posedge clk) accepted && user.ver.valid);
  c_out_missing :
  cover property (@(posedge clk) accepted && user.flags[0]);
  c_out_zero_layers :
  cover property (@(posedge clk) accepted && !user.ver.valid && !user.flags[0]);
  c_out_pivot :
  cover property (@(posedge clk) accepted && user.flags[1]);
  c_out_saturation :
  cover property (@(posedge clk) accepted && user.flags[2]);
  c_out_second_dmrs :
  cover property (@(posedge clk) accepted && user.ver.valid && user.ver.idx);
  c_out_slot_wrap :
  cover property (@(posedge clk)
      accepted && user.ver.valid && (user.ver.slot == '1) && (user.slot == '0));
  c_out_tlast_273 :
  cover property (@(posedge clk) accepted && m_ul_layer_tlast && (user.subc == SC_W'(3275)));
  c_out_short_gap_weights :
  cover property (@(posedge clk) FULL_SIZE && out_start && out_weights && out_short_gap);
  c_out_after_partial_weights :
  cover property (@(posedge clk) out_start && out_weights && out_after_partial);

  // output backpressure
  c_out_held :
  cover property (@(posedge clk) m_ul_layer_tvalid && !m_ul_layer_tready);
  c_fifo_drop :
  cover property (@(posedge clk) ulap_evt.fifo_drop);

  // CE drop causes
  c_ce_no_slot :
  cover property (@(posedge clk) ing_evt.ce_drop && (ing_evt.ce_cause == CE_NO_SLOT));
  c_ce_length :
  cover property (@(posedge clk) ing_evt.ce_drop && (ing_evt.ce_cause == CE_LENGTH));
  c_ce_symbol :
  cover property (@(posedge clk) ing_evt.ce_drop && (ing_evt.ce_cause == CE_SYMBOL));
  c_ce_late :
  cover property (@(posedge clk) ing_evt.ce_drop && (ing_evt.ce_cause == CE_LATE));
  c_ce_disabled :
  cover property (@(posedge clk) ing_evt.ce_drop && (ing_evt.ce_cause == CE_DISABLED));
  c_ce_group :
  cover property (@(posedge clk) ing_evt.ce_drop && (ing_evt.ce_cause == CE_GROUP));

  // CE drops of downlink groups
  c_ce_dl_drop :
  cover property (@(posedge clk) ing_evt.ce_drop && (ing_evt.ce_dir == DIR_DL));
  c_ce_dl_no_slot :
  cover property (@(posedge clk)
      ing_evt.ce_drop && (ing_evt.ce_dir == DIR_DL) && (ing_evt.ce_cause == CE_NO_SLOT));
  c_ce_dl_length :
  cover property (@(posedge clk)
      ing_evt.ce_drop && (ing_evt.ce_dir == DIR_DL) && (ing_evt.ce_cause == CE_LENGTH));

  // uplink framing
  c_ul_drop :
  cover property (@(posedge clk) ing_evt.ul_drop);
  c_ul_framing :
  cover property (@(posedge clk) ing_evt.ul_framing);
  c_ul_length :
  cover property (@(posedge clk) ing_evt.ul_length);
  c_ul_lone :
  cover property (@(posedge clk) ing_evt.ul_lone);

  // weights
  c_pivot_event :
  cover property (@(posedge clk) seq_evt.retire && seq_evt.pivot);
  c_hold_timeout :
  cover property (@(posedge clk) ws_ul_timeout);

  // resets under traffic
  c_rst_n_in_traffic :
  cover property (@(posedge clk) !rst_n && s_ul_ant_tvalid);
  c_soft_reset_in_traffic :
  cover property (@(posedge clk) soft_rst && s_ul_ant_tvalid);
  c_soft_reset_offered_beat :
  cover property (@(posedge clk) soft_rst && m_ul_layer_tvalid && !m_ul_layer_tready);

  // K-best search
  c_kbest_llr_clip_positive :
  cover property (@(posedge clk) clip_positive);
  c_kbest_llr_clip_negative :
  cover property (@(posedge clk) clip_negative);
  c_kbest_queue_wrap :
  cover property (@(posedge clk)
      kbest_rec_valid && (kbest_rec_index == QUEUE_IDX_W'(QUEUE_DEPTH - 1)));
  c_kbest_two_records :
  cover property (@(posedge clk) two_records);
  c_kbest_layers_1 :
  cover property (@(posedge clk) kbest_out_valid && search_out.used && (search_out.layers == 1));
  c_kbest_layers_2 :
  cover property (@(posedge clk) kbest_out_valid && search_out.used && (search_out.layers == 2));
  c_kbest_layers_3 :
  cover property (@(posedge clk)
      (KL >= 3) && kbest_out_valid && search_out.used && (search_out.layers == 3));
  c_kbest_layers_4 :
  cover property (@(posedge clk)
      (KL >= 4) && kbest_out_valid && search_out.used && (search_out.layers == 4));
  c_kbest_qpsk :
  cover property (@(posedge clk)
      kbest_out_valid && search_out.used && search_mod(search_out, MOD_QPSK));
  c_kbest_qam16 :
  cover property (@(posedge clk)
      kbest_out_valid && search_out.used && search_mod(search_out, MOD_QAM16));
  c_kbest_qam64 :
  cover property (@(posedge clk)
      kbest_out_valid && search_out.used && search_mod(search_out, MOD_QAM64));
  c_kbest_qam256 :
  cover property (@(posedge clk)
      kbest_out_valid && search_out.used && search_mod(search_out, MOD_QAM256));
  c_kbest_after_linear :
  cover property (@(posedge clk)
      out_start && out_seen && out_weights && user.flags[FLAG_LLR] && out_prev_weights &&
      !out_prev_llr);
  c_linear_after_kbest :
  cover property (@(posedge clk)
      out_start && out_seen && out_weights && !user.flags[FLAG_LLR] && out_prev_weights &&
      out_prev_llr);
  c_kbest_linear_job :
  cover property (@(posedge clk) ing_evt.kbest_linear);
  c_kbest_linear_output :
  cover property (@(posedge clk) (SZ.num_layer > KBEST_MAX_LAYERS) && linear_output);

  // downlink outputs
  c_dl_out_weights :
  cover property (@(posedge clk) dl_accepted && (dl_user.ver != '0));
  c_dl_out_srs_slot_before :
  cover property (@(posedge clk) dl_accepted && (dl_user.ver != '0) && (dl_user.ver.slot != dl_user.slot));
  c_dl_out_missing :
  cover property (@(posedge clk) dl_accepted && dl_user.flags[0]);
  c_dl_out_zero_layers :
  cover property (@(posedge clk) dl_accepted && (dl_user.ver == '0) && !dl_user.flags[0]);
  c_dl_out_pivot :
  cover property (@(posedge clk) dl_accepted && dl_user.flags[1]);
  c_dl_out_tlast_273 :
  cover property (@(posedge clk)
      dl_accepted && m_dl_ant_tlast && dl_user.half && (dl_user.subc == SC_W'(3275)));
  c_dl_out_held :
  cover property (@(posedge clk) m_dl_ant_tvalid && !m_dl_ant_tready);
  c_dl_fifo_drop :
  cover property (@(posedge clk) dlap_evt.fifo_drop);
  c_dl_saturation :
  cover property (@(posedge clk) dlap_evt.sat_count != '0);
  c_dl_out_tlast_early :
  cover property (@(posedge clk) dl_accepted && m_dl_ant_tlast && (dl_user.subc != last_subc));

  // downlink weights
  c_dl_retire :
  cover property (@(posedge clk) dl_retire);
  c_dl_pivot_event :
  cover property (@(posedge clk) dl_retire && seq_evt.pivot);
  c_dl_commit_in_occurrence :
  cover property (@(posedge clk) dl_valid && !dl_start && occ_retired);

  // downlink switch
  c_dl_promote :
  cover property (@(posedge clk) dl_sw_evt.promote);
  c_dl_promote_after_gap :
  cover property (@(posedge clk) promote_late);
  c_dl_cancel_before_activation :
  cover property (@(posedge clk) dl_sw_evt.cancel);
  c_dl_spacing_missing :
  cover property (@(posedge clk) spaced_out);

  // slot boundaries and tables
  c_boundary_ul :
  cover property (@(posedge clk) ul_cause && !dl_cause && table_valid[0]);
  c_boundary_dl :
  cover property (@(posedge clk) dl_cause && !ul_cause && table_valid[0]);
  c_boundary_both :
  cover property (@(posedge clk) ul_cause && dl_cause);
  c_boundary_slot_wrap :
  cover property (@(posedge clk)
      (ul_cause || dl_cause) && table_valid[0] && (boundary_slot < table_slot[0]));
  c_ce_two_slots_behind :
  cover property (@(posedge clk)
      s_ce_tvalid && ce_first && table_valid[2] && (s_ce_tuser.slot == table_slot[2]) &&
      (table_slot[0] - s_ce_tuser.slot == SLOT_W'(2)));
  c_dl_beat_older_slot :
  cover property (@(posedge clk)
      dl_accept && table_valid[0] && slot_newer(table_slot[0], s_dl_layer_tuser.slot));

  // shadow copy
  c_window_held :
  cover property (@(posedge clk) window_access && (access_waits >= WAIT_W'(2)));

  // downlink framing
  c_dl_drop :
  cover property (@(posedge clk) ing_evt.dl_drop);
  c_dl_framing :
  cover property (@(posedge clk) ing_evt.dl_framing);
  c_dl_overflow :
  cover property (@(posedge clk) ing_evt.dl_overflow);

  // downlink resets under traffic
  c_dl_rst_n_in_traffic :
  cover property (@(posedge clk) !rst_n && s_dl_layer_tvalid);
  c_dl_soft_reset_in_traffic :
  cover property (@(posedge clk) soft_rst && s_dl_layer_tvalid);
  c_dl_soft_reset_offered_beat :
  cover property (@(posedge clk) soft_rst && m_dl_ant_tvalid && !m_dl_ant_tready);
  c_dl_soft_reset_offered_half0 :
  cover property (@(posedge clk) soft_rst && m_dl_ant_tvalid && !m_dl_ant_tready && !dl_user.half);

  // register access
  c_apb_error :
  cover property (@(posedge clk) s_apb_psel && s_apb_penable && s_apb_pready && s_apb_pslverr);

endmodule

bind olm_top olm_top_cover #(
    .CFG(CFG)
) u_cover (
    .clk              (clk),
    .rst_n            (rst_n),
    .soft_rst         (soft_rst),
    .ctrl             (ctrl),
    .s_ul_ant_tvalid  (s_ul_ant_tvalid),
    .s_ul_ant_tuser   (s_ul_ant_tuser),
    .s_ce_tvalid      (s_ce_tvalid),
    .s_ce_tuser       (s_ce_tuser),
    .s_ce_tlast       (s_ce_tlast),
    .m_ul_layer_tvalid(m_ul_layer_tvalid),
    .m_ul_layer_tready(m_ul_layer_tready),
    .m_ul_layer_tuser (m_ul_layer_tuser),
    .m_ul_layer_tlast (m_ul_layer_tlast),
    .s_dl_layer_tvalid(s_dl_layer_tvalid),
    .s_dl_layer_tuser (s_dl_layer_tuser),
    .dl_valid         (dl_valid),
    .dl_tag           (dl_beat.tag),
    .m_dl_ant_tvalid  (m_dl_ant_tvalid),
    .m_dl_ant_tready  (m_dl_ant_tready),
    .m_dl_ant_tuser   (m_dl_ant_tuser),
    .m_dl_ant_tlast   (m_dl_ant_tlast),
    .s_apb_psel       (s_apb_psel),
    .s_apb_paddr      (s_apb_paddr),
    .s_apb_pwrite     (s_apb_pwrite),
    .s_apb_penable    (s_apb_penable),
    .s_apb_pready     (s_apb_pready),
    .s_apb_pslverr    (s_apb_pslverr),
    .ing_evt          (ing_evt),
    .seq_evt          (seq_evt),
    .ulap_evt         (ulap_evt),
    .dlap_evt         (dlap_evt),
    .dl_sw_evt        (dl_sw_evt),
    .ws_ul_timeout    (ws_ul_timeout),
    .kbest_rec_valid  (u_ulapply.u_kbest.rec_valid),
    .kbest_rec_index  (u_ulapply.u_kbest.rec_index),
    .kbest_rec_mods   (u_ulapply.u_kbest.rec_mods),
    .kbest_in_valid   (u_ulapply.u_kbest.in_valid),
    .kbest_in_index   (u_ulapply.u_kbest.in_index),
    .kbest_in_used    (u_ulapply.kbest_on),
    .kbest_in_layers  (u_ulapply.out_side.layers),
    .kbest_llr_valid  (u_ulapply.u_kbest.u_llr.in_valid),
    .kbest_llr_surv   (u_ulapply.u_kbest.u_llr.surv_valid),
    .kbest_llr_metric (u_ulapply.u_kbest.u_llr.surv_metric),
    .kbest_llr_path   (u_ulapply.u_kbest.u_llr.surv_path),
    .kbest_llr_mod    (u_ulapply.u_kbest.u_llr.mod),
    .kbest_llr_layers (u_ulapply.u_kbest.u_llr.layers),
    .kbest_out_valid  (u_ulapply.u_kbest.out_valid)
);
