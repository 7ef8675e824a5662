module olm_wform_side
  import olm_pkg::*;
  import olm_wform_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    localparam int unsigned MANT_W = olm_sizes(CFG).mant_w,
    localparam int unsigned ROW_AW = $clog2(CFG.num_layer)
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       in_valid,
    input  olm_wform_cfg#(CFG)::row_tag_t              in_tag,
    input  logic signed                   [TEXP_W-1:0] in_texp,
    output logic                                       out_valid,
    output logic                          [RBUF_W-1:0] out_rbuf,
    output logic                          [ROW_AW-1:0] out_row,
    output side_entry_t                                out_entry
);

  localparam int unsigned FIX_W = 32;
  localparam int unsigned DIAG_W = olm_sizes(CFG).row_mant_w;
  localparam int unsigned PROD_W = 11 + DIAG_W - 1;
  localparam int unsigned U_W = FIX_W + 1;
  localparam int unsigned Z_W = 6;
  localparam int unsigned WIDE_W = 10;
  localparam int unsigned NV_W = U_W + MANT_W;
  localparam int unsigned NVLEN_W = $clog2(NV_W + 1);
  localparam int unsigned MU_MIN_BITS = 16;
  localparam int unsigned HALF_MANT = MANT_W / 2;

  typedef logic signed [WIDE_W-1:0] wide_t;
  typedef olm_wform_cfg#(CFG)::row_tag_t row_tag_t;

  function automatic logic [NVLEN_W-1:0] bit_length(input logic [NV_W-1:0] value);
    bit_length = '0;
    for (int b = 0; b < NV_W; b++) begin
      if (value[b]) begin
        bit_length = NVLEN_W'(b + 1);
      end
    end
  endfunction

  // nearest pfloat16 of value * 2^scale_exp, ties up. A nonzero value is always at least 2^23
  // here (a reciprocal mantissa, or one times a positive integer), so it is never shifted left.
  function automatic pfloat16_t pf_encode(input logic [NV_W-1:0] value,
                                          input logic [NVLEN_W-1:0] length, input wide_t scale_exp);
    logic  [NV_W:0] rounded;
    wide_t          exp_field;
    pf_encode = '0;
    if (value != '0) begin
      // (v + 2^(n-12)) >> (n-11) is ((v >> (n-12)) + 1) >> 1
      rounded   = (({1'b0, value} >> (length - 12)) + 1'b1) >> 1;
      exp_field = wide_t'(length) - 1 + scale_exp + 32;
      if (rounded[11]) begin
        rounded   = rounded >> 1;
        exp_field = exp_field + 1;
      end
      if (exp_field > 63) begin
        pf_encode = '{exp: '1, frac: '1};
      end else if (exp_field >= 1) begin
        pf_encode = '{exp: exp_field[5:0], frac: rounded[9:0]};
      end
    end
  endfunction

  // stage 1: residual product and exponents
  logic                  s1_valid;
  row_tag_t              s1_tag;
  logic     [PROD_W-1:0] s1_prod;
  wide_t                 s1_shift;
  wide_t                 s1_wexp;
  logic     [DIAG_W-2:0] diag_pos;

  assign diag_pos = in_tag.diag[DIAG_W-1] ? '0 : in_tag.diag[DIAG_W-2:0];

  always_ff @(posedge clk) begin
    s1_tag   <= in_tag;
    s1_prod  <= PROD_W'(in_tag.reg_val.mant) * PROD_W'(diag_pos);
    s1_shift <= wide_t'(in_tag.reg_val.exp) + wide_t'(in_tag.rexp) - 22 - wide_t'(in_tag.bexp);
    s1_wexp  <= wide_t'(in_texp) + wide_t'(in_tag.rexp) - 54 - wide_t'(in_tag.bexp);
  end

  // stage 2: nu with 32 fraction bits, limited to 1. A right shift rounds in the next cycle,
  // as ((p >> (r - 1)) + 1) >> 1.
  logic                      s2_valid;
  row_tag_t                  s2_tag;
  wide_t                     s2_wexp;
  logic                      s2_left;
  logic                      s2_zero;
  logic     [       U_W-1:0] s2_nu_left;
  logic     [      PROD_W:0] s2_pre;
  logic     [PROD_W+FIX_W:0] left_value;
  logic     [       U_W-1:0] nu_left;
  wide_t                     right_amount;

  assign right_amount = -s1_shift;

  always_comb begin
    left_value = (PROD_W + FIX_W + 1)'(s1_prod) << s1_shift;
    if (s1_shift > wide_t'(FIX_W)) begin
      nu_left = (s1_prod != '0) ? U_W'(1) << FIX_W : '0;
    end else if (left_value > (PROD_W + FIX_W + 1)'(1) << FIX_W) begin
      nu_left = U_W'(1) << FIX_W;
    end else begin
      nu_left = U_W'(left_value);
    end
  end

  always_ff @(posedge clk) begin
    s2_tag     <= s1_tag;
    s2_wexp    <= s1_wexp;
    s2_left    <= s1_shift >= 0;
    s2_zero    <= right_amount > wide_t'(PROD_W + 1);
    s2_nu_left <= nu_left;
    s2_pre     <= (PROD_W + 1)'(s1_prod) >> (right_amount - 1);
  end

  logic                s2b_valid;
  row_tag_t            s2b_tag;
  wide_t               s2b_wexp;
  logic     [ U_W-1:0] s2b_nu;
  logic     [PROD_W:0] right_value;

  assign right_value = (s2_pre + 1'b1) >> 1;

  always_ff @(posedge clk) begin
    s2b_tag  <= s2_tag;
    s2b_wexp <= s2_wexp;
    if (s2_left) begin
      s2b_nu <= s2_nu_left;
    end else if (s2_zero) begin
      s2b_nu <= '0;
    end else if (right_value > (PROD_W + 1)'(1) << FIX_W) begin
      s2b_nu <= U_W'(1) << FIX_W;
    end else begin
      s2b_nu <= U_W'(right_value);
    end
  end

  // stage 3: mu, limited below, and 1 - mu after that limit
  localparam logic [U_W-1:0] ONE = U_W'(1) << FIX_W;
  localparam logic [U_W-1:0] MU_MIN = U_W'(1) << MU_MIN_BITS;

  logic               s3_valid;
  row_tag_t           s3_tag;
  wide_t              s3_wexp;
  logic     [U_W-1:0] s3_mu;
  logic     [U_W-1:0] s3_rest;

  always_ff @(posedge clk) begin
    s3_tag  <= s2b_tag;
    s3_wexp <= s2b_wexp;
    s3_mu   <= (s2b_nu > ONE - MU_MIN) ? MU_MIN : ONE - s2b_nu;
    s3_rest <= (s2b_nu > ONE - MU_MIN) ? ONE - MU_MIN : s2b_nu;
  end

  // its normalized mantissa
  logic                  s3b_valid;
  row_tag_t              s3b_tag;
  wide_t                 s3b_wexp;
  logic     [   U_W-1:0] s3b_rest;
  logic     [   Z_W-1:0] s3b_top;
  logic     [MANT_W-1:0] s3b_mantissa;
  logic     [   Z_W-1:0] mu_top;

  always_comb begin
    mu_top = '0;
    for (int b = 0; b < U_W; b++) begin
      if (s3_mu[b]) begin
        mu_top = Z_W'(b);
      end
    end
  end

  always_ff @(posedge clk) begin
    s3b_tag <= s3_tag;
    s3b_wexp <= s3_wexp;
    s3b_rest <= s3_rest;
    s3b_top <= mu_top;
    s3b_mantissa <= (mu_top >= Z_W'(MANT_W - 1)) ? MANT_W'(s3_mu >> (mu_top - Z_W'(MANT_W - 1)))
                                                 : MANT_W'(s3_mu << (Z_W'(MANT_W - 1) - mu_top));
  end

  // stage 4: reciprocal of the mantissa
  typedef struct packed {
    row_tag_t       tag;
    wide_t          wexp;
    logic [U_W-1:0] rest;
    logic [Z_W-1:0] top;
  } recip_tag_t;

  recip_tag_t              recip_in_tag;
  logic                    recip_valid;
  recip_tag_t              recip_tag;
  logic       [MANT_W-1:0] recip_mant;
  logic       [       4:0] recip_shift;

  assign recip_in_tag = '{tag: s3b_tag, wexp: s3b_wexp, rest: s3b_rest, top: s3b_top};

  olm_recip #(
      .tag_t     (recip_tag_t),
      .NORMALIZED(1'b1)
  ) u_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s3b_valid),
      .in_x     (s3b_mantissa),
      .in_tag   (recip_in_tag),
      .out_valid(recip_valid),
      .out_mant (recip_mant),
      .out_shift(recip_shift),
      .out_tag  (recip_tag)
  );

  // stage 5: gain, scale, shift and the noise product
  localparam logic [SCALE_W-1:0] KBEST_SCALE = SCALE_W'(1) << (SCALE_W - 1);

  logic                    s5_valid;
  logic      [ RBUF_W-1:0] s5_rbuf;
  logic      [ ROW_AW-1:0] s5_row;
  logic                    s5_active;
  logic                    s5_kbest;
  wide_t                   s5_nv_exp;
  logic      [   NV_W-1:0] s5_nv_low;
  logic      [   NV_W-1:0] s5_nv_high;
  pfloat16_t               s5_gain;
  logic      [SCALE_W-1:0] s5_scale;
  logic      [SHIFT_W-1:0] s5_shift;
  wide_t                   shift_raw;
  wide_t                   shift_top;
  wide_t                   gain_exp;

  // a K-best row leaves out the unbiasing gain, and takes the shift of a gain of exactly 1
  assign shift_top = recip_tag.tag.kbest ? wide_t'(FIX_W) : wide_t'(recip_tag.top);
  assign gain_exp  = 8 - wide_t'(recip_tag.top);
  assign shift_raw = shift_top - wide_t'(17 + OUT_FRAC_W) - recip_tag.wexp;

  pfloat16_t               gain_code;
  logic      [SCALE_W-1:0] scale_code;

  assign gain_code = recip_tag.tag.kbest ? '0 : pf_encode(
      NV_W'(recip_mant), NVLEN_W'(MANT_W), gain_exp
  );
  assign scale_code = recip_tag.tag.kbest ? KBEST_SCALE
                                          : SCALE_W'((SCALE_W + 9)'(recip_mant) + (SCALE_W + 9)'(256) >> 9);

  always_ff @(posedge clk) begin
    s5_rbuf    <= recip_tag.tag.rbuf;
    s5_row     <= recip_tag.tag.row;
    s5_active  <= recip_tag.tag.active;
    s5_kbest   <= recip_tag.tag.kbest;
    s5_gain    <= gain_code;
    s5_scale   <= scale_code;
    s5_shift   <= (shift_raw < 0) ? '0 : (shift_raw > 63) ? SHIFT_W'(63) : SHIFT_W'(shift_raw);
    s5_nv_low  <= NV_W'(recip_tag.rest) * NV_W'(recip_mant[HALF_MANT-1:0]);
    s5_nv_high <= NV_W'(recip_tag.rest) * NV_W'(recip_mant[MANT_W-1:HALF_MANT]);
    s5_nv_exp  <= -24 - wide_t'(recip_tag.top);
  end

  // stage 6: the two halves of the noise product
  logic                    s6_valid;
  logic      [ RBUF_W-1:0] s6_rbuf;
  logic      [ ROW_AW-1:0] s6_row;
  logic                    s6_active;
  logic                    s6_kbest;
  wide_t                   s6_nv_exp;
  logic      [   NV_W-1:0] s6_nv_value;
  pfloat16_t               s6_gain;
  logic      [SCALE_W-1:0] s6_scale;
  logic      [SHIFT_W-1:0] s6_shift;

  always_ff @(posedge clk) begin
    s6_rbuf     <= s5_rbuf;
    s6_row      <= s5_row;
    s6_active   <= s5_active;
    s6_kbest    <= s5_kbest;
    s6_nv_exp   <= s5_nv_exp;
    s6_nv_value <= s5_nv_low + (s5_nv_high << HALF_MANT);
    s6_gain     <= s5_gain;
    s6_scale    <= s5_scale;
    s6_shift    <= s5_shift;
  end

  // stage 7: its length
  logic                    s7_valid;
  logic      [ RBUF_W-1:0] s7_rbuf;
  logic      [ ROW_AW-1:0] s7_row;
  logic                    s7_active;
  logic                    s7_kbest;
  wide_t                   s7_nv_exp;
  logic      [   NV_W-1:0] s7_nv_value;
  logic      [NVLEN_W-1:0] s7_nv_length;
  pfloat16_t               s7_gain;
  logic      [SCALE_W-1:0] s7_scale;
  logic      [SHIFT_W-1:0] s7_shift;

  always_ff @(posedge clk) begin
    s7_rbuf      <= s6_rbuf;
    s7_row       <= s6_row;
    s7_active    <= s6_active;
    s7_kbest     <= s6_kbest;
    s7_nv_exp    <= s6_nv_exp;
    s7_nv_value  <= s6_nv_value;
    s7_nv_length <= bit_length(s6_nv_value);
    s7_gain      <= s6_gain;
    s7_scale     <= s6_scale;
    s7_shift     <= s6_shift;
  end

  // stage 8: noise variance code and the entry
  always_ff @(posedge clk) begin
    out_rbuf <= s7_rbuf;
    out_row  <= s7_row;
    if (s7_active) begin
      out_entry.shift <= s7_shift;
      out_entry.scale <= s7_scale;
      out_entry.gain  <= s7_gain;
      out_entry.nvar  <= s7_kbest ? '0 : pf_encode(s7_nv_value, s7_nv_length, s7_nv_exp);
    end else begin
      out_entry <= '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid  <= 1'b0;
      s2_valid  <= 1'b0;
      s2b_valid <= 1'b0;
      s3_valid  <= 1'b0;
      s3b_valid <= 1'b0;
      s5_valid  <= 1'b0;
      s6_valid  <= 1'b0;
      s7_valid  <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      s1_valid  <= in_valid;
      s2_valid  <= s1_valid;
      s2b_valid <= s2_valid;
      s3_valid  <= s2b_valid;
      s3b_valid <= s3_valid;
      s5_valid  <= recip_valid;
      s6_valid  <= s5_valid;
      s7_valid  <= s6_valid;
      out_valid <= s7_valid;
    end
  end

`ifndef SYNTHESIS
  a_noise_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    s7_valid && s7_nv_value != '0 |-> s7_nv_length >= NVLEN_W'(MANT_W));
  a_recip_normalized :
  assert property (@(posedge clk) disable iff (!rst_n) recip_valid |-> recip_shift == '0);
`endif

endmodule
