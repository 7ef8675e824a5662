module olm_inv_fv
  import olm_pkg::*;
#(
    localparam cfg_t CFG = CFG_DEFAULT
) (
    input logic                           clk,
    input logic                           rst_in_n,
    input logic                    [23:0] pivot_thr,
    input logic                           cmd_valid,
    input olm_cfg#(CFG)::inv_cmd_t        cmd,
    input logic                           rsp_ready,
    input logic                           a_valid,
    input olm_cfg#(CFG)::arow_t           a,
    input logic                           ainv_ready
);

  // reset in the first cycle, later whenever the solver chooses
  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  assign rst_n = !init_q && rst_in_n;

  // outputs are left open, so only the control cone of the properties is kept
  logic                      cmd_ready;
  logic                      rsp_valid;
  olm_cfg #(CFG)::inv_rsp_t  rsp;
  logic                      a_ready;
  logic                      ainv_valid;
  olm_cfg #(CFG)::ainv_row_t ainv;
  olm_cfg #(CFG)::ldl_t      ainv_ldl;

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
