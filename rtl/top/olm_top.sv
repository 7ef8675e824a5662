module olm_top
  import olm_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    // uplink antenna stream
    input logic                                                s_ul_ant_tvalid,
    input olm_cfg#(CFG)::ant_beat_t                            s_ul_ant_tdata,
    input logic                     [$bits(ul_ant_user_t)-1:0] s_ul_ant_tuser,
    input logic                                                s_ul_ant_tlast,

    // channel estimates
    input logic                                            s_ce_tvalid,
    input olm_cfg#(CFG)::ant_beat_t                        s_ce_tdata,
    input logic                     [$bits(ce_user_t)-1:0] s_ce_tuser,
    input logic                                            s_ce_tlast,

    // downlink layers
    input logic                                                    s_dl_layer_tvalid,
    input olm_cfg#(CFG)::layer_beat_t                              s_dl_layer_tdata,
    input logic                       [$bits(dl_layer_user_t)-1:0] s_dl_layer_tuser,
    input logic                                                    s_dl_layer_tlast,

    // detected uplink layers
    output logic                          m_ul_layer_tvalid,
    input  logic                          m_ul_layer_tready,
    output olm_cfg#(CFG)::ul_out_beat_t   m_ul_layer_tdata,
    output olm_cfg#(CFG)::ul_layer_user_t m_ul_layer_tuser,
    output logic                          m_ul_layer_tlast,

    // precoded downlink antennas
    output logic                                                m_dl_ant_tvalid,
    input  logic                                                m_dl_ant_tready,
    output olm_cfg#(CFG)::ant_beat_t                            m_dl_ant_tdata,
    output logic                     [$bits(dl_ant_user_t)-1:0] m_dl_ant_tuser,
    output logic                                                m_dl_ant_tlast,

    // register access
    input  logic        s_apb_psel,
    input  logic        s_apb_penable,
    input  logic        s_apb_pwrite,
    input  logic [11:0] s_apb_paddr,
    input  logic [31:0] s_apb_pwdata,
    input  logic [ 3:0] s_apb_pstrb,
    input  logic [ 2:0] s_apb_pprot,
    output logic [31:0] s_apb_prdata,
    output logic        s_apb_pready,
    output logic        s_apb_pslverr,

    output logic irq
);

  localparam sizes_t SZ = olm_sizes(CFG);

  typedef olm_cfg#(CFG)::ant_beat_t ant_beat_t;
  typedef olm_cfg#(CFG)::job_idx_t job_idx_t;
  typedef olm_cfg#(CFG)::ul_beat_t ul_beat_t;
  typedef olm_cfg#(CFG)::dl_beat_t dl_beat_t;
  typedef olm_cfg#(CFG)::job_t job_t;
  typedef olm_cfg#(CFG)::gram_cmd_t gram_cmd_t;
  typedef olm_cfg#(CFG)::gram_rsp_t gram_rsp_t;
  typedef olm_cfg#(CFG)::inv_cmd_t inv_cmd_t;
  typedef olm_cfg#(CFG)::inv_rsp_t inv_rsp_t;
  typedef olm_cfg#(CFG)::wform_cmd_t wform_cmd_t;
  typedef olm_cfg#(CFG)::wform_rsp_t wform_rsp_t;
  typedef olm_cfg#(CFG)::arow_t arow_t;
  typedef olm_cfg#(CFG)::ainv_row_t ainv_row_t;
  typedef olm_cfg#(CFG)::ldl_t ldl_t;
  typedef olm_cfg#(CFG)::commit_row_t commit_row_t;
  typedef olm_cfg#(CFG)::pf_row_t pf_row_t;
  typedef olm_cfg#(CFG)::dlap_evt_t dlap_evt_t;
  typedef logic [SZ.hbuf_aw-1:0] hbuf_addr_t;

  olm_cfg_check #(.CFG(CFG)) u_cfg_check ();

  // resets
  logic sys_rst_n;
  logic dp_rst_n;
  logic soft_rst;
  logic dp_rst_in_n;

  olm_rst_sync u_sys_rst (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(sys_rst_n)
  );

  // the soft reset is a flop output of olm_regs, so it may drive the asynchronous input
  assign dp_rst_in_n = rst_n && !soft_rst;

  olm_rst_sync u_dp_rst (
      .clk       (clk),
      .rst_n     (dp_rst_in_n),
      .rst_sync_n(dp_rst_n)
  );

  // registers and allocation
  ctrl_t                   ctrl;
  alloc_wr_t               alloc_wr;
  logic                    alloc_wr_valid;
  logic                    alloc_arm;
  logic                    alloc_armed;
  alloc_wr_t               alloc_rd;
  logic                    alloc_rd_valid;
  logic      [       31:0] alloc_rd_data;
  logic                    alloc_carry;
  logic                    alloc_swap;
  logic                    alloc_busy;
  dl_sw_evt_t              dl_sw_evt;

  ing_evt_t                ing_evt;
  seq_evt_t                seq_evt;
  ulap_evt_t               ulap_evt;
  dlap_evt_t               dlap_evt;
  logic                    ws_ul_timeout;
  logic      [GROUP_W-1:0] ws_ul_timeout_group;

  olm_regs #(
      .CFG(CFG)
  ) u_regs (
      .clk                (clk),
      .rst_n              (sys_rst_n),
      .psel               (s_apb_psel),
      .penable            (s_apb_penable),
      .pwrite             (s_apb_pwrite),
      .paddr              (s_apb_paddr),
      .pwdata             (s_apb_pwdata),
      .pstrb              (s_apb_pstrb),
      .pprot              (s_apb_pprot),
      .prdata             (s_apb_prdata),
      .pready             (s_apb_pready),
      .pslverr            (s_apb_pslverr),
      .ctrl               (ctrl),
      .soft_rst           (soft_rst),
      .alloc_wr_valid     (alloc_wr_valid),
      .alloc_wr           (alloc_wr),
      .alloc_arm          (alloc_arm),
      .alloc_armed        (alloc_armed),
      .alloc_busy         (alloc_busy),
      .alloc_rd_valid     (alloc_rd_valid),
      .alloc_rd           (alloc_rd),
      .alloc_rd_data      (alloc_rd_data),
      .alloc_carry        (alloc_carry),
      .alloc_swap         (alloc_swap),
      .ing_evt            (ing_evt),
      .seq_evt            (seq_evt),
      .ulap_evt           (ulap_evt),
      .dlap_evt           (dlap_evt),
      .ws_ul_timeout      (ws_ul_timeout),
      .ws_ul_timeout_group(ws_ul_timeout_group),
      .dl_sw_evt          (dl_sw_evt),
      .irq                (irq)
  );

  logic                    ul_slot_valid;
  logic       [SLOT_W-1:0] ul_slot;
  logic                    dl_slot_valid;
  logic       [SLOT_W-1:0] dl_slot;
  logic                    ce_alloc_req_valid;
  alloc_req_t              ce_alloc_req;
  alloc_rsp_t              ce_alloc_rsp;
  logic                    ul_alloc_req_valid;
  alloc_req_t              ul_alloc_req;
  alloc_rsp_t              ul_alloc_rsp;
  logic                    dl_alloc_req_valid;
  alloc_req_t              dl_alloc_req;
  alloc_rsp_t              dl_alloc_rsp;

  olm_alloc #(
      .CFG(CFG)
  ) u_alloc (
      .clk          (clk),
      .rst_n        (sys_rst_n),
      .wr_valid     (alloc_wr_valid),
      .wr           (alloc_wr),
      .arm          (alloc_arm),
      .armed        (alloc_armed),
      .rd_valid     (alloc_rd_valid),
      .rd           (alloc_rd),
      .rd_data      (alloc_rd_data),
      .ul_slot_valid(ul_slot_valid),
      .ul_slot      (ul_slot),
      .dl_slot_valid(dl_slot_valid),
      .dl_slot      (dl_slot),
      .swap         (alloc_swap),
      .carry        (alloc_carry),
      .busy         (alloc_busy),
      .ce_req_valid (ce_alloc_req_valid),
      .ce_req       (ce_alloc_req),
      .ce_rsp       (ce_alloc_rsp),
      .ul_req_valid (ul_alloc_req_valid),
      .ul_req       (ul_alloc_req),
      .ul_rsp       (ul_alloc_rsp),
      .dl_req_valid (dl_alloc_req_valid),
      .dl_req       (dl_alloc_req),
      .dl_rsp       (dl_alloc_rsp)
  );

  // ingress and H buffer
  logic       ul_valid;
  ul_beat_t   ul_beat;
  logic       dl_valid;
  dl_beat_t   dl_beat;
  logic       hbuf_wr_valid;
  hbuf_addr_t hbuf_wr_addr;
  ant_beat_t  hbuf_wr_data;
  logic       job_valid;
  logic       job_ready;
  job_t       job;
  logic       free_valid;
  job_idx_t   free_hslot;
  logic       srs_valid;
  srs_acc_t   srs;

  olm_ingress #(
      .CFG(CFG)
  ) u_ingress (
      .clk               (clk),
      .rst_n             (dp_rst_n),
      .sys_rst_n         (sys_rst_n),
      .ctrl              (ctrl),
      .s_ul_ant_tvalid   (s_ul_ant_tvalid),
      .s_ul_ant_tdata    (s_ul_ant_tdata),
      .s_ul_ant_tuser    (s_ul_ant_tuser),
      .s_ul_ant_tlast    (s_ul_ant_tlast),
      .s_ce_tvalid       (s_ce_tvalid),
      .s_ce_tdata        (s_ce_tdata),
      .s_ce_tuser        (s_ce_tuser),
      .s_ce_tlast        (s_ce_tlast),
      .s_dl_layer_tvalid (s_dl_layer_tvalid),
      .s_dl_layer_tdata  (s_dl_layer_tdata),
      .s_dl_layer_tuser  (s_dl_layer_tuser),
      .s_dl_layer_tlast  (s_dl_layer_tlast),
      .ul_valid          (ul_valid),
      .ul_beat           (ul_beat),
      .ul_slot_valid     (ul_slot_valid),
      .ul_slot           (ul_slot),
      .ce_alloc_req_valid(ce_alloc_req_valid),
      .ce_alloc_req      (ce_alloc_req),
      .ce_alloc_rsp      (ce_alloc_rsp),
      .ul_alloc_req_valid(ul_alloc_req_valid),
      .ul_alloc_req      (ul_alloc_req),
      .ul_alloc_rsp      (ul_alloc_rsp),
      .dl_alloc_req_valid(dl_alloc_req_valid),
      .dl_alloc_req      (dl_alloc_req),
      .dl_alloc_rsp      (dl_alloc_rsp),
      .dl_valid          (dl_valid),
      .dl_beat           (dl_beat),
      .dl_slot_valid     (dl_slot_valid),
      .dl_slot           (dl_slot),
      .hbuf_wr_valid     (hbuf_wr_valid),
      .hbuf_wr_addr      (hbuf_wr_addr),
      .hbuf_wr_data      (hbuf_wr_data),
      .job_valid         (job_valid),
      .job_ready         (job_ready),
      .job               (job),
      .free_valid        (free_valid),
      .free_hslot        (free_hslot),
      .srs_valid         (srs_valid),
      .srs               (srs),
      .evt               (ing_evt)
  );

  logic       gram_hb_req_valid;
  logic       gram_hb_req_ready;
  hbuf_addr_t gram_hb_req_addr;
  logic       gram_hb_rsp_valid;
  ant_beat_t  gram_hb_rsp_data;
  logic       wf_hb_req_valid;
  logic       wf_hb_req_ready;
  hbuf_addr_t wf_hb_req_addr;
  logic       wf_hb_rsp_valid;
  ant_beat_t  wf_hb_rsp_data;

  olm_hbuf #(
      .CFG(CFG)
  ) u_hbuf (
      .clk          (clk),
      .rst_n        (dp_rst_n),
      .wr_valid     (hbuf_wr_valid),
      .wr_addr      (hbuf_wr_addr),
      .wr_data      (hbuf_wr_data),
      .rd0_req_valid(gram_hb_req_valid),
      .rd0_req_ready(gram_hb_req_ready),
      .rd0_req_addr (gram_hb_req_addr),
      .rd0_rsp_valid(gram_hb_rsp_valid),
      .rd0_rsp_data (gram_hb_rsp_data),
      .rd1_req_valid(wf_hb_req_valid),
      .rd1_req_ready(wf_hb_req_ready),
      .rd1_req_addr (wf_hb_req_addr),
      .rd1_rsp_valid(wf_hb_rsp_valid),
      .rd1_rsp_data (wf_hb_rsp_data)
  );

  // weight pipeline
  logic       gram_cmd_valid;
  logic       gram_cmd_ready;
  gram_cmd_t  gram_cmd;
  logic       gram_rsp_valid;
  logic       gram_rsp_ready;
  gram_rsp_t  gram_rsp;
  logic       inv_cmd_valid;
  logic       inv_cmd_ready;
  inv_cmd_t   inv_cmd;
  logic       inv_rsp_valid;
  logic       inv_rsp_ready;
  inv_rsp_t   inv_rsp;
  logic       wf_cmd_valid;
  logic       wf_cmd_ready;
  wform_cmd_t wf_cmd;
  logic       wf_rsp_valid;
  logic       wf_rsp_ready;
  wform_rsp_t wf_rsp;

  olm_seq #(
      .CFG       (CFG),
      .JOB_T     (job_t),
      .GRAM_CMD_T(gram_cmd_t),
      .GRAM_RSP_T(gram_rsp_t),
      .INV_CMD_T (inv_cmd_t),
      .INV_RSP_T (inv_rsp_t),
      .WF_CMD_T  (wform_cmd_t),
      .WF_RSP_T  (wform_rsp_t)
  ) u_seq (
      .clk           (clk),
      .rst_n         (dp_rst_n),
      .ctrl          (ctrl),
      .job_valid     (job_valid),
      .job_ready     (job_ready),
      .job           (job),
      .free_valid    (free_valid),
      .free_hslot    (free_hslot),
      .gram_cmd_valid(gram_cmd_valid),
      .gram_cmd_ready(gram_cmd_ready),
      .gram_cmd      (gram_cmd),
      .gram_rsp_valid(gram_rsp_valid),
      .gram_rsp_ready(gram_rsp_ready),
      .gram_rsp      (gram_rsp),
      .inv_cmd_valid (inv_cmd_valid),
      .inv_cmd_ready (inv_cmd_ready),
      .inv_cmd       (inv_cmd),
      .inv_rsp_valid (inv_rsp_valid),
      .inv_rsp_ready (inv_rsp_ready),
      .inv_rsp       (inv_rsp),
      .wf_cmd_valid  (wf_cmd_valid),
      .wf_cmd_ready  (wf_cmd_ready),
      .wf_cmd        (wf_cmd),
      .wf_rsp_valid  (wf_rsp_valid),
      .wf_rsp_ready  (wf_rsp_ready),
      .wf_rsp        (wf_rsp),
      .evt           (seq_evt)
  );

  logic  a_valid;
  logic  a_ready;
  arow_t a_row;

  olm_gram #(
      .CFG(CFG)
  ) u_gram (
      .clk         (clk),
      .rst_n       (dp_rst_n),
      .cmd_valid   (gram_cmd_valid),
      .cmd_ready   (gram_cmd_ready),
      .cmd         (gram_cmd),
      .rsp_valid   (gram_rsp_valid),
      .rsp_ready   (gram_rsp_ready),
      .rsp         (gram_rsp),
      .hb_req_valid(gram_hb_req_valid),
      .hb_req_ready(gram_hb_req_ready),
      .hb_req_addr (gram_hb_req_addr),
      .hb_rsp_valid(gram_hb_rsp_valid),
      .hb_rsp_data (gram_hb_rsp_data),
      .a_valid     (a_valid),
      .a_ready     (a_ready),
      .a           (a_row)
  );

  logic      ainv_valid;
  logic      ainv_ready;
  ainv_row_t ainv_row;
  ldl_t      ainv_ldl;

  olm_inv #(
      .CFG(CFG)
  ) u_inv (
      .clk       (clk),
      .rst_n     (dp_rst_n),
      .pivot_thr (ctrl.pivot_thr),
      .cmd_valid (inv_cmd_valid),
      .cmd_ready (inv_cmd_ready),
      .cmd       (inv_cmd),
      .rsp_valid (inv_rsp_valid),
      .rsp_ready (inv_rsp_ready),
      .rsp       (inv_rsp),
      .a_valid   (a_valid),
      .a_ready   (a_ready),
      .a         (a_row),
      .ainv_valid(ainv_valid),
      .ainv_ready(ainv_ready),
      .ainv      (ainv_row),
      .ainv_ldl  (ainv_ldl)
  );

  logic           cm_hdr_valid;
  logic           cm_hdr_ready;
  commit_hdr_t    cm_hdr;
  logic           cm_row_valid;
  logic           cm_row_ready;
  commit_row_t    cm_row;
  logic           cm_done_valid;
  commit_status_e cm_done_status;
  logic           dl_cm_hdr_valid;
  logic           dl_cm_hdr_ready;
  commit_hdr_t    dl_cm_hdr;
  logic           dl_cm_row_valid;
  logic           dl_cm_row_ready;
  commit_row_t    dl_cm_row;
  logic           dl_cm_done_valid;
  commit_status_e dl_cm_done_status;

  olm_wform #(
      .CFG(CFG)
  ) u_wform (
      .clk              (clk),
      .rst_n            (dp_rst_n),
      .ctrl             (ctrl),
      .cmd_valid        (wf_cmd_valid),
      .cmd_ready        (wf_cmd_ready),
      .cmd              (wf_cmd),
      .rsp_valid        (wf_rsp_valid),
      .rsp_ready        (wf_rsp_ready),
      .rsp              (wf_rsp),
      .ainv_valid       (ainv_valid),
      .ainv_ready       (ainv_ready),
      .ainv             (ainv_row),
      .ainv_ldl         (ainv_ldl),
      .hb_req_valid     (wf_hb_req_valid),
      .hb_req_ready     (wf_hb_req_ready),
      .hb_req_addr      (wf_hb_req_addr),
      .hb_rsp_valid     (wf_hb_rsp_valid),
      .hb_rsp_data      (wf_hb_rsp_data),
      .cm_hdr_valid     (cm_hdr_valid),
      .cm_hdr_ready     (cm_hdr_ready),
      .cm_hdr           (cm_hdr),
      .cm_row_valid     (cm_row_valid),
      .cm_row_ready     (cm_row_ready),
      .cm_row           (cm_row),
      .cm_done_valid    (cm_done_valid),
      .cm_done_status   (cm_done_status),
      .dl_cm_hdr_valid  (dl_cm_hdr_valid),
      .dl_cm_hdr_ready  (dl_cm_hdr_ready),
      .dl_cm_hdr        (dl_cm_hdr),
      .dl_cm_row_valid  (dl_cm_row_valid),
      .dl_cm_row_ready  (dl_cm_row_ready),
      .dl_cm_row        (dl_cm_row),
      .dl_cm_done_valid (dl_cm_done_valid),
      .dl_cm_done_status(dl_cm_done_status)
  );

  // uplink weight store and detection
  logic    pf_req_valid;
  logic    pf_req_ready;
  pf_req_t pf_req;
  logic    pf_row_valid;
  pf_row_t pf_row;
  logic    pub_valid;
  pub_t    pub;

  olm_wstore #(
      .CFG(CFG),
      .DIR(DIR_UL)
  ) u_wstore_ul (
      .clk           (clk),
      .rst_n         (dp_rst_n),
      .hold_timeout  (ctrl.hold_timeout),
      .cm_hdr_valid  (cm_hdr_valid),
      .cm_hdr_ready  (cm_hdr_ready),
      .cm_hdr        (cm_hdr),
      .cm_row_valid  (cm_row_valid),
      .cm_row_ready  (cm_row_ready),
      .cm_row        (cm_row),
      .cm_done_valid (cm_done_valid),
      .cm_done_status(cm_done_status),
      .pf_req_valid  (pf_req_valid),
      .pf_req_ready  (pf_req_ready),
      .pf_req        (pf_req),
      .pf_row_valid  (pf_row_valid),
      .pf_row        (pf_row),
      .pub_valid     (pub_valid),
      .pub           (pub),
      .rd_valid      (ul_valid),
      .rd_tag        (ul_beat.tag),
      .timeout_valid (ws_ul_timeout),
      .timeout_group (ws_ul_timeout_group)
  );

  olm_ulapply #(
      .CFG(CFG)
  ) u_ulapply (
      .clk              (clk),
      .rst_n            (dp_rst_n),
      .out_rst_n        (sys_rst_n),
      .ctrl             (ctrl),
      .ul_valid         (ul_valid),
      .ul_beat          (ul_beat),
      .pf_req_valid     (pf_req_valid),
      .pf_req_ready     (pf_req_ready),
      .pf_req           (pf_req),
      .pf_row_valid     (pf_row_valid),
      .pf_row           (pf_row),
      .pub_valid        (pub_valid),
      .pub              (pub),
      .m_ul_layer_tvalid(m_ul_layer_tvalid),
      .m_ul_layer_tready(m_ul_layer_tready),
      .m_ul_layer_tdata (m_ul_layer_tdata),
      .m_ul_layer_tuser (m_ul_layer_tuser),
      .m_ul_layer_tlast (m_ul_layer_tlast),
      .evt              (ulap_evt)
  );

  // downlink weight store and precoding
  logic        dl_acc_valid;
  srs_acc_t    dl_acc;
  logic        dl_occ_valid;
  dl_occ_t     dl_occ;
  logic        dl_occ_rsp_valid;
  dl_occ_rsp_t dl_occ_rsp;
  logic        dl_pf_row_valid;
  pf_row_t     dl_pf_row;

  olm_wstore_dl #(
      .CFG(CFG)
  ) u_wstore_dl (
      .clk           (clk),
      .rst_n         (dp_rst_n),
      .dl_switch     (ctrl.dl_switch),
      .cm_hdr_valid  (dl_cm_hdr_valid),
      .cm_hdr_ready  (dl_cm_hdr_ready),
      .cm_hdr        (dl_cm_hdr),
      .cm_row_valid  (dl_cm_row_valid),
      .cm_row_ready  (dl_cm_row_ready),
      .cm_row        (dl_cm_row),
      .cm_done_valid (dl_cm_done_valid),
      .cm_done_status(dl_cm_done_status),
      .acc_valid     (dl_acc_valid),
      .acc           (dl_acc),
      .occ_valid     (dl_occ_valid),
      .occ           (dl_occ),
      .occ_rsp_valid (dl_occ_rsp_valid),
      .occ_rsp       (dl_occ_rsp),
      .pf_row_valid  (dl_pf_row_valid),
      .pf_row        (dl_pf_row),
      .sw_evt        (dl_sw_evt)
  );

  olm_dlapply #(
      .CFG(CFG)
  ) u_dlapply (
      .clk            (clk),
      .rst_n          (dp_rst_n),
      .out_rst_n      (sys_rst_n),
      .dl_valid       (dl_valid),
      .dl_beat        (dl_beat),
      .srs_valid      (srs_valid),
      .srs            (srs),
      .acc_valid      (dl_acc_valid),
      .acc            (dl_acc),
      .occ_valid      (dl_occ_valid),
      .occ            (dl_occ),
      .occ_rsp_valid  (dl_occ_rsp_valid),
      .occ_rsp        (dl_occ_rsp),
      .pf_row_valid   (dl_pf_row_valid),
      .pf_row         (dl_pf_row),
      .m_dl_ant_tvalid(m_dl_ant_tvalid),
      .m_dl_ant_tready(m_dl_ant_tready),
      .m_dl_ant_tdata (m_dl_ant_tdata),
      .m_dl_ant_tuser (m_dl_ant_tuser),
      .m_dl_ant_tlast (m_dl_ant_tlast),
      .evt            (dlap_evt)
  );

`ifndef SYNTHESIS
  // a downlink commit never waits for the precoder, so it always ends published or discarded
  a_dl_commit_done :
  assert property (@(posedge clk) disable iff (!dp_rst_n)
    dl_cm_done_valid |-> dl_cm_done_status == CM_PUBLISHED);
`endif

endmodule
