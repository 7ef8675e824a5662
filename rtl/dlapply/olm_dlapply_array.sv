module olm_dlapply_array
  import olm_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    localparam int unsigned PROD_W = 2 * SAMPLE_W + 1,
    localparam int unsigned SUM_W = PROD_W + $clog2(CFG.num_layer)
) (
    input  logic                                                   clk,
    input  logic        [CFG.num_layer*CPLX_W-1:0]                 in_layer,
    input  logic        [       CFG.num_layer-1:0][ANT_BEAT_W-1:0] in_weight,
    output logic signed [               SUM_W-1:0]                 acc_re   [CFG.ant_per_beat],
    output logic signed [               SUM_W-1:0]                 acc_im   [CFG.ant_per_beat]
);

  localparam int unsigned NL = CFG.num_layer;
  localparam int unsigned NA = CFG.ant_per_beat;

  for (genvar a = 0; a < NA; a++) begin : g_ant
    logic signed [PROD_W-1:0] prod_re[NL];
    logic signed [PROD_W-1:0] prod_im[NL];

    for (genvar k = 0; k < NL; k++) begin : g_layer
      olm_cmul3 #(
          .AW(SAMPLE_W),
          .BW(SAMPLE_W)
      ) u_cmul (
          .clk (clk),
          .en  (1'b1),
          .a_re(in_weight[k][a*CPLX_W+:SAMPLE_W]),
          .a_im(in_weight[k][a*CPLX_W+SAMPLE_W+:SAMPLE_W]),
          .b_re(in_layer[k*CPLX_W+:SAMPLE_W]),
          .b_im(in_layer[k*CPLX_W+SAMPLE_W+:SAMPLE_W]),
          .p_re(prod_re[k]),
          .p_im(prod_im[k])
      );
    end

    olm_ulapply_tree #(
        .N (NL),
        .IW(PROD_W)
    ) u_tree_re (
        .clk     (clk),
        .in_data (prod_re),
        .out_data(acc_re[a])
    );

    olm_ulapply_tree #(
        .N (NL),
        .IW(PROD_W)
    ) u_tree_im (
        .clk     (clk),
        .in_data (prod_im),
        .out_data(acc_im[a])
    );
  end

endmodule
