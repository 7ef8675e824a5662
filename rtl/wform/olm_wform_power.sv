module olm_wform_power
  import olm_pkg::*;
  import olm_wform_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    localparam sizes_t SZ = olm_sizes(CFG),
    localparam wform_sizes_t WZ = olm_wform_sizes(CFG),
    localparam int unsigned FORM_DELAY = 25
) (
    input logic      clk,
    input logic      rst_n,
    input ufloat16_t dl_power,

    // rounded downlink weights, a quarter of the antennas per cycle
    input logic                          q_valid,
    input logic                          q_first,
    input logic                          q_last,
    input logic        [     QUAD_W-1:0] q_quad,
    input logic signed [WZ.weight_w-1:0] q_re   [WZ.per_quad],
    input logic signed [WZ.weight_w-1:0] q_im   [WZ.per_quad],

    // end of every group, a fixed time after its last weight row leaves the multipliers
    input logic row_end,
    input logic [RBUF_W-1:0] row_end_rbuf,
    output logic form_done,
    output logic [RBUF_W-1:0] form_done_rbuf,

    // power scale of a downlink group, valid with its form_done
    output logic         scale_valid,
    output power_scale_t scale
);

  localparam int unsigned SQUARE_W = 2 * WZ.weight_w - 1;
  localparam int unsigned MANT_D_W = 11;
  localparam int unsigned PRODUCT_W = WZ.power_w + MANT_D_W + 1;
  localparam int unsigned PLEN_W = $clog2(PRODUCT_W + 1);
  localparam int unsigned Y_W = MANT_D_W + SZ.mant_w;
  localparam int unsigned YLEN_W = $clog2(Y_W + 1);
  localparam int unsigned EVEN_W = 6;
  localparam int unsigned WIDE_W = 9;
  localparam int unsigned LANES = 4;

  typedef logic signed [WIDE_W-1:0] wide_t;

  function automatic logic [WZ.power_w-1:0] larger(input logic [WZ.power_w-1:0] a,
                                                   input logic [WZ.power_w-1:0] b);
    return (a > b) ? a : b;
  endfunction

  function automatic logic [PLEN_W-1:0] product_length(input logic [PRODUCT_W-1:0] value);
    product_length = '0;
    for (int b = 0; b < PRODUCT_W; b++) begin
      if (value[b]) begin
        product_length = PLEN_W'(b + 1);
      end
    end
  endfunction

  function automatic logic [YLEN_W-1:0] y_length(input logic [Y_W-1:0] value);
    y_length = '0;
    for (int b = 0; b < Y_W; b++) begin
      if (value[b]) begin
        y_length = YLEN_W'(b + 1);
      end
    end
  endfunction

  // squares
  logic                p1_valid;
  logic                p1_first;
  logic                p1_last;
  logic [  QUAD_W-1:0] p1_quad;
  logic [SQUARE_W-1:0] square_re[WZ.per_quad];
  logic [SQUARE_W-1:0] square_im[WZ.per_quad];

  // the two squares are added in the accumulating stage, a multiply and an add do not fit
  always_ff @(posedge clk) begin
    for (int i = 0; i < WZ.per_quad; i++) begin
      square_re[i] <= SQUARE_W'(q_re[i] * q_re[i]);
      square_im[i] <= SQUARE_W'(q_im[i] * q_im[i]);
    end
    p1_first <= q_first;
    p1_last  <= q_last;
    p1_quad  <= q_quad;
  end

  // per-antenna sums over the rows
  logic                  p2_valid;
  logic [    QUAD_W-1:0] p2_quad;
  logic [WZ.power_w-1:0] power    [SZ.num_ant];

  always_ff @(posedge clk) begin
    if (p1_valid) begin
      for (int i = 0; i < WZ.per_quad; i++) begin
        power[WZ.per_quad*p1_quad+i] <= (p1_first ? '0 : power[WZ.per_quad*p1_quad+i])
                                   + WZ.power_w'(square_re[i]) + WZ.power_w'(square_im[i]);
      end
    end
    p2_quad <= p1_quad;
  end

  // largest sum, a quarter in two levels, then across the quarters. A quarter below sixteen
  // antennas is padded with zeros.
  logic [WZ.power_w-1:0] quad_power[MAX_PER_QUAD];

  for (genvar i = 0; i < MAX_PER_QUAD; i++) begin : g_quad_power
    if (i < WZ.per_quad) begin : g_used
      assign quad_power[i] = power[WZ.per_quad*p2_quad+i];
    end else begin : g_unused
      assign quad_power[i] = '0;
    end
  end

  logic                  m1_valid;
  logic                  m1_first;
  logic                  m1_final;
  logic [WZ.power_w-1:0] m1            [LANES];
  logic                  m2_valid;
  logic                  m2_first;
  logic                  m2_final;
  logic [WZ.power_w-1:0] m2;
  logic                  largest_valid;
  logic [WZ.power_w-1:0] largest;

  always_ff @(posedge clk) begin
    for (int j = 0; j < LANES; j++) begin
      m1[j] <= larger(
          larger(
              quad_power[LANES*j], quad_power[LANES*j+1]
          ),
          larger(
              quad_power[LANES*j+2], quad_power[LANES*j+3])
      );
    end
    m1_first <= p2_quad == '0;
    m1_final <= p2_quad == QUAD_W'(QUADS - 1);
    m2       <= larger(larger(m1[0], m1[1]), larger(m1[2], m1[3]));
    m2_first <= m1_first;
    m2_final <= m1_final;
    if (m2_valid) begin
      largest <= m2_first ? m2 : larger(largest, m2);
    end
  end

  // product with the power limit, even exponent
  logic                 s1_valid;
  logic                 s1_zero;
  logic [PRODUCT_W-1:0] product;

  always_ff @(posedge clk) begin
    product <= (PRODUCT_W'(largest) * PRODUCT_W'(dl_power.mant)) << dl_power.exp[0];
    s1_zero <= largest == '0 || dl_power.mant == '0;
  end

  // normalize to 2^22 to 2^24 - 1 by an even shift
  typedef struct packed {
    logic                     zero;
    logic signed [EVEN_W-1:0] even;
  } rsqrt_tag_t;

  logic                     s2_valid;
  logic        [PLEN_W-1:0] product_bits;
  logic signed [EVEN_W-1:0] even;
  logic        [      23:0] operand;
  rsqrt_tag_t               s2_tag;

  assign product_bits = product_length(product);
  assign even = EVEN_W'((wide_t'(product_bits) - wide_t'(23)) >>> 1);

  always_ff @(posedge clk) begin
    if (s1_zero) begin
      operand <= 24'h80_0000;
    end else if (even >= 0) begin
      operand <= 24'(product >> {even, 1'b0});
    end else begin
      operand <= 24'(product << {-even, 1'b0});
    end
    s2_tag <= '{zero: s1_zero, even: even};
  end

  logic              root_valid;
  logic       [23:0] root_mant;
  logic       [ 4:0] root_shift;
  rsqrt_tag_t        root_tag;

  olm_rsqrt #(
      .tag_t     (rsqrt_tag_t),
      .NORMALIZED(1'b1)
  ) u_rsqrt (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s2_valid),
      .in_x     (operand),
      .in_tag   (s2_tag),
      .out_valid(root_valid),
      .out_mant (root_mant),
      .out_shift(root_shift),
      .out_tag  (root_tag)
  );

  // scale mantissa
  logic                    t1_valid;
  rsqrt_tag_t              t1_tag;
  logic       [   Y_W-1:0] y;
  logic       [YLEN_W-1:0] y_bits;

  always_ff @(posedge clk) begin
    y      <= Y_W'(dl_power.mant) * Y_W'(root_mant);
    t1_tag <= root_tag;
  end

  // scale and shift
  wide_t           shift_raw;
  logic  [Y_W-1:0] y_top;

  assign y_bits = y_length(y);
  assign y_top = y >> (y_bits - YLEN_W'(16));
  assign shift_raw = wide_t'(60) + wide_t'(t1_tag.even) - wide_t'(y_bits)
                   - ((wide_t'(dl_power.exp) + wide_t'(1)) >>> 1);

  always_ff @(posedge clk) begin
    if (t1_tag.zero) begin
      scale <= '0;
    end else begin
      scale.scale <= SCALE_W'((y_top + 1'b1) >> 1);
      scale.shift <= (shift_raw < 0) ? '0 : (shift_raw > 63) ? SHIFT_W'(63) : SHIFT_W'(shift_raw);
    end
  end

  // valids
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid      <= 1'b0;
      p2_valid      <= 1'b0;
      m1_valid      <= 1'b0;
      m2_valid      <= 1'b0;
      largest_valid <= 1'b0;
      s1_valid      <= 1'b0;
      s2_valid      <= 1'b0;
      t1_valid      <= 1'b0;
      scale_valid   <= 1'b0;
    end else begin
      p1_valid      <= q_valid;
      p2_valid      <= p1_valid && p1_last;
      m1_valid      <= p2_valid;
      m2_valid      <= m1_valid;
      largest_valid <= m2_valid && m2_final;
      s1_valid      <= largest_valid;
      s2_valid      <= s1_valid;
      t1_valid      <= root_valid;
      scale_valid   <= t1_valid;
    end
  end

  // fixed end of every group
  logic [FORM_DELAY-1:0] end_pipe;
  logic [FORM_DELAY-1:0][RBUF_W-1:0] end_rbuf_pipe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_pipe <= '0;
    end else begin
      end_pipe <= {end_pipe[FORM_DELAY-2:0], row_end};
    end
  end

  always_ff @(posedge clk) begin
    end_rbuf_pipe <= {end_rbuf_pipe[FORM_DELAY-2:0], row_end_rbuf};
  end

  assign form_done      = end_pipe[FORM_DELAY-1];
  assign form_done_rbuf = end_rbuf_pipe[FORM_DELAY-1];

`ifndef SYNTHESIS
  a_scale_on_time :
  assert property (@(posedge clk) disable iff (!rst_n) scale_valid |-> form_done);
  a_root_normalized :
  assert property (@(posedge clk) disable iff (!rst_n) root_valid |-> root_shift == '0);
  a_quarters_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    q_valid && q_quad != '0 |-> p1_valid && p1_quad == q_quad - 1'b1);
`endif

endmodule
