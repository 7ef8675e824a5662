module olm_inv_pivot
  import olm_inv_pkg::*;
(
    input  logic                     clk,
    // the assertions sample the asynchronous reset in disable iff
    // verilator lint_off SYNCASYNCNET
    input  logic                     rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                     in_valid,
    input  logic signed [   M_W-1:0] in_mant,
    input  logic signed [   E_W-1:0] in_exp,
    input  logic        [TNUM_W-1:0] in_tnum,
    input  logic        [ CTX_W-1:0] in_ctx,
    input  logic        [ ROW_W-1:0] in_row,
    output logic                     flag_valid,
    output logic                     flag,
    output logic        [ CTX_W-1:0] flag_ctx,
    output logic        [ ROW_W-1:0] flag_row,
    output logic                     r_valid,
    output recip_t                   r,
    output logic        [ CTX_W-1:0] r_ctx,
    output logic        [ ROW_W-1:0] r_row
);

  typedef struct packed {
    logic signed [Q_W-1:0] q;
    logic [CTX_W-1:0]      ctx;
    logic [ROW_W-1:0]      row;
  } tag_t;

  localparam logic signed [WEXP_W-1:0] TNUM_EXP = -WEXP_W'(2 * M_W - 2);

  logic        [       6:0] p_length;
  logic        [       6:0] t_length;
  logic signed [WEXP_W-1:0] p_top;
  logic signed [WEXP_W-1:0] t_top;
  logic        [TNUM_W-1:0] p_aligned;
  logic        [TNUM_W-1:0] t_aligned;
  logic                     below;
  logic signed [WEXP_W-1:0] k;
  logic                     stage_valid;
  logic        [   M_W-1:0] stage_f;
  tag_t                     stage_tag;
  tag_t                     out_tag;
  logic        [       4:0] out_shift;

  // compare the pivot with t = tnum * 2^-46, both positive when the pivot is
  assign p_length  = bit_length(WIN_W'(unsigned'(in_mant)));
  assign t_length  = bit_length(WIN_W'(in_tnum));
  assign p_top     = WEXP_W'(in_exp) + WEXP_W'(p_length);
  assign t_top     = WEXP_W'(t_length) + TNUM_EXP;
  assign p_aligned = TNUM_W'(unsigned'(in_mant)) << (7'(TNUM_W) - p_length);
  assign t_aligned = in_tnum << (7'(TNUM_W) - t_length);
  assign below     = (in_mant <= 0) || (p_top < t_top) || (p_top == t_top && p_aligned < t_aligned);
  assign k         = below ? t_top - WEXP_W'(M_W) : p_top - WEXP_W'(M_W);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
    end else begin
      stage_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    stage_f       <= below ? t_aligned[TNUM_W-1-:M_W] : p_aligned[TNUM_W-1-:M_W];
    stage_tag.q   <= Q_W'(-WEXP_W'(47) - k);
    stage_tag.ctx <= in_ctx;
    stage_tag.row <= in_row;
    flag          <= below;
    flag_ctx      <= in_ctx;
    flag_row      <= in_row;
  end

  assign flag_valid = stage_valid;

  olm_recip #(
      .tag_t(tag_t)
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
  a_tnum_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> in_tnum != '0);
  a_normalized :
  assert property (@(posedge clk) disable iff (!rst_n) stage_valid |-> stage_f[M_W-1]);
  a_no_shift :
  assert property (@(posedge clk) disable iff (!rst_n) r_valid |-> out_shift == '0);
`endif

endmodule
