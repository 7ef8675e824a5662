module olm_inv_lane
  import olm_inv_pkg::*;
(
    input  logic clk,
    input  cf_t  a,
    input  cf_t  c,
    input  cf_t  b,
    output cf_t  y
);

  localparam int unsigned P_W = 2 * M_W + 1;
  localparam int unsigned HALF_W = M_W / 2;
  localparam int unsigned HP_W = M_W + HALF_W + 1;
  localparam int unsigned D_W = 12;
  localparam int unsigned A_POS = WIN_W - 2 - M_W;
  localparam int unsigned P_POS = WIN_W - 2 - P_W;
  localparam logic signed [D_W-1:0] LIMIT = D_W'(WIN_W);

  cf_t                      a0;
  cf_t                      c0;
  cf_t                      b0;

  logic signed [  HALF_W:0] b_re_high;
  logic signed [  HALF_W:0] b_im_high;
  logic signed [  HALF_W:0] b_re_low;
  logic signed [  HALF_W:0] b_im_low;
  logic signed [  HP_W-1:0] rr1       [2];
  logic signed [  HP_W-1:0] ii1       [2];
  logic signed [  HP_W-1:0] ri1       [2];
  logic signed [  HP_W-1:0] ir1       [2];
  cf_t                      a1;
  logic signed [   D_W-1:0] ep1;
  logic                     bypass1;

  logic signed [   P_W-1:0] p_re2;
  logic signed [   P_W-1:0] p_im2;
  cf_t                      a2;
  logic signed [   D_W-1:0] ep2;
  logic signed [   D_W-1:0] d2;
  logic                     bypass2;

  logic        [       6:0] a_shift;
  logic        [       6:0] p_shift;
  logic signed [ WIN_W-1:0] xa_re3;
  logic signed [ WIN_W-1:0] xa_im3;
  logic signed [ WIN_W-1:0] xp_re3;
  logic signed [ WIN_W-1:0] xp_im3;
  logic signed [WEXP_W-1:0] w3;
  cf_t                      a3;
  logic                     bypass3;

  logic signed [ WIN_W-1:0] x_re4;
  logic signed [ WIN_W-1:0] x_im4;
  logic signed [WEXP_W-1:0] w4;
  cf_t                      a4;
  logic                     bypass4;
  logic signed [ WIN_W-1:0] x_re5;
  logic signed [ WIN_W-1:0] x_im5;
  cf_t                      a5;
  logic                     bypass5;
  cf_scale_t                scale5;

  // The coefficient of a row unit feeds 16 lanes, so every lane registers its own copy before
  // the multiply. Each product is formed in two halves of b, added in the next stage.
  always_ff @(posedge clk) begin
    a0 <= a;
    c0 <= c;
    b0 <= b;
  end

  assign b_re_high = (HALF_W + 1)'($signed(b0.re[M_W-1:HALF_W]));
  assign b_im_high = (HALF_W + 1)'($signed(b0.im[M_W-1:HALF_W]));
  assign b_re_low  = $signed({1'b0, b0.re[HALF_W-1:0]});
  assign b_im_low  = $signed({1'b0, b0.im[HALF_W-1:0]});

  always_ff @(posedge clk) begin
    rr1[1]  <= HP_W'(c0.re * b_re_high);
    rr1[0]  <= HP_W'(c0.re * b_re_low);
    ii1[1]  <= HP_W'(c0.im * b_im_high);
    ii1[0]  <= HP_W'(c0.im * b_im_low);
    ri1[1]  <= HP_W'(c0.re * b_im_high);
    ri1[0]  <= HP_W'(c0.re * b_im_low);
    ir1[1]  <= HP_W'(c0.im * b_re_high);
    ir1[0]  <= HP_W'(c0.im * b_re_low);
    a1      <= a0;
    ep1     <= D_W'(c0.e) + D_W'(b0.e);
    bypass1 <= (c0.re == '0 && c0.im == '0) || (b0.re == '0 && b0.im == '0);
  end

  always_ff @(posedge clk) begin
    d2      <= ep1 - D_W'(a1.e) + D_W'(P_W - M_W);
    p_re2   <= ((P_W'(rr1[1]) - P_W'(ii1[1])) <<< HALF_W) + P_W'(rr1[0]) - P_W'(ii1[0]);
    p_im2   <= ((P_W'(ri1[1]) + P_W'(ir1[1])) <<< HALF_W) + P_W'(ri1[0]) + P_W'(ir1[0]);
    a2      <= a1;
    ep2     <= ep1;
    bypass2 <= bypass1;
  end

  // alignment: the larger bound sits at the top of the window
  assign a_shift = (d2 > 0) ? ((d2 > LIMIT) ? 7'(WIN_W) : 7'(d2)) : 7'd0;
  assign p_shift = (d2 < 0) ? ((d2 < -LIMIT) ? 7'(WIN_W) : 7'(-d2)) : 7'd0;

  always_ff @(posedge clk) begin
    xa_re3  <= (WIN_W'(a2.re) <<< A_POS) >>> a_shift;
    xa_im3  <= (WIN_W'(a2.im) <<< A_POS) >>> a_shift;
    xp_re3  <= (WIN_W'(p_re2) <<< P_POS) >>> p_shift;
    xp_im3  <= (WIN_W'(p_im2) <<< P_POS) >>> p_shift;
    w3      <= (d2 >= 0) ? WEXP_W'(ep2) - WEXP_W'(P_POS) : WEXP_W'(a2.e) - WEXP_W'(A_POS);
    a3      <= a2;
    bypass3 <= bypass2;
  end

  // sum
  always_ff @(posedge clk) begin
    x_re4   <= xa_re3 + xp_re3;
    x_im4   <= xa_im3 + xp_im3;
    w4      <= w3;
    a4      <= a3;
    bypass4 <= bypass3;
  end

  // length search, exponent and shift
  always_ff @(posedge clk) begin
    x_re5   <= x_re4;
    x_im5   <= x_im4;
    scale5  <= cf_scale(w4, cf_length(x_re4, x_im4), x_re4 == '0 && x_im4 == '0);
    a5      <= a4;
    bypass5 <= bypass4;
  end

  // shift and exponent limits
  always_ff @(posedge clk) begin
    y <= bypass5 ? a5 : cf_apply(x_re5, x_im5, scale5);
  end

endmodule
