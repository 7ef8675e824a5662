module olm_gram_array
  import olm_pkg::*;
  import olm_gram_pkg::*;
#(
    parameter type tag_t = entry_tag_t,
    localparam int unsigned LAT = 8
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     in_valid,
    input  tag_t                     in_tag,
    input  logic        [HVEC_W-1:0] row_vec,
    input  logic        [HVEC_W-1:0] col_vec,
    output logic                     out_valid,
    output tag_t                     out_tag,
    output logic signed [ SUM_W-1:0] out_re,
    output logic signed [ SUM_W-1:0] out_im_negated
);

  localparam int unsigned GROUP = 4;
  localparam int unsigned N1 = NUM_ANT / GROUP;
  localparam int unsigned N2 = N1 / GROUP;
  localparam int unsigned W1 = PROD_W + 2;
  localparam int unsigned W2 = PROD_W + 4;
  localparam int unsigned W3 = PROD_W + 5;

  logic signed [PROD_W-1:0] prod_re    [NUM_ANT];
  logic signed [PROD_W-1:0] prod_im    [NUM_ANT];
  logic signed [    W1-1:0] sum1_re    [     N1];
  logic signed [    W1-1:0] sum1_im    [     N1];
  logic signed [    W2-1:0] sum2_re    [     N2];
  logic signed [    W2-1:0] sum2_im    [     N2];
  logic signed [    W3-1:0] sum3_re    [      2];
  logic signed [    W3-1:0] sum3_im    [      2];
  logic        [   LAT-1:0] valid_pipe;
  tag_t                     tag_pipe   [    LAT];

  // conj(a) * b is formed as -j * (swap(a) * b), so no sample is negated (-32768 has no
  // negative). The real part is then the imaginary sum, and the real sum is the imaginary part
  // negated. The negation is left to the normalizer, which also serves the downlink.
  for (genvar a = 0; a < NUM_ANT; a++) begin : g_ant
    olm_cmul3 #(
        .AW(SAMPLE_W),
        .BW(SAMPLE_W)
    ) u_cmul (
        .clk (clk),
        .en  (1'b1),
        .a_re(row_vec[CPLX_W*a+SAMPLE_W+:SAMPLE_W]),
        .a_im(row_vec[CPLX_W*a+:SAMPLE_W]),
        .b_re(col_vec[CPLX_W*a+:SAMPLE_W]),
        .b_im(col_vec[CPLX_W*a+SAMPLE_W+:SAMPLE_W]),
        .p_re(prod_re[a]),
        .p_im(prod_im[a])
    );
  end

  // adder tree: two levels per stage, then one
  always_ff @(posedge clk) begin
    for (int g = 0; g < N1; g++) begin
      sum1_re[g] <= W1'(prod_re[GROUP*g]) + W1'(prod_re[GROUP*g+1])
                  + W1'(prod_re[GROUP*g+2]) + W1'(prod_re[GROUP*g+3]);
      sum1_im[g] <= W1'(prod_im[GROUP*g]) + W1'(prod_im[GROUP*g+1])
                  + W1'(prod_im[GROUP*g+2]) + W1'(prod_im[GROUP*g+3]);
    end
    for (int g = 0; g < N2; g++) begin
      sum2_re[g] <= W2'(sum1_re[GROUP*g]) + W2'(sum1_re[GROUP*g+1])
                  + W2'(sum1_re[GROUP*g+2]) + W2'(sum1_re[GROUP*g+3]);
      sum2_im[g] <= W2'(sum1_im[GROUP*g]) + W2'(sum1_im[GROUP*g+1])
                  + W2'(sum1_im[GROUP*g+2]) + W2'(sum1_im[GROUP*g+3]);
    end
    for (int g = 0; g < 2; g++) begin
      sum3_re[g] <= W3'(sum2_re[2*g]) + W3'(sum2_re[2*g+1]);
      sum3_im[g] <= W3'(sum2_im[2*g]) + W3'(sum2_im[2*g+1]);
    end
    out_re         <= SUM_W'(sum3_im[0]) + SUM_W'(sum3_im[1]);
    out_im_negated <= SUM_W'(sum3_re[0]) + SUM_W'(sum3_re[1]);
  end

  // tags follow the data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[LAT-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    tag_pipe[0] <= in_tag;
    for (int s = 1; s < LAT; s++) begin
      tag_pipe[s] <= tag_pipe[s-1];
    end
  end

  assign out_valid = valid_pipe[LAT-1];
  assign out_tag   = tag_pipe[LAT-1];

`ifndef SYNTHESIS
  initial begin
    assert (NUM_ANT == GROUP * GROUP * GROUP)
    else $error("olm_gram_array: the adder tree is built for 64 antennas");
  end
`endif

endmodule
