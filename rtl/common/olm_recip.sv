module olm_recip #(
    parameter type tag_t = logic,
    // the operand has its top bit set, so the normalizing stage is left out
    parameter bit NORMALIZED = 1'b0,
    localparam int unsigned LATENCY = NORMALIZED ? 8 : 9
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

  localparam logic [39:0] TWO_E1 = 40'd1 << 39;
  localparam logic [50:0] TWO_E2 = 51'd1 << 50;
  localparam logic [25:0] MANT_MAX = 26'hff_ffff;
  localparam int unsigned SEED_LAT = NORMALIZED ? 1 : 2;
  localparam int unsigned SHIFT_LAT = LATENCY - SEED_LAT;

  logic [LATENCY-1:0] valid;
  tag_t               tag        [  LATENCY];
  logic [        4:0] shift      [SHIFT_LAT];
  logic [        4:0] seed_shift;
  logic [       23:0] f2;
  logic [       23:0] f3;
  logic [       23:0] f4;
  logic [       23:0] f5;
  logic [       14:0] seed2;
  logic [       14:0] seed3;
  logic [       14:0] seed4;
  logic [       38:0] p3;
  logic [       24:0] e1t4;
  logic [       26:0] r1_5;
  logic [       26:0] r1_6;
  logic [       26:0] r1_7;
  logic [       50:0] p6;
  logic [       27:0] e2t7;
  logic [       54:0] p8;
  logic [       39:0] e1;
  logic [       50:0] e2;
  logic [       25:0] r2;

  // valid and tag shift register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid <= '0;
    end else begin
      valid <= {valid[LATENCY-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    tag[0] <= in_tag;
    for (int s = 1; s < LATENCY; s++) begin
      tag[s] <= tag[s-1];
    end
    shift[0] <= seed_shift;
    for (int s = 1; s < SHIFT_LAT; s++) begin
      shift[s] <= shift[s-1];
    end
  end

  // normalize and seed
  olm_normalize_seed #(
      .SQUARE_ROOT(1'b0),
      .NORMALIZED (NORMALIZED)
  ) u_seed (
      .clk      (clk),
      .in_x     (in_x),
      .out_f    (f2),
      .out_shift(seed_shift),
      .out_seed (seed2)
  );

  assign e1 = TWO_E1 - 40'(p3);
  assign e2 = TWO_E2 - p6;
  assign r2 = 26'(p8 >> 29);

  always_ff @(posedge clk) begin
    // first step
    f3    <= f2;
    seed3 <= seed2;
    p3    <= 39'(f2) * 39'(seed2);
    f4    <= f3;
    seed4 <= seed3;
    e1t4  <= 25'(e1 >> 14);
    f5    <= f4;
    r1_5  <= 27'((40'(seed4) * 40'(e1t4)) >> 13);

    // second step
    r1_6  <= r1_5;
    p6    <= 51'(f5) * 51'(r1_5);
    r1_7  <= r1_6;
    e2t7  <= 28'(e2 >> 22);
    p8    <= 55'(r1_7) * 55'(e2t7);

    // clamp
    out_mant <= (r2 > MANT_MAX) ? 24'hff_ffff : r2[23:0];
  end

  assign out_valid = valid[LATENCY-1];
  assign out_shift = shift[SHIFT_LAT-1];
  assign out_tag   = tag[LATENCY-1];

`ifndef SYNTHESIS
  a_positive_error :
  assert property (@(posedge clk) disable iff (!rst_n) valid[LATENCY-7] |-> !e1[39]);
  a_second_error :
  assert property (@(posedge clk) disable iff (!rst_n) valid[LATENCY-4] |-> !e2[50]);
  a_operand_normalized :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && NORMALIZED |-> in_x[23]);
`endif

endmodule
