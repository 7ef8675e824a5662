module olm_gram_harness
  import olm_pkg::*;
#(
    // the reduced configuration, or the default one, with LAYERS layers where it is not 0
    parameter bit REDUCED = 1'b1,
    parameter int unsigned LAYERS = 0,
    localparam cfg_t BASE = REDUCED ? CFG_REDUCED : CFG_DEFAULT,
    localparam cfg_t CFG = '{
        num_ant: BASE.num_ant,
        ant_per_beat: BASE.ant_per_beat,
        num_layer: (LAYERS == 0) ? BASE.num_layer : LAYERS,
        sample_w: BASE.sample_w,
        max_prb: BASE.max_prb,
        prb_per_group: BASE.prb_per_group,
        num_job: BASE.num_job,
        gram_acc_w: BASE.gram_acc_w,
        mant_w: BASE.mant_w,
        ws_slots: BASE.ws_slots,
        dl_ws_slots: BASE.dl_ws_slots,
        out_fifo_depth: BASE.out_fifo_depth,
        dl_inflight_default: BASE.dl_inflight_default,
        kbest_layers: BASE.kbest_layers,
        kbest_survivors: BASE.kbest_survivors,
        kbest_children: BASE.kbest_children
    },
    localparam sizes_t SZ = olm_sizes(CFG)
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         cmd_valid,
    output logic                                         cmd_ready,
    input  olm_cfg#(CFG)::gram_cmd_t                     cmd,
    output logic                                         rsp_valid,
    input  logic                                         rsp_ready,
    output olm_cfg#(CFG)::gram_rsp_t                     rsp,
    output logic                                         hb_req_valid,
    input  logic                                         hb_req_ready,
    output logic                     [   SZ.hbuf_aw-1:0] hb_req_addr,
    input  logic                                         hb_rsp_valid,
    input  logic                     [SZ.ant_beat_w-1:0] hb_rsp_data,
    output logic                                         a_valid,
    input  logic                                         a_ready,
    output olm_cfg#(CFG)::arow_t                         a
);

  olm_gram #(
      .CFG(CFG)
  ) u_gram (
      .clk         (clk),
      .rst_n       (rst_n),
      .cmd_valid   (cmd_valid),
      .cmd_ready   (cmd_ready),
      .cmd         (cmd),
      .rsp_valid   (rsp_valid),
      .rsp_ready   (rsp_ready),
      .rsp         (rsp),
      .hb_req_valid(hb_req_valid),
      .hb_req_ready(hb_req_ready),
      .hb_req_addr (hb_req_addr),
      .hb_rsp_valid(hb_rsp_valid),
      .hb_rsp_data (hb_rsp_data),
      .a_valid     (a_valid),
      .a_ready     (a_ready),
      .a           (a)
  );

endmodule
