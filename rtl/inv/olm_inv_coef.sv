module olm_inv_coef
  import olm_inv_pkg::*;
(
    input  logic                  clk,
    input  cf_t                   s,
    input  logic signed [  M_W:0] g_re,
    input  logic signed [  M_W:0] g_im,
    input  logic signed [Q_W-1:0] q,
    input  logic                  zero,
    output cf_t                   c
);

  localparam int unsigned P_W = 2 * M_W + 1;

  logic signed [   P_W-1:0] p_re1;
  logic signed [   P_W-1:0] p_im1;
  logic signed [WEXP_W-1:0] w1;
  logic                     zero1;
  logic signed [   P_W-1:0] p_re2;
  logic signed [   P_W-1:0] p_im2;
  cf_scale_t                scale2;

  // product with the signed reciprocal mantissa, negated before the product where needed
  always_ff @(posedge clk) begin
    p_re1 <= P_W'(s.re) * P_W'(g_re);
    p_im1 <= P_W'(s.im) * P_W'(g_im);
    w1    <= WEXP_W'(s.e) + WEXP_W'(q);
    zero1 <= zero;
  end

  // length search, exponent and shift
  always_ff @(posedge clk) begin
    p_re2 <= p_re1;
    p_im2 <= p_im1;
    scale2 <= cf_scale(
        w1, cf_length(WIN_W'(p_re1), WIN_W'(p_im1)), zero1 || (p_re1 == '0 && p_im1 == '0)
    );
  end

  // the lanes register c, one copy each
  assign c = cf_apply(WIN_W'(p_re2), WIN_W'(p_im2), scale2);

endmodule
