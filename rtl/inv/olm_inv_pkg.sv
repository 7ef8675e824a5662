package olm_inv_pkg;

  import olm_pkg::*;

  localparam int unsigned CTX = 4;
  localparam int unsigned CTX_W = $clog2(CTX);
  localparam int unsigned PC_W = 8;
  localparam int unsigned M_W = 24;
  localparam int unsigned E_W = 9;
  localparam int unsigned WIN_W = 78;
  localparam int unsigned WEXP_W = 13;
  localparam int unsigned Q_W = 10;
  localparam int unsigned TNUM_W = 2 * M_W;
  localparam int signed E_MIN = -151;
  localparam int signed E_MAX = 104;

  // internal complex value (re + j im) * 2^e
  typedef struct packed {
    logic signed [E_W-1:0] e;
    logic signed [M_W-1:0] im;
    logic signed [M_W-1:0] re;
  } cf_t;

  // pivot threshold t = top-aligned numerator * 2^(top - 47), with the numerator's top bit set
  typedef struct packed {
    logic signed [WEXP_W-1:0] top;
    logic [TNUM_W-1:0]        aligned;
  } thr_t;

  localparam cf_t CF_ZERO = '{e: E_W'(E_MIN), im: '0, re: '0};
  localparam cf_t CF_ONE = '{e: -E_W'(22), im: '0, re: M_W'(1 << 22)};

  // reciprocal g * 2^q
  typedef struct packed {
    logic [M_W-1:0]        g;
    logic signed [Q_W-1:0] q;
  } recip_t;

  typedef enum logic [1:0] {
    OP_NOP  = 2'd0,
    OP_ELIM = 2'd1,
    OP_ACC  = 2'd2
  } op_kind_e;

  // program table entry, sized for the largest layer count
  typedef struct packed {
    op_kind_e           kind;
    logic [LAYER_W-1:0] idx;
    logic [LAYER_W-2:0] pair;
  } prog_word_t;

  // sizes of the inversion unit of one configuration
  typedef struct packed {
    int unsigned rows;
    int unsigned pairs;
    int unsigned row_w;
    int unsigned pair_w;
    int unsigned pair_slots;
  } inv_sizes_t;

  // verilator lint_off UNUSEDSIGNAL
  function automatic inv_sizes_t olm_inv_sizes(cfg_t cfg);
    inv_sizes_t z;
    z.rows       = cfg.num_layer;
    z.pairs      = z.rows / 2;
    z.row_w      = $clog2(z.rows);
    z.pair_w     = (z.pairs > 1) ? $clog2(z.pairs) : 1;
    z.pair_slots = 1 << z.pair_w;
    return z;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // verilator lint_off DECLFILENAME
  virtual class olm_inv_cfg #(
      parameter cfg_t CFG = CFG_DEFAULT
  );
    // verilator lint_on DECLFILENAME
    localparam inv_sizes_t Z = olm_inv_sizes(CFG);

    typedef cf_t [Z.rows-1:0] cf_row_t;

    typedef struct packed {
      op_kind_e            kind;
      logic [Z.row_w-1:0]  idx;
      logic [Z.pair_w-1:0] pair;
    } prog_op_t;
  endclass

  function automatic logic [6:0] bit_length(input logic [WIN_W-1:0] x);
    logic [6:0] n;
    n = '0;
    for (int b = 0; b < WIN_W; b++) begin
      if (x[b]) begin
        n = 7'(b + 1);
      end
    end
    return n;
  endfunction

  // the threshold numerator thr * c_j is scaled by 2^(offset - 46)
  function automatic thr_t thr_norm(input logic [TNUM_W-1:0] tnum,
                                    input logic signed [WEXP_W-1:0] offset);
    thr_t       thr;
    logic [6:0] length;
    length      = bit_length(WIN_W'(tnum));
    thr.top     = WEXP_W'(length) - WEXP_W'(2 * M_W - 2) + offset;
    thr.aligned = tnum << (7'(TNUM_W) - length);
    return thr;
  endfunction

  localparam logic signed [WEXP_W-1:0] SHIFT_LOW = -WEXP_W'(M_W);
  localparam logic signed [M_W-1:0] MANT_HIGH = {1'b0, {(M_W - 1) {1'b1}}};
  localparam logic signed [M_W-1:0] MANT_LOW = {1'b1, {(M_W - 1) {1'b0}}};

  // normalization of (re + j im) * 2^w in three steps (length search, exponent and shift,
  // shift), so that a pipeline can split it
  typedef struct packed {
    logic                     zero;
    logic signed [WEXP_W-1:0] e;
    logic [7:0]               amount;
    logic                     low;
  } cf_scale_t;

  function automatic logic [6:0] cf_length(input logic signed [WIN_W-1:0] re,
                                           input logic signed [WIN_W-1:0] im);
    return bit_length((re ^ {WIN_W{re[WIN_W-1]}}) | (im ^ {WIN_W{im[WIN_W-1]}}));
  endfunction

  function automatic cf_scale_t cf_scale(input logic signed [WEXP_W-1:0] w,
                                         input logic [6:0] length, input logic zero);
    cf_scale_t                scale;
    logic signed [WEXP_W-1:0] e_star;
    logic signed [WEXP_W-1:0] sh;
    e_star = w + WEXP_W'(length) - WEXP_W'(M_W - 1);
    if (e_star < WEXP_W'(E_MIN)) begin
      scale.e = WEXP_W'(E_MIN);
    end else if (e_star > WEXP_W'(E_MAX)) begin
      scale.e = WEXP_W'(E_MAX);
    end else begin
      scale.e = e_star;
    end
    sh           = scale.e - w;
    scale.low    = sh < SHIFT_LOW;
    scale.amount = (sh > WEXP_W'(100)) ? 8'd124 : 8'(sh + WEXP_W'(M_W));
    scale.zero   = zero;
    return scale;
  endfunction

  // round half up from v = floor(x / 2^(e - 1)), one bit below the mantissa
  typedef struct packed {
    logic                fits;
    logic                neg;
    logic signed [M_W:0] v;
  } half_t;

  localparam logic signed [M_W:0] HALF_TOP = {1'b0, {M_W{1'b1}}};

  function automatic half_t half_shift(input logic signed [WIN_W-1:0] x, input logic [7:0] amount,
                                       input logic low);
    logic signed [WIN_W+M_W:0] wide;
    logic signed [WIN_W+M_W:0] shifted;
    half_t                     half;
    half.neg = x[WIN_W-1];
    if (low) begin
      half.fits = x == '0;
      half.v    = '0;
      return half;
    end
    wide      = {x, {(M_W + 1) {1'b0}}};
    shifted   = wide >>> amount;
    half.fits = &shifted[WIN_W+M_W:M_W] || ~|shifted[WIN_W+M_W:M_W];
    half.v    = shifted[M_W:0];
    return half;
  endfunction

  function automatic logic signed [M_W-1:0] half_round(input half_t half, input logic carry);
    logic signed [M_W+1:0] sum;
    if (!half.fits) begin
      return half.neg ? MANT_LOW : MANT_HIGH;
    end
    if (carry) begin
      sum = (M_W + 2)'(half.v) + (M_W + 2)'(2);
      return M_W'(sum >>> 2);
    end
    sum = (M_W + 2)'(half.v) + (M_W + 2)'(1);
    return (half.v == HALF_TOP) ? MANT_HIGH : M_W'(sum >>> 1);
  endfunction

  // A part that rounds up to 2^23 moves the exponent up by one, and both parts are rounded
  // again from v, never from the first result. At E_MAX the part saturates instead.
  function automatic cf_t cf_apply(input logic signed [WIN_W-1:0] re,
                                   input logic signed [WIN_W-1:0] im, input cf_scale_t scale);
    cf_t   out;
    half_t half_re;
    half_t half_im;
    logic  carry;
    if (scale.zero) begin
      return CF_ZERO;
    end
    half_re = half_shift(re, scale.amount, scale.low);
    half_im = half_shift(im, scale.amount, scale.low);
    carry   = scale.e < WEXP_W'(E_MAX) &&
              ((half_re.fits && half_re.v == HALF_TOP) || (half_im.fits && half_im.v == HALF_TOP));
    out.e = E_W'(scale.e) + E_W'(carry);
    out.re = half_round(half_re, carry);
    out.im = half_round(half_im, carry);
    return out;
  endfunction

  // rounding can leave -2^22 as the largest part, one exponent above the smallest
  localparam logic signed [M_W-1:0] MANT_QUARTER_LOW = {2'b11, {(M_W - 2) {1'b0}}};

  function automatic logic cf_normalized(input cf_t x);
    return x.e == E_W'(E_MIN) || x.re[M_W-1] != x.re[M_W-2] || x.im[M_W-1] != x.im[M_W-2] ||
        x.re == MANT_QUARTER_LOW || x.im == MANT_QUARTER_LOW;
  endfunction

endpackage
