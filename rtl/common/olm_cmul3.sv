module olm_cmul3 #(
  parameter int unsigned AW = 16,
  parameter int unsigned BW = 16,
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
  // latency 4: operand register, two-stage multiplier, output adders
  logic signed [AW:0]        a_sum;
  logic signed [BW:0]        b_dif;
  logic signed [BW:0]        b_sum;
  logic signed [AW-1:0]      a_re_q;
  logic signed [AW-1:0]      a_im_q;
  logic signed [BW-1:0]      b_re_q;
  logic signed [AW+BW:0]     k1_s1;
  logic signed [AW+BW:0]     k2_s1;
  logic signed [AW+BW:0]     k3_s1;
  logic signed [AW+BW:0]     k1_s2;
  logic signed [AW+BW:0]     k2_s2;
  logic signed [AW+BW:0]     k3_s2;

  always_ff @(posedge clk) begin
    if (en) begin
      a_sum  <= (AW+1)'(a_re) + (AW+1)'(a_im);
      b_dif  <= (BW+1)'(b_im) - (BW+1)'(b_re);
      b_sum  <= (BW+1)'(b_re) + (BW+1)'(b_im);
      a_re_q <= a_re;
      a_im_q <= a_im;
      b_re_q <= b_re;

      // multiplier, retimed across two stages in synthesis
      k1_s1 <= (AW+BW+1)'(a_sum * b_re_q);
      k2_s1 <= (AW+BW+1)'(a_re_q * b_dif);
      k3_s1 <= (AW+BW+1)'(a_im_q * b_sum);
      k1_s2 <= k1_s1;
      k2_s2 <= k2_s1;
      k3_s2 <= k3_s1;

      p_re <= PW'(k1_s2) - PW'(k3_s2);
      p_im <= PW'(k1_s2) + PW'(k2_s2);
    end
  end

endmodule
