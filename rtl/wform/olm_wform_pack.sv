module olm_wform_pack
  import olm_pkg::*;
  import olm_wform_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    localparam sizes_t SZ = olm_sizes(CFG),
    localparam wform_sizes_t WZ = olm_wform_sizes(CFG)
) (
    input logic clk,
    input logic rst_n,

    // the row stays valid for MIN_STEPS cycles after row_valid
    input logic                                         row_valid,
    input olm_wform_cfg#(CFG)::row_tag_t                row_tag,
    input logic signed                   [WZ.sum_w-1:0] row_re   [SZ.num_ant],
    input logic signed                   [WZ.sum_w-1:0] row_im   [SZ.num_ant],

    // downlink row shift base of each result buffer
    input logic signed [BASE_W-1:0] dl_base[NUM_BUF],

    output logic                   wr_valid,
    output logic [     RBUF_W-1:0] wr_rbuf,
    output logic [  WZ.row_aw-1:0] wr_row,
    output logic [SZ.ws_row_w-1:0] wr_data,

    output logic                                       side_valid,
    output olm_wform_cfg#(CFG)::row_tag_t              side_tag,
    output logic signed                   [TEXP_W-1:0] side_texp,

    // rounded downlink weights, a quarter of the antennas per cycle
    output logic                          q_valid,
    output logic                          q_first,
    output logic                          q_last,
    output logic        [     QUAD_W-1:0] q_quad,
    output logic signed [WZ.weight_w-1:0] q_re   [WZ.per_quad],
    output logic signed [WZ.weight_w-1:0] q_im   [WZ.per_quad]
);

  typedef olm_wform_cfg#(CFG)::row_tag_t row_tag_t;

  localparam int unsigned BITLEN_W = $clog2(WZ.sum_w + 1);
  localparam int unsigned EXTEND_W = 16;
  localparam int unsigned WIDE_W = WZ.sum_w + EXTEND_W;
  localparam int unsigned PRE_W = WZ.weight_w + 2;
  localparam logic signed [WIDE_W-1:0] PRE_MAX = WIDE_W'((1 << (PRE_W - 1)) - 1);
  localparam logic signed [PRE_W-1:0] WEIGHT_MAX = PRE_W'((1 << (WZ.weight_w - 1)) - 1);
  localparam logic signed [PRE_W-1:0] WEIGHT_MIN = -PRE_W'(1 << (WZ.weight_w - 1));

  function automatic logic [BITLEN_W-1:0] bit_length(input logic [WZ.sum_w-1:0] value);
    bit_length = '0;
    for (int b = 0; b < WZ.sum_w; b++) begin
      if (value[b]) begin
        bit_length = BITLEN_W'(b + 1);
      end
    end
  endfunction

  // first step of the rounding shift by t (-15 to 45): x * 2^16 >>> (t + 15), which is
  // x >>> (t - 1) for t > 0 and 2x << -t otherwise, so the second step rounds in both cases.
  // The result is clamped to 18 bits, which leaves every 16-bit outcome unchanged.
  function automatic logic signed [PRE_W-1:0] pre_shift(input logic signed [WZ.sum_w-1:0] value,
                                                        input logic signed [TEXP_W-1:0] texp);
    logic signed [WIDE_W-1:0] shifted;
    shifted = $signed({value, EXTEND_W'(0)}) >>> (texp + TEXP_W'(EXTEND_W - 1));
    if (shifted > PRE_MAX) begin
      pre_shift = PRE_MAX[PRE_W-1:0];
    end else if (shifted < -PRE_MAX - 1) begin
      pre_shift = {1'b1, {(PRE_W - 1) {1'b0}}};
    end else begin
      pre_shift = shifted[PRE_W-1:0];
    end
  endfunction

  // second step: (y + 1) >>> 1 and the 16-bit clamp
  function automatic logic [WZ.weight_w-1:0] post_shift(input logic signed [PRE_W-1:0] value);
    logic signed [PRE_W:0] rounded;
    rounded = ((PRE_W + 1)'(value) + 1) >>> 1;
    if (rounded > (PRE_W + 1)'(WEIGHT_MAX)) begin
      post_shift = WEIGHT_MAX[WZ.weight_w-1:0];
    end else if (rounded < (PRE_W + 1)'(WEIGHT_MIN)) begin
      post_shift = WEIGHT_MIN[WZ.weight_w-1:0];
    end else begin
      post_shift = rounded[WZ.weight_w-1:0];
    end
  endfunction

  // largest magnitude, as the OR of all magnitudes
  logic        [WZ.sum_w-1:0] mag_or;
  logic        [WZ.sum_w-1:0] mag_or_q;
  logic                       or_valid;
  logic                       texp_valid;
  logic signed [  TEXP_W-1:0] texp;
  logic        [BITLEN_W-1:0] top_bits;
  row_tag_t                   tag_q;

  always_comb begin
    mag_or = '0;
    for (int a = 0; a < SZ.num_ant; a++) begin
      mag_or |= (row_re[a] < 0) ? WZ.sum_w'(-row_re[a]) : WZ.sum_w'(row_re[a]);
      mag_or |= (row_im[a] < 0) ? WZ.sum_w'(-row_im[a]) : WZ.sum_w'(row_im[a]);
    end
  end

  assign top_bits = bit_length(mag_or_q);

  // downlink shift from the group base, limited
  logic signed [BASE_W-1:0] dl_shift;
  logic signed [TEXP_W-1:0] dl_texp;

  assign dl_shift = dl_base[row_tag.rbuf] - BASE_W'(row_tag.rexp);
  assign dl_texp = (dl_shift < BASE_W'(DL_SHIFT_MIN)) ? TEXP_W'(DL_SHIFT_MIN)
                 : (dl_shift > BASE_W'(DL_SHIFT_MAX)) ? TEXP_W'(DL_SHIFT_MAX) : TEXP_W'(dl_shift);

  always_ff @(posedge clk) begin
    if (row_valid) begin
      mag_or_q <= mag_or;
      tag_q    <= row_tag;
    end
    if (row_valid && row_tag.dir) begin
      texp <= dl_texp;
    end else if (or_valid && !tag_q.dir) begin
      texp <= TEXP_W'((top_bits == '0) ? 1 : top_bits) - TEXP_W'(WZ.weight_w - 1);
    end
  end

  // rounding, a quarter of the row per cycle. A downlink row knows its shift at once and starts two
  // cycles before an uplink row.
  logic                          quad_go;
  logic                          quad_run;
  logic        [     QUAD_W-1:0] quad;
  logic                          quad_shift_valid;
  logic        [     QUAD_W-1:0] quad_shift;
  logic                          quad_last;
  logic signed [      PRE_W-1:0] pre_re           [WZ.per_quad];
  logic signed [      PRE_W-1:0] pre_im           [WZ.per_quad];
  logic        [SZ.ws_row_w-1:0] packed_row;

  assign quad_go = (row_valid && row_tag.dir) || (texp_valid && !tag_q.dir);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      or_valid         <= 1'b0;
      texp_valid       <= 1'b0;
      quad_run         <= 1'b0;
      quad             <= '0;
      quad_shift_valid <= 1'b0;
      quad_shift       <= '0;
      quad_last        <= 1'b0;
      wr_valid         <= 1'b0;
      side_valid       <= 1'b0;
      q_valid          <= 1'b0;
    end else begin
      or_valid   <= row_valid;
      texp_valid <= or_valid;
      if (quad_go) begin
        quad_run <= 1'b1;
        quad     <= '0;
      end else if (quad_run) begin
        quad <= quad + 1'b1;
        if (quad == QUAD_W'(QUADS - 1)) begin
          quad_run <= 1'b0;
        end
      end
      quad_shift_valid <= quad_run;
      quad_shift       <= quad;
      quad_last        <= quad_run && quad == QUAD_W'(QUADS - 1);
      wr_valid         <= quad_last;
      side_valid       <= texp_valid;
      q_valid          <= quad_shift_valid && tag_q.dir;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < WZ.per_quad; i++) begin
      pre_re[i] <= pre_shift(row_re[WZ.per_quad*quad+i], texp);
      pre_im[i] <= pre_shift(row_im[WZ.per_quad*quad+i], texp);
    end
    if (quad_shift_valid) begin
      for (int i = 0; i < WZ.per_quad; i++) begin
        q_re[i] <= tag_q.active ? post_shift(pre_re[i]) : '0;
        q_im[i] <= tag_q.active ? post_shift(pre_im[i]) : '0;
        packed_row[SZ.cplx_w*(WZ.per_quad*quad_shift+i)+:SZ.cplx_w] <= tag_q.active ? {post_shift(
            pre_im[i]
        ), post_shift(
            pre_re[i]
        )} : '0;
      end
      q_quad  <= quad_shift;
      q_first <= tag_q.row == '0;
      q_last  <= tag_q.row == WZ.row_aw'(SZ.num_layer - 1);
    end
  end

  assign wr_rbuf   = tag_q.rbuf;
  assign wr_row    = tag_q.row;
  assign wr_data   = packed_row;
  assign side_tag  = tag_q;
  assign side_texp = texp;

`ifndef SYNTHESIS
  a_row_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
    row_valid |-> !or_valid && !texp_valid && !quad_run && !quad_shift_valid);
  a_texp_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    quad_run |-> texp >= TEXP_W'(DL_SHIFT_MIN) && texp <= TEXP_W'(DL_SHIFT_MAX));
`endif

endmodule
