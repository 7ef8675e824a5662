module olm_wform_pack
  import olm_pkg::*;
  import olm_wform_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // the row stays valid for eight cycles after row_valid
    input logic                    row_valid,
    input row_tag_t                row_tag,
    input logic signed [ACC_W-1:0] row_re   [NUM_ANT],
    input logic signed [ACC_W-1:0] row_im   [NUM_ANT],

    output logic                wr_valid,
    output logic                wr_rbuf,
    output logic [ LAYER_W-1:0] wr_row,
    output logic [WS_ROW_W-1:0] wr_data,

    output logic                     side_valid,
    output row_tag_t                 side_tag,
    output logic signed [TEXP_W-1:0] side_texp
);

  localparam int unsigned QUADS = 4;
  localparam int unsigned PER_QUAD = NUM_ANT / QUADS;
  localparam int unsigned QUAD_W = $clog2(QUADS);
  localparam int unsigned BITLEN_W = $clog2(ACC_W + 1);
  localparam logic signed [ACC_W-1:0] WEIGHT_MAX = ACC_W'((1 << (WEIGHT_W - 1)) - 1);
  localparam logic signed [ACC_W-1:0] WEIGHT_MIN = -ACC_W'(1 << (WEIGHT_W - 1));

  function automatic logic [BITLEN_W-1:0] bit_length(input logic [ACC_W-1:0] value);
    bit_length = '0;
    for (int b = 0; b < ACC_W; b++) begin
      if (value[b]) begin
        bit_length = BITLEN_W'(b + 1);
      end
    end
  endfunction

  function automatic logic signed [ACC_W-1:0] pre_shift(input logic signed [ACC_W-1:0] value,
                                                        input logic signed [TEXP_W-1:0] texp);
    if (texp > 0) begin
      pre_shift = value >>> (texp - 1);
    end else begin
      pre_shift = value <<< (-texp);
    end
  endfunction

  function automatic logic [WEIGHT_W-1:0] post_shift(input logic signed [ACC_W-1:0] value,
                                                     input logic signed [TEXP_W-1:0] texp);
    logic signed [ACC_W-1:0] rounded;
    rounded = (texp > 0) ? ((value + 1) >>> 1) : value;
    if (rounded > WEIGHT_MAX) begin
      rounded = WEIGHT_MAX;
    end else if (rounded < WEIGHT_MIN) begin
      rounded = WEIGHT_MIN;
    end
    post_shift = rounded[WEIGHT_W-1:0];
  endfunction

  // largest magnitude, as the OR of all magnitudes
  logic        [   ACC_W-1:0] mag_or;
  logic        [   ACC_W-1:0] mag_or_q;
  logic                       or_valid;
  logic                       texp_valid;
  logic signed [  TEXP_W-1:0] texp;
  logic        [BITLEN_W-1:0] top_bits;
  row_tag_t                   tag_q;

  always_comb begin
    mag_or = '0;
    for (int a = 0; a < NUM_ANT; a++) begin
      mag_or |= (row_re[a] < 0) ? ACC_W'(-row_re[a]) : ACC_W'(row_re[a]);
      mag_or |= (row_im[a] < 0) ? ACC_W'(-row_im[a]) : ACC_W'(row_im[a]);
    end
  end

  assign top_bits = bit_length(mag_or_q);

  always_ff @(posedge clk) begin
    if (row_valid) begin
      mag_or_q <= mag_or;
      tag_q    <= row_tag;
    end
    if (or_valid) begin
      texp <= TEXP_W'((top_bits == '0) ? 1 : top_bits) - TEXP_W'(WEIGHT_W - 1);
    end
  end

  // rounding, sixteen weights per cycle
  logic                       quad_run;
  logic        [  QUAD_W-1:0] quad;
  logic                       quad_shift_valid;
  logic        [  QUAD_W-1:0] quad_shift;
  logic                       quad_last;
  logic signed [   ACC_W-1:0] pre_re           [PER_QUAD];
  logic signed [   ACC_W-1:0] pre_im           [PER_QUAD];
  logic        [WS_ROW_W-1:0] packed_row;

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
    end else begin
      or_valid   <= row_valid;
      texp_valid <= or_valid;
      if (texp_valid) begin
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
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < PER_QUAD; i++) begin
      pre_re[i] <= pre_shift(row_re[PER_QUAD*quad+i], texp);
      pre_im[i] <= pre_shift(row_im[PER_QUAD*quad+i], texp);
    end
    if (quad_shift_valid) begin
      for (int i = 0; i < PER_QUAD; i++) begin
        packed_row[CPLX_W*(PER_QUAD*quad_shift+i)+:CPLX_W] <= tag_q.active ?
            {post_shift(pre_im[i], texp), post_shift(pre_re[i], texp)} : '0;
      end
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
`endif

endmodule
