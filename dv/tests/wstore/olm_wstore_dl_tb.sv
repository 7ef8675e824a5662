module olm_wstore_dl_tb
  import olm_pkg::*;
#(
    parameter int unsigned NUM_GROUP = 69,
    parameter int unsigned NUM_SLOT = 144,
    parameter bit REDUCED = 1'b0,
    localparam cfg_t BASE = REDUCED ? CFG_REDUCED : CFG_DEFAULT
) (
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    input  logic                        [              SYM_W-1:0] dl_switch,
    input  logic                                                  cm_hdr_valid,
    output logic                                                  cm_hdr_ready,
    input  logic                        [$bits(commit_hdr_t)-1:0] cm_hdr,
    input  logic                                                  cm_row_valid,
    output logic                                                  cm_row_ready,
    input  olm_cfg#(BASE)::commit_row_t                           cm_row,
    output logic                                                  cm_done_valid,
    output logic                        [                    1:0] cm_done_status,
    input  logic                                                  acc_valid,
    input  logic                        [   $bits(srs_acc_t)-1:0] acc,
    input  logic                                                  occ_valid,
    input  logic                        [    $bits(dl_occ_t)-1:0] occ,
    output logic                                                  occ_rsp_valid,
    output logic                        [$bits(dl_occ_rsp_t)-1:0] occ_rsp,
    output logic                                                  pf_row_valid,
    output olm_cfg#(BASE)::pf_row_t                               pf_row,
    output logic                        [ $bits(dl_sw_evt_t)-1:0] sw_evt
);

  function automatic cfg_t make_cfg();
    cfg_t cfg;
    cfg             = BASE;
    cfg.max_prb     = NUM_GROUP * cfg.prb_per_group;
    cfg.dl_ws_slots = NUM_SLOT;
    return cfg;
  endfunction

  localparam cfg_t CFG = make_cfg();

  commit_status_e done_status;

  olm_wstore_dl #(
      .CFG(CFG)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .dl_switch     (dl_switch),
      .cm_hdr_valid  (cm_hdr_valid),
      .cm_hdr_ready  (cm_hdr_ready),
      .cm_hdr        (cm_hdr),
      .cm_row_valid  (cm_row_valid),
      .cm_row_ready  (cm_row_ready),
      .cm_row        (cm_row),
      .cm_done_valid (cm_done_valid),
      .cm_done_status(done_status),
      .acc_valid     (acc_valid),
      .acc           (acc),
      .occ_valid     (occ_valid),
      .occ           (occ),
      .occ_rsp_valid (occ_rsp_valid),
      .occ_rsp       (occ_rsp),
      .pf_row_valid  (pf_row_valid),
      .pf_row        (pf_row),
      .sw_evt        (sw_evt)
  );

  assign cm_done_status = done_status;

endmodule
