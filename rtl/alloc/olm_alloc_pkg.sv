package olm_alloc_pkg;

  import olm_pkg::SLOT_W;
  import olm_pkg::SYM_PER_SLOT;
  import olm_pkg::LAYERS_W;
  import olm_pkg::mods_t;
  import olm_pkg::GROUP_W;

  // the shadow and the three newest slot tables, never more than four distinct banks
  localparam int unsigned NUM_TABLES = 3;
  localparam int unsigned NUM_BANKS = 4;
  localparam int unsigned BANK_W = $clog2(NUM_BANKS);
  localparam int unsigned BANK_ADDR_W = BANK_W + GROUP_W;

  // the shadow's bank after rst_n, whose unwritten groups read as zero
  localparam logic [BANK_W-1:0] FIRST_BANK = '0;

  // a slot table, blank when its contents are all zero and it holds no bank
  typedef struct packed {
    logic              valid;
    logic              blank;
    logic [SLOT_W-1:0] slot;
    logic [BANK_W-1:0] bank;
  } table_t;

  // fields kept by the lookup replicas
  typedef struct packed {
    logic [SYM_PER_SLOT-1:0] dmrs_mask;
    logic [LAYERS_W-1:0]     dl_layers;
    logic [LAYERS_W-1:0]     ul_layers;
  } view_t;

  // the uplink reader's current replica also keeps the modulation orders
  typedef struct packed {
    mods_t mods;
    view_t view;
  } mods_view_t;

  // slot m is newer than slot n when (m - n) mod 2^16 lies in 1 to 32,767
  function automatic logic newer(logic [SLOT_W-1:0] m, logic [SLOT_W-1:0] n);
    logic [SLOT_W-1:0] diff;
    diff = m - n;
    return (diff != '0) && !diff[SLOT_W-1];
  endfunction

  // a bank holds one word per group, and the caller narrows the address to its RAM depth
  function automatic logic [BANK_ADDR_W-1:0] bank_addr(
      logic [BANK_W-1:0] bank, logic [GROUP_W-1:0] group, int unsigned groups);
    return BANK_ADDR_W'(32'(bank) * groups + 32'(group));
  endfunction

endpackage
