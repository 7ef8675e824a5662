module olm_wstore_tb
  import olm_pkg::*;
#(
    parameter int unsigned NUM_GROUP = 69,
    parameter int unsigned NUM_SLOT = 75,
    parameter bit REDUCED = 1'b0,
    localparam cfg_t BASE = REDUCED ? CFG_REDUCED : CFG_DEFAULT
) (
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    input  logic                        [                   23:0] hold_timeout,
    input  logic                                                  cm_hdr_valid,
    output logic                                                  cm_hdr_ready,
    input  logic                        [$bits(commit_hdr_t)-1:0] cm_hdr,
    input  logic                                                  cm_row_valid,
    output logic                                                  cm_row_ready,
    input  olm_cfg#(BASE)::commit_row_t                           cm_row,
    output logic                                                  cm_done_valid,
    output logic                        [                    1:0] cm_done_status,
    input  logic                                                  pf_req_valid,
    output logic                                                  pf_req_ready,
    input  logic                        [    $bits(pf_req_t)-1:0] pf_req,
    output logic                                                  pf_row_valid,
    output olm_cfg#(BASE)::pf_row_t                               pf_row,
    output logic                                                  pub_valid,
    output logic                        [       $bits(pub_t)-1:0] pub,
    input  logic                                                  rd_valid,
    input  logic                        [    $bits(ul_tag_t)-1:0] rd_tag,
    output logic                                                  timeout_valid,
    output logic                        [            GROUP_W-1:0] timeout_group,
    input  logic                        [            GROUP_W-1:0] watch_group,
    input  logic                        [             SLOT_W-1:0] watch_slot,
    input  logic                        [              SYM_W-1:0] watch_symbol
);

  function automatic cfg_t make_cfg();
    cfg_t cfg;
    cfg          = BASE;
    cfg.max_prb  = NUM_GROUP * cfg.prb_per_group;
    cfg.ws_slots = NUM_SLOT;
    return cfg;
  endfunction

  localparam cfg_t CFG = make_cfg();

  commit_status_e done_status;

  olm_wstore #(
      .CFG(CFG)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .hold_timeout  (hold_timeout),
      .cm_hdr_valid  (cm_hdr_valid),
      .cm_hdr_ready  (cm_hdr_ready),
      .cm_hdr        (cm_hdr),
      .cm_row_valid  (cm_row_valid),
      .cm_row_ready  (cm_row_ready),
      .cm_row        (cm_row),
      .cm_done_valid (cm_done_valid),
      .cm_done_status(done_status),
      .pf_req_valid  (pf_req_valid),
      .pf_req_ready  (pf_req_ready),
      .pf_req        (pf_req),
      .pf_row_valid  (pf_row_valid),
      .pf_row        (pf_row),
      .pub_valid     (pub_valid),
      .pub           (pub),
      .rd_valid      (rd_valid),
      .rd_tag        (rd_tag),
      .timeout_valid (timeout_valid),
      .timeout_group (timeout_group)
  );

  assign cm_done_status = done_status;

  olm_wstore_hazard_check u_check (
      .clk         (clk),
      .rst_n       (rst_n),
      .watch_group (watch_group),
      .watch_slot  (watch_slot),
      .watch_symbol(watch_symbol),
      .cm_hdr_valid(cm_hdr_valid),
      .cm_hdr_ready(cm_hdr_ready),
      .cm_hdr      (cm_hdr),
      .pub_valid   (pub_valid),
      .pub         (pub),
      .rd_valid    (rd_valid),
      .rd_tag      (rd_tag)
  );

endmodule
