module olm_normalize_seed
  import olm_seed_pkg::*;
#(
    // reciprocal square root: even normalizing shift and the square-root seed table
    parameter bit SQUARE_ROOT = 1'b0,
    // the operand is already normalized, so the shift stage is left out
    parameter bit NORMALIZED = 1'b0,
    localparam int unsigned SEED_W = SQUARE_ROOT ? 16 : 15
) (
    input  logic              clk,
    input  logic [      23:0] in_x,
    output logic [      23:0] out_f,
    output logic [       4:0] out_shift,
    output logic [SEED_W-1:0] out_seed
);

  function automatic logic [4:0] lead_zeros(input logic [23:0] x);
    logic [4:0] count;
    count = 5'd24;
    for (int b = 0; b < 24; b++) begin
      if (x[b]) begin
        count = 5'(23 - b);
      end
    end
    return count;
  endfunction

  // normalize
  logic [23:0] norm_f;
  logic [ 4:0] norm_shift;

  if (NORMALIZED) begin : g_normalized
    assign norm_f     = in_x;
    assign norm_shift = '0;
  end else if (SQUARE_ROOT) begin : g_even
    logic [4:0] half_zeros;

    assign half_zeros = lead_zeros(in_x) >> 1;

    always_ff @(posedge clk) begin
      norm_f     <= in_x << {half_zeros, 1'b0};
      norm_shift <= half_zeros;
    end
  end else begin : g_full
    always_ff @(posedge clk) begin
      norm_f     <= in_x << lead_zeros(in_x);
      norm_shift <= lead_zeros(in_x);
    end
  end

  // seed
  always_ff @(posedge clk) begin
    out_f     <= norm_f;
    out_shift <= norm_shift;
    if (SQUARE_ROOT) begin
      out_seed <= SEED_W'(rsqrt_seed(norm_f[23:17]));
    end else begin
      out_seed <= SEED_W'(recip_seed(norm_f[22:16]));
    end
  end

endmodule
