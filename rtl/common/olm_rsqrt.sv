module olm_rsqrt #(
    parameter type tag_t = logic,
    // the operand lies in 2^22 to 2^24 - 1, so the normalizing stage is left out
    parameter bit NORMALIZED = 1'b0,
    localparam int unsigned LATENCY = NORMALIZED ? 10 : 11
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
  localparam int unsigned SEED_LAT = NORMALIZED ? 1 : 2;
  localparam int unsigned SHIFT_LAT = LATENCY - SEED_LAT;

  logic [LATENCY-1:0] valid;
  tag_t               tag        [  LATENCY];
  logic [        4:0] shift      [SHIFT_LAT];
  logic [        4:0] seed_shift;
  logic [       23:0] f          [        6];
  logic [       15:0] seed       [        4];
  logic [       31:0] q3;
  logic [       31:0] p4;
  logic [       31:0] e1_5;
  logic [       26:0] y1         [        4];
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
    tag[0] <= in_tag;
    for (int s = 1; s < LATENCY; s++) begin
      tag[s] <= tag[s-1];
    end
    shift[0] <= seed_shift;
    for (int s = 1; s < SHIFT_LAT; s++) begin
      shift[s] <= shift[s-1];
    end
  end

  // normalize by an even shift, and seed
  olm_normalize_seed #(
      .SQUARE_ROOT(1'b1),
      .NORMALIZED (NORMALIZED)
  ) u_seed (
      .clk      (clk),
      .in_x     (in_x),
      .out_f    (f[0]),
      .out_shift(seed_shift),
      .out_seed (seed[0])
  );

  assign y2 = 26'(p10 >> 29);

  always_ff @(posedge clk) begin
    for (int s = 1; s < 6; s++) begin
      f[s] <= f[s-1];
    end
    for (int s = 1; s < 4; s++) begin
      seed[s] <= seed[s-1];
    end

    // first step
    q3    <= 32'(seed[0]) * 32'(seed[0]);
    p4    <= 32'((56'(f[1]) * 56'(q3)) >> 24);
    e1_5  <= 32'(THREE_E1 - 33'(p4));
    y1[0] <= 27'((48'(seed[3]) * 48'(e1_5)) >> 21);
    for (int s = 1; s < 4; s++) begin
      y1[s] <= y1[s-1];
    end

    // second step
    q2_7 <= 27'((54'(y1[0]) * 54'(y1[0])) >> 26);
    p2_8 <= 29'((51'(f[5]) * 51'(q2_7)) >> 22);
    e2_9 <= 28'(THREE_E2 - 29'(p2_8));
    p10 <= 55'(y1[3]) * 55'(e2_9);

    // clamp
    out_mant <= (y2 > MANT_MAX) ? 24'hff_ffff : y2[23:0];
  end

  assign out_valid = valid[LATENCY-1];
  assign out_shift = shift[SHIFT_LAT-1];
  assign out_tag   = tag[LATENCY-1];

`ifndef SYNTHESIS
  a_first_error :
  assert property (@(posedge clk) disable iff (!rst_n) valid[LATENCY-8] |-> (33'(p4) < THREE_E1));
  a_operand_normalized :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && NORMALIZED |-> in_x[23:22] != '0);
  a_second_error :
  assert property (@(posedge clk) disable iff (!rst_n) valid[LATENCY-4] |-> (29'(p2_8) < THREE_E2));
`endif

endmodule
