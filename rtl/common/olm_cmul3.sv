module olm_cmul3 #(
    parameter  int unsigned AW = 16,
    parameter  int unsigned BW = 16,
    localparam int unsigned PW = AW + BW + 1
) (
    input  logic                 clk,
    input  logic                 en,
    input  logic signed [AW-1:0] a_re,
    input  logic signed [AW-1:0] a_im,
    input  logic signed [BW-1:0] b_re,
    input  logic signed [BW-1:0] b_im,
    output logic signed [PW-1:0] p_re,
    output logic signed [PW-1:0] p_im
);

  // three products: k1 = b_re (a_re + a_im), k2 = a_re (b_im - b_re), k3 = a_im (b_re + b_im)
  // latency 4: operand register, partial products, partial sums, output adders
  localparam int unsigned LO_W = BW / 2;
  localparam int unsigned HI1_W = BW - LO_W;
  localparam int unsigned HI23_W = BW + 1 - LO_W;

  logic signed [         AW:0] a_sum;
  logic signed [         BW:0] b_dif;
  logic signed [         BW:0] b_sum;
  logic signed [       AW-1:0] a_re_q;
  logic signed [       AW-1:0] a_im_q;
  logic signed [       BW-1:0] b_re_q;
  logic signed [   AW+HI1_W:0] k1_hi;
  logic signed [  AW+LO_W+1:0] k1_lo;
  logic signed [AW+HI23_W-1:0] k2_hi;
  logic signed [    AW+LO_W:0] k2_lo;
  logic signed [AW+HI23_W-1:0] k3_hi;
  logic signed [    AW+LO_W:0] k3_lo;
  logic signed [       PW-1:0] k1_sum;
  logic signed [       PW-1:0] k2_sum;
  logic signed [       PW-1:0] k3_sum;

  always_ff @(posedge clk) begin
    if (en) begin
      a_sum  <= (AW + 1)'(a_re) + (AW + 1)'(a_im);
      b_dif  <= (BW + 1)'(b_im) - (BW + 1)'(b_re);
      b_sum  <= (BW + 1)'(b_re) + (BW + 1)'(b_im);
      a_re_q <= a_re;
      a_im_q <= a_im;
      b_re_q <= b_re;

      // each multiplier splits its second operand into a signed upper and an unsigned lower part
      k1_hi  <= a_sum * $signed(b_re_q[BW-1:LO_W]);
      k1_lo  <= a_sum * $signed({1'b0, b_re_q[LO_W-1:0]});
      k2_hi  <= a_re_q * $signed(b_dif[BW:LO_W]);
      k2_lo  <= a_re_q * $signed({1'b0, b_dif[LO_W-1:0]});
      k3_hi  <= a_im_q * $signed(b_sum[BW:LO_W]);
      k3_lo  <= a_im_q * $signed({1'b0, b_sum[LO_W-1:0]});

      k1_sum <= (PW'(k1_hi) <<< LO_W) + PW'(k1_lo);
      k2_sum <= (PW'(k2_hi) <<< LO_W) + PW'(k2_lo);
      k3_sum <= (PW'(k3_hi) <<< LO_W) + PW'(k3_lo);

      p_re   <= k1_sum - k3_sum;
      p_im   <= k1_sum + k2_sum;
    end
  end

endmodule
