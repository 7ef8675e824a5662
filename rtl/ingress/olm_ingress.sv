module olm_ingress
  import olm_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    parameter type control_t = olm_pkg::ctrl_t,
    parameter type req_t = olm_pkg::alloc_req_t,
    parameter type rsp_t = olm_pkg::alloc_rsp_t,
    parameter type evt_t = olm_pkg::ing_evt_t,
    parameter type srs_t = olm_pkg::srs_acc_t
) (
    input  logic                                                    clk,
    // the assertions sample the asynchronous reset in disable iff
    // verilator lint_off SYNCASYNCNET
    input  logic                                                    rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                                                    sys_rst_n,
    // only enable and the PRB count are used here
    // verilator lint_off UNUSEDSIGNAL
    input  control_t                                                ctrl,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                                    s_ul_ant_tvalid,
    input  olm_cfg#(CFG)::ant_beat_t                                s_ul_ant_tdata,
    input  logic                       [  $bits(ul_ant_user_t)-1:0] s_ul_ant_tuser,
    input  logic                                                    s_ul_ant_tlast,
    input  logic                                                    s_ce_tvalid,
    input  olm_cfg#(CFG)::ant_beat_t                                s_ce_tdata,
    input  logic                       [      $bits(ce_user_t)-1:0] s_ce_tuser,
    input  logic                                                    s_ce_tlast,
    input  logic                                                    s_dl_layer_tvalid,
    input  olm_cfg#(CFG)::layer_beat_t                              s_dl_layer_tdata,
    input  logic                       [$bits(dl_layer_user_t)-1:0] s_dl_layer_tuser,
    input  logic                                                    s_dl_layer_tlast,
    output logic                                                    ul_valid,
    output olm_cfg#(CFG)::ul_beat_t                                 ul_beat,
    output logic                                                    ul_slot_valid,
    output logic                       [                SLOT_W-1:0] ul_slot,
    output logic                                                    ce_alloc_req_valid,
    output req_t                                                    ce_alloc_req,
    input  rsp_t                                                    ce_alloc_rsp,
    output logic                                                    ul_alloc_req_valid,
    output req_t                                                    ul_alloc_req,
    input  rsp_t                                                    ul_alloc_rsp,
    output logic                                                    dl_alloc_req_valid,
    output req_t                                                    dl_alloc_req,
    input  rsp_t                                                    dl_alloc_rsp,
    output logic                                                    dl_valid,
    output olm_cfg#(CFG)::dl_beat_t                                 dl_beat,
    output logic                                                    dl_slot_valid,
    output logic                       [                SLOT_W-1:0] dl_slot,
    output logic                                                    hbuf_wr_valid,
    output logic                       [olm_sizes(CFG).hbuf_aw-1:0] hbuf_wr_addr,
    output olm_cfg#(CFG)::ant_beat_t                                hbuf_wr_data,
    output logic                                                    job_valid,
    input  logic                                                    job_ready,
    output olm_cfg#(CFG)::job_t                                     job,
    input  logic                                                    free_valid,
    input  olm_cfg#(CFG)::job_idx_t                                 free_hslot,
    output logic                                                    srs_valid,
    output srs_t                                                    srs,
    output evt_t                                                    evt
);

  localparam sizes_t SZ = olm_sizes(CFG);
  localparam int unsigned COUNT_W = $clog2(2 * SZ.sc_per_group * SZ.max_group + 1);

  // symbol geometry from N_PRB, static while traffic runs
  logic [SC_W-1:0]    sc_limit;
  logic [COUNT_W-1:0] beat_limit;
  logic [GROUP_W-1:0] num_groups;

  assign sc_limit = SC_W'({ctrl.n_prb, 3'b000}) + SC_W'({ctrl.n_prb, 2'b00});
  assign beat_limit = COUNT_W'({sc_limit, 1'b0});
  assign num_groups = GROUP_W'((PRB_W'(ctrl.n_prb) + PRB_W'(CFG.prb_per_group - 1)) >> $clog2(
      CFG.prb_per_group
  ));

  // uplink antenna stream
  logic ul_drop;
  logic ul_framing;
  logic ul_length;
  logic ul_lone;

  olm_ingress_ul #(
      .CFG  (CFG),
      .req_t(req_t),
      .rsp_t(rsp_t)
  ) u_ul (
      .clk        (clk),
      .rst_n      (rst_n),
      .sys_rst_n  (sys_rst_n),
      .enable     (ctrl.enable),
      .sc_limit   (sc_limit),
      .beat_limit (beat_limit),
      .s_tvalid   (s_ul_ant_tvalid),
      .s_tdata    (s_ul_ant_tdata),
      .s_tuser    (ul_ant_user_t'(s_ul_ant_tuser)),
      .s_tlast    (s_ul_ant_tlast),
      .ul_valid   (ul_valid),
      .ul_beat    (ul_beat),
      .slot_valid (ul_slot_valid),
      .slot       (ul_slot),
      .req_valid  (ul_alloc_req_valid),
      .req        (ul_alloc_req),
      .rsp        (ul_alloc_rsp),
      .evt_drop   (ul_drop),
      .evt_framing(ul_framing),
      .evt_length (ul_length),
      .evt_lone   (ul_lone)
  );

  // channel estimates
  logic                    ce_drop;
  ce_cause_e               ce_cause;
  logic      [GROUP_W-1:0] ce_group;
  logic                    ce_dir;
  logic                    kbest_accept;
  logic                    kbest_linear;

  olm_ingress_ce #(
      .CFG  (CFG),
      .req_t(req_t),
      .rsp_t(rsp_t),
      .srs_t(srs_t)
  ) u_ce (
      .clk             (clk),
      .rst_n           (rst_n),
      .enable          (ctrl.enable),
      .num_groups      (num_groups),
      .s_tvalid        (s_ce_tvalid),
      .s_tdata         (s_ce_tdata),
      .s_tuser         (ce_user_t'(s_ce_tuser)),
      .s_tlast         (s_ce_tlast),
      .req_valid       (ce_alloc_req_valid),
      .req             (ce_alloc_req),
      .rsp             (ce_alloc_rsp),
      .hbuf_wr_valid   (hbuf_wr_valid),
      .hbuf_wr_addr    (hbuf_wr_addr),
      .hbuf_wr_data    (hbuf_wr_data),
      .job_valid       (job_valid),
      .job_ready       (job_ready),
      .job             (job),
      .free_valid      (free_valid),
      .free_hslot      (free_hslot),
      .srs_valid       (srs_valid),
      .srs             (srs),
      .evt_drop        (ce_drop),
      .evt_cause       (ce_cause),
      .evt_group       (ce_group),
      .evt_dir         (ce_dir),
      .evt_kbest_accept(kbest_accept),
      .evt_kbest_linear(kbest_linear)
  );

  // downlink layers
  logic              dl_drop;
  logic              dl_framing;
  logic              dl_overflow;
  logic [SLOT_W-1:0] dl_ov_slot;
  logic [ SYM_W-1:0] dl_ov_symbol;
  logic [  SC_W-1:0] dl_ov_subc;

  olm_ingress_dl #(
      .CFG  (CFG),
      .req_t(req_t),
      .rsp_t(rsp_t)
  ) u_dl (
      .clk          (clk),
      .rst_n        (rst_n),
      .sys_rst_n    (sys_rst_n),
      .enable       (ctrl.enable),
      .sc_limit     (sc_limit),
      .s_tvalid     (s_dl_layer_tvalid),
      .s_tdata      (s_dl_layer_tdata),
      .s_tuser      (dl_layer_user_t'(s_dl_layer_tuser)),
      .s_tlast      (s_dl_layer_tlast),
      .dl_valid     (dl_valid),
      .dl_beat      (dl_beat),
      .slot_valid   (dl_slot_valid),
      .slot         (dl_slot),
      .req_valid    (dl_alloc_req_valid),
      .req          (dl_alloc_req),
      .rsp          (dl_alloc_rsp),
      .evt_drop     (dl_drop),
      .evt_framing  (dl_framing),
      .evt_overflow (dl_overflow),
      .evt_ov_slot  (dl_ov_slot),
      .evt_ov_symbol(dl_ov_symbol),
      .evt_ov_subc  (dl_ov_subc)
  );

  always_comb begin
    evt              = '0;
    evt.ul_drop      = ul_drop;
    evt.ul_framing   = ul_framing;
    evt.ul_length    = ul_length;
    evt.ul_lone      = ul_lone;
    evt.ce_drop      = ce_drop;
    evt.ce_cause     = ce_cause;
    evt.ce_group     = ce_group;
    evt.ce_dir       = ce_dir;
    evt.kbest_accept = kbest_accept;
    evt.kbest_linear = kbest_linear;
    evt.dl_drop      = dl_drop;
    evt.dl_framing   = dl_framing;
    evt.dl_overflow  = dl_overflow;
    evt.dl_ov_slot   = dl_ov_slot;
    evt.dl_ov_symbol = dl_ov_symbol;
    evt.dl_ov_subc   = dl_ov_subc;
  end

`ifndef SYNTHESIS
  a_prb_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ctrl.n_prb != '0) && (32'(ctrl.n_prb) <= CFG.max_prb));
  a_hbuf_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    hbuf_wr_valid |-> (32'(hbuf_wr_addr) < SZ.hbuf_depth));
`endif

endmodule
