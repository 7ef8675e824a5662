package olm_syn_pkg;
  import olm_pkg::*;

  // reduced configurations for unit timing runs, every per-layer path is kept
  function automatic cfg_t with_layers(int unsigned num_layer);
    cfg_t cfg = CFG_DEFAULT;
    cfg.num_layer = num_layer;
    return cfg;
  endfunction

  localparam cfg_t CFG_ONE_LAYER = with_layers(1);

endpackage
