module olm_inv_harness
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
    }
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                     [23:0] pivot_thr,
    input  logic                            cmd_valid,
    output logic                            cmd_ready,
    input  olm_cfg#(CFG)::inv_cmd_t         cmd,
    output logic                            rsp_valid,
    input  logic                            rsp_ready,
    output olm_cfg#(CFG)::inv_rsp_t         rsp,
    input  logic                            a_valid,
    output logic                            a_ready,
    input  olm_cfg#(CFG)::arow_t            a,
    output logic                            ainv_valid,
    input  logic                            ainv_ready,
    output olm_cfg#(CFG)::ainv_row_t        ainv,
    output olm_cfg#(CFG)::ldl_t             ainv_ldl
);

  olm_inv #(
      .CFG(CFG)
  ) u_inv (
      .clk       (clk),
      .rst_n     (rst_n),
      .pivot_thr (pivot_thr),
      .cmd_valid (cmd_valid),
      .cmd_ready (cmd_ready),
      .cmd       (cmd),
      .rsp_valid (rsp_valid),
      .rsp_ready (rsp_ready),
      .rsp       (rsp),
      .a_valid   (a_valid),
      .a_ready   (a_ready),
      .a         (a),
      .ainv_valid(ainv_valid),
      .ainv_ready(ainv_ready),
      .ainv      (ainv),
      .ainv_ldl  (ainv_ldl)
  );

endmodule
