module olm_rsqrt
  import olm_seed_pkg::*;
#(
    parameter type tag_t = logic,
    localparam int unsigned LATENCY = 11
) (
    input  logic        clk,
    // the assertions sample the asynchronous reset in disable iff
    // verilator lint_off SYNCASYNCNET
    input  logic        rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic        in_valid,
    input  logic [23:0] in_x,
    input  tag_t        in_tag,
    output logic        out_valid,
    output logic [23:0] out_mant,
    output logic [ 4:0] out_shift,
    output tag_t        out_tag
);

  localparam logic [32:0] THREE_E1 = 33'd3 << 30;
  localparam logic [28:0] THREE_E2 = 29'd3 << 26;
  localparam logic [25:0] MANT_MAX = 26'hff_ffff;

  function automatic logic [4:0] half_lead_zeros(input logic [23:0] x);
    logic [4:0] count;
    count = 5'd24;
    for (int b = 0; b < 24; b++) begin
      if (x[b]) begin
        count = 5'(23 - b);
      end
    end
    return count >> 1;
  endfunction

  logic [LATENCY-1:0] valid;
  tag_t               tag   [LATENCY];
  logic [        4:0] shift [LATENCY];
  logic [       23:0] f     [      7];
  logic [       15:0] seed  [      4];
  logic [       31:0] q3;
  logic [       31:0] p4;
  logic [       31:0] e1_5;
  logic [       26:0] y1    [      4];
  logic [       26:0] q2_7;
  logic [       28:0] p2_8;
  logic [       27:0] e2_9;
  logic [       54:0] p10;
  logic [       25:0] y2;

  // valid and tag shift register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid <= '0;
    end else begin
      valid <= {valid[LATENCY-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    tag[0]   <= in_tag;
    shift[0] <= half_lead_zeros(in_x);
    for (int s = 1; s < LATENCY; s++) begin
      tag[s]   <= tag[s-1];
      shift[s] <= shift[s-1];
    end
  end

  assign y2 = 26'(p10 >> 29);

  always_ff @(posedge clk) begin
    // normalize by an even shift
    f[0] <= in_x << {half_lead_zeros(in_x), 1'b0};
    for (int s = 1; s < 7; s++) begin
      f[s] <= f[s-1];
    end

    // seed
    seed[0] <= rsqrt_seed(f[0][23:17]);
    for (int s = 1; s < 4; s++) begin
      seed[s] <= seed[s-1];
    end

    // first step
    q3    <= 32'(seed[0]) * 32'(seed[0]);
    p4    <= 32'((56'(f[2]) * 56'(q3)) >> 24);
    e1_5  <= 32'(THREE_E1 - 33'(p4));
    y1[0] <= 27'((48'(seed[3]) * 48'(e1_5)) >> 21);
    for (int s = 1; s < 4; s++) begin
      y1[s] <= y1[s-1];
    end

    // second step
    q2_7 <= 27'((54'(y1[0]) * 54'(y1[0])) >> 26);
    p2_8 <= 29'((51'(f[6]) * 51'(q2_7)) >> 22);
    e2_9 <= 28'(THREE_E2 - 29'(p2_8));
    p10 <= 55'(y1[3]) * 55'(e2_9);

    // clamp
    out_mant <= (y2 > MANT_MAX) ? 24'hff_ffff : y2[23:0];
  end

  assign out_valid = valid[LATENCY-1];
  assign out_shift = shift[LATENCY-1];
  assign out_tag   = tag[LATENCY-1];

`ifndef SYNTHESIS
  a_first_error :
  assert property (@(posedge clk) disable iff (!rst_n) valid[3] |-> (33'(p4) < THREE_E1));
  a_second_error :
  assert property (@(posedge clk) disable iff (!rst_n) valid[7] |-> (29'(p2_8) < THREE_E2));
`endif

endmodule
