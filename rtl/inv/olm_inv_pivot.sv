module olm_inv_pivot
  import olm_pkg::*;
  import olm_inv_pkg::*;
#(
    parameter  cfg_t       CFG = CFG_DEFAULT,
    localparam inv_sizes_t Z   = olm_inv_sizes(CFG)
) (
    input  logic                      clk,
    // the assertions sample the asynchronous reset in disable iff
    // verilator lint_off SYNCASYNCNET
    input  logic                      rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                      in_valid,
    input  logic signed [    M_W-1:0] in_mant,
    input  logic signed [    E_W-1:0] in_exp,
    input  thr_t                      in_thr,
    input  thr_t                      in_floor,
    input  logic        [  CTX_W-1:0] in_ctx,
    input  logic        [Z.row_w-1:0] in_row,
    output logic                      flag_valid,
    output logic                      flag,
    output logic        [  CTX_W-1:0] flag_ctx,
    output logic        [Z.row_w-1:0] flag_row,
    output logic                      d_valid,
    output ldl_pivot_t                d,
    output logic        [  CTX_W-1:0] d_ctx,
    output logic        [Z.row_w-1:0] d_row,
    output logic                      r_valid,
    output recip_t                    r,
    output logic        [  CTX_W-1:0] r_ctx,
    output logic        [Z.row_w-1:0] r_row
);

  localparam int unsigned ROW_W = Z.row_w;

  typedef struct packed {
    logic signed [Q_W-1:0] q;
    logic [CTX_W-1:0]      ctx;
    logic [ROW_W-1:0]      row;
  } tag_t;

  localparam logic signed [WEXP_W-1:0] Q_BIAS = -WEXP_W'(47 - M_W);

  // pivot aligned like the threshold
  logic        [       6:0] p_length;
  logic                     a_valid;
  logic                     a_nonpos;
  logic signed [WEXP_W-1:0] a_p_top;
  logic        [TNUM_W-1:0] a_p_aligned;
  thr_t                     a_thr;
  thr_t                     a_floor;
  logic        [ CTX_W-1:0] a_ctx;
  logic        [ ROW_W-1:0] a_row;

  assign p_length = bit_length(WIN_W'(unsigned'(in_mant)));

  always_ff @(posedge clk) begin
    a_nonpos    <= in_mant <= 0;
    a_p_top     <= WEXP_W'(in_exp) + WEXP_W'(p_length);
    a_p_aligned <= TNUM_W'(unsigned'(in_mant)) << (7'(TNUM_W) - p_length);
    a_thr       <= in_thr;
    a_floor     <= in_floor;
    a_ctx       <= in_ctx;
    a_row       <= in_row;
  end

  // flag below t, clamp below the floor, both positive when the pivot is
  logic           below;
  logic           clamp;
  logic           stage_valid;
  logic [M_W-1:0] stage_f;
  tag_t           stage_tag;
  tag_t           out_tag;
  logic [    4:0] out_shift;

  assign below = a_nonpos || (a_p_top < a_thr.top)
              || (a_p_top == a_thr.top && a_p_aligned < a_thr.aligned);
  assign clamp = a_nonpos || (a_p_top < a_floor.top)
              || (a_p_top == a_floor.top && a_p_aligned < a_floor.aligned);

  logic signed [   WEXP_W-1:0] d_top;
  logic signed [LDL_EXP_W-1:0] stage_exp;

  assign d_top = clamp ? a_floor.top : a_p_top;

  always_ff @(posedge clk) begin
    stage_f       <= clamp ? a_floor.aligned[TNUM_W-1-:M_W] : a_p_aligned[TNUM_W-1-:M_W];
    stage_exp     <= LDL_EXP_W'(d_top - WEXP_W'(M_W));
    stage_tag.q   <= Q_W'(Q_BIAS - d_top);
    stage_tag.ctx <= a_ctx;
    stage_tag.row <= a_row;
    flag          <= below;
    flag_ctx      <= a_ctx;
    flag_row      <= a_row;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid     <= 1'b0;
      stage_valid <= 1'b0;
    end else begin
      a_valid     <= in_valid;
      stage_valid <= a_valid;
    end
  end

  assign flag_valid = stage_valid;

  // the clamped pivot as the reciprocal unit takes it
  assign d_valid = stage_valid;
  assign d = '{exp: stage_exp, mant: stage_f};
  assign d_ctx = stage_tag.ctx;
  assign d_row = stage_tag.row;

  // The compare takes two stages and the reciprocal unit skips its normalizing stage, so r is
  // ready ten cycles after in_valid, as the schedule expects.
  olm_recip #(
      .tag_t     (tag_t),
      .NORMALIZED(1'b1)
  ) u_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (stage_valid),
      .in_x     (stage_f),
      .in_tag   (stage_tag),
      .out_valid(r_valid),
      .out_mant (r.g),
      .out_shift(out_shift),
      .out_tag  (out_tag)
  );

  assign r.q   = out_tag.q;
  assign r_ctx = out_tag.ctx;
  assign r_row = out_tag.row;

`ifndef SYNTHESIS
  a_thr_normalized :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> in_thr.aligned[TNUM_W-1]);
  a_floor_normalized :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> in_floor.aligned[TNUM_W-1]);
  a_normalized :
  assert property (@(posedge clk) disable iff (!rst_n) stage_valid |-> stage_f[M_W-1]);
  a_no_shift :
  assert property (@(posedge clk) disable iff (!rst_n) r_valid |-> out_shift == '0);
`endif

endmodule
