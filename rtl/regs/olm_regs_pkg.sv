package olm_regs_pkg;

  // status bits
  typedef enum int unsigned {
    ST_UL_DROP      = 0,
    ST_UL_FRAMING   = 1,
    ST_UL_LENGTH    = 2,
    ST_UL_LONE      = 3,
    ST_CE_DROP      = 4,
    ST_DL_DROP      = 5,
    ST_MISSING      = 6,
    ST_PIVOT        = 7,
    ST_TIMEOUT      = 8,
    ST_FIFO_DROP    = 9,
    ST_UL_SAT       = 10,
    ST_CARRY        = 11,
    ST_SLOT         = 12,
    ST_DL_FRAMING   = 13,
    ST_DL_OVERFLOW  = 14,
    ST_DL_MISSING   = 15,
    ST_DL_FIFO_DROP = 16,
    ST_DL_SAT       = 17,
    ST_KBEST_LINEAR = 18,
    NUM_STATUS      = 19
  } status_bit_e;

  // counters, in address order
  typedef enum int unsigned {
    CNT_UL_DROP      = 0,
    CNT_UL_FRAMING   = 1,
    CNT_UL_LENGTH    = 2,
    CNT_UL_LONE      = 3,
    CNT_DL_DROP      = 4,
    CNT_MISSING      = 5,
    CNT_UL_SAT       = 6,
    CNT_FIFO_DROP    = 7,
    CNT_PIVOT        = 8,
    CNT_TIMEOUT      = 9,
    CNT_SWAP         = 10,
    CNT_CARRY        = 11,
    CNT_RETIRE_UL    = 12,
    CNT_RETIRE_DL    = 13,
    CNT_CE_BASE      = 14,
    CNT_DL_CE_BASE   = 20,
    CNT_DL_FRAMING   = 26,
    CNT_DL_OVERFLOW  = 27,
    CNT_DL_MISSING   = 28,
    CNT_DL_SAT       = 29,
    CNT_DL_FIFO_DROP = 30,
    CNT_DL_PROMOTE   = 31,
    CNT_DL_CANCEL    = 32,
    CNT_KBEST        = 33,
    CNT_KBEST_LINEAR = 34,
    NUM_COUNT        = 35
  } count_e;

  localparam int unsigned COUNT_IDX_W = $clog2(NUM_COUNT);
  localparam int unsigned NUM_CE_CAUSE = CNT_DL_CE_BASE - CNT_CE_BASE;
  localparam int unsigned NUM_DL_COUNT = NUM_COUNT - CNT_DL_FRAMING;

endpackage
