package olm_gram_pkg;

  import olm_pkg::*;

  localparam int unsigned PROD_W = 2 * SAMPLE_W + 1;
  localparam int unsigned SUM_W = PROD_W + $clog2(NUM_ANT);
  localparam int unsigned HROW_W = $clog2(H_ROWS_PER_JOB);
  localparam int unsigned HVEC_W = NUM_ANT * CPLX_W;

  // diagonal of the identity block, 0.5 in the normalized matrix
  localparam logic signed [MANT_W-1:0] IDENT_MANT = MANT_W'(1) <<< (MANT_W - 2);

  typedef struct packed {
    logic [JOB_W-1:0]    rob;
    logic                dir;
    logic                rbuf;
    logic [LAYERS_W-1:0] layers;
    ufloat16_t           reg_val;
    logic                diag;
    logic                last;
    logic [LAYER_W-1:0]  row;
    logic [LAYER_W-1:0]  col;
  } entry_tag_t;

endpackage
