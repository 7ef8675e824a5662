module olm_apply_scale_lane #(
    parameter int unsigned IN_W = 39,
    parameter int unsigned SCALE_W = 16,
    parameter int unsigned SHIFT_W = 6,
    parameter int unsigned OUT_W = 16
) (
    input  logic                      clk,
    input  logic signed [   IN_W-1:0] acc_re,
    input  logic signed [   IN_W-1:0] acc_im,
    input  logic        [SCALE_W-1:0] scale,
    input  logic        [SHIFT_W-1:0] shift,
    output logic        [  OUT_W-1:0] out_re,
    output logic        [  OUT_W-1:0] out_im,
    output logic                      out_sat
);

  localparam int unsigned HALF_W = SCALE_W / 2;
  localparam int unsigned PART_W = IN_W + HALF_W + 1;
  localparam int unsigned WIDE_W = 64;
  localparam logic signed [WIDE_W-1:0] SAT_MAX = (WIDE_W'(1) <<< (OUT_W - 1)) - 1;
  localparam logic signed [WIDE_W-1:0] SAT_MIN = -(WIDE_W'(1) <<< (OUT_W - 1));

  logic signed [ PART_W-1:0] part_lo_re;
  logic signed [ PART_W-1:0] part_hi_re;
  logic signed [ PART_W-1:0] part_lo_im;
  logic signed [ PART_W-1:0] part_hi_im;
  logic        [SHIFT_W-1:0] shift_s1;
  logic        [SHIFT_W-1:0] shift_s2;
  logic signed [ WIDE_W-1:0] round_term;
  logic signed [ WIDE_W-1:0] biased_re;
  logic signed [ WIDE_W-1:0] biased_im;
  logic signed [ WIDE_W-1:0] shifted_re;
  logic signed [ WIDE_W-1:0] shifted_im;
  logic                      sat_re;
  logic                      sat_im;

  // scale multiply split by bytes of the scale
  always_ff @(posedge clk) begin
    part_lo_re <= PART_W'(acc_re) * PART_W'($signed({1'b0, scale[HALF_W-1:0]}));
    part_hi_re <= PART_W'(acc_re) * PART_W'($signed({1'b0, scale[SCALE_W-1:HALF_W]}));
    part_lo_im <= PART_W'(acc_im) * PART_W'($signed({1'b0, scale[HALF_W-1:0]}));
    part_hi_im <= PART_W'(acc_im) * PART_W'($signed({1'b0, scale[SCALE_W-1:HALF_W]}));
    shift_s1   <= shift;
  end

  // product and rounding term
  assign round_term = (shift_s1 == '0) ? '0 : (WIDE_W'(1) <<< (shift_s1 - 1'b1));

  always_ff @(posedge clk) begin
    biased_re <= WIDE_W'(part_lo_re) + (WIDE_W'(part_hi_re) <<< HALF_W) + round_term;
    biased_im <= WIDE_W'(part_lo_im) + (WIDE_W'(part_hi_im) <<< HALF_W) + round_term;
    shift_s2  <= shift_s1;
  end

  // shift and saturation
  assign shifted_re = biased_re >>> shift_s2;
  assign shifted_im = biased_im >>> shift_s2;

  always_ff @(posedge clk) begin
    out_re <= sat16(shifted_re);
    out_im <= sat16(shifted_im);
    sat_re <= is_sat(shifted_re);
    sat_im <= is_sat(shifted_im);
  end

  assign out_sat = sat_re | sat_im;

  function automatic logic is_sat(logic signed [WIDE_W-1:0] value);
    return (value > SAT_MAX) || (value < SAT_MIN);
  endfunction

  function automatic logic [OUT_W-1:0] sat16(logic signed [WIDE_W-1:0] value);
    if (value > SAT_MAX) begin
      return OUT_W'(SAT_MAX);
    end else if (value < SAT_MIN) begin
      return OUT_W'(SAT_MIN);
    end
    return value[OUT_W-1:0];
  endfunction

  // parameter checks
  if (PART_W + HALF_W > WIDE_W) begin : g_width_check
    $error("olm_apply_scale_lane: the scaled product must fit %0d bits", WIDE_W);
  end

endmodule
