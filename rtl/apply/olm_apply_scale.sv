module olm_apply_scale
  import olm_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    parameter int unsigned IN_W = 39,
    parameter int unsigned N = 16,
    localparam sizes_t SZ = olm_sizes(CFG),
    localparam int unsigned SCALE_W = 16,
    localparam int unsigned SHIFT_W = 6
) (
    input  logic                                       clk,
    input  logic signed [       IN_W-1:0]              acc_re  [N],
    input  logic signed [       IN_W-1:0]              acc_im  [N],
    input  logic        [          N-1:0][SCALE_W-1:0] scale,
    input  logic        [          N-1:0][SHIFT_W-1:0] shift,
    output logic        [N*SZ.cplx_w-1:0]              out_data,
    output logic        [          N-1:0]              out_sat
);

  localparam int unsigned OUT_W = SZ.sample_w;

  for (genvar k = 0; k < N; k++) begin : g_layer
    olm_apply_scale_lane #(
        .IN_W   (IN_W),
        .SCALE_W(SCALE_W),
        .SHIFT_W(SHIFT_W),
        .OUT_W  (OUT_W)
    ) u_lane (
        .clk    (clk),
        .acc_re (acc_re[k]),
        .acc_im (acc_im[k]),
        .scale  (scale[k]),
        .shift  (shift[k]),
        .out_re (out_data[k*2*OUT_W+:OUT_W]),
        .out_im (out_data[k*2*OUT_W+OUT_W+:OUT_W]),
        .out_sat(out_sat[k])
    );
  end

endmodule
