module olm_ingress_tb
  import olm_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT
) (
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    input  logic                                                    dp_rst_n,
    input  logic                       [         $bits(ctrl_t)-1:0] ctrl,
    input  logic                                                    alloc_wr_valid,
    input  logic                       [     $bits(alloc_wr_t)-1:0] alloc_wr,
    input  logic                                                    alloc_arm,
    output logic                                                    alloc_armed,
    input  logic                                                    alloc_rd_valid,
    output logic                                                    alloc_busy,
    output logic                                                    alloc_swap,
    output logic                                                    alloc_carry,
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
    output logic                                                    dl_valid,
    output olm_cfg#(CFG)::dl_beat_t                                 dl_beat,
    output logic                                                    job_valid,
    input  logic                                                    job_ready,
    output olm_cfg#(CFG)::job_t                                     job,
    input  logic                                                    free_valid,
    input  olm_cfg#(CFG)::job_idx_t                                 free_hslot,
    output logic                       [      $bits(ing_evt_t)-1:0] evt,
    output logic                                                    ul_slot_valid,
    output logic                       [                SLOT_W-1:0] ul_slot,
    output logic                                                    dl_slot_valid,
    output logic                       [                SLOT_W-1:0] dl_slot,
    output logic                                                    srs_valid,
    output logic                       [      $bits(srs_acc_t)-1:0] srs,
    input  logic                                                    rd_req_valid,
    output logic                                                    rd_req_ready,
    input  logic                       [olm_sizes(CFG).hbuf_aw-1:0] rd_req_addr,
    output logic                                                    rd_rsp_valid,
    output olm_cfg#(CFG)::ant_beat_t                                rd_rsp_data
);

  logic                                                   ce_req_valid;
  alloc_req_t                                             ce_req;
  alloc_rsp_t                                             ce_rsp;
  logic                                                   ul_req_valid;
  alloc_req_t                                             ul_req;
  alloc_rsp_t                                             ul_rsp;
  logic                                                   dl_req_valid;
  alloc_req_t                                             dl_req;
  alloc_rsp_t                                             dl_rsp;
  logic                                                   hbuf_wr_valid;
  logic                      [olm_sizes(CFG).hbuf_aw-1:0] hbuf_wr_addr;
  olm_cfg #(CFG)::ant_beat_t                              hbuf_wr_data;
  logic                      [                      31:0] rd_data_unused;
  ing_evt_t                                               evt_out;
  srs_acc_t                                               srs_out;

  olm_alloc #(
      .CFG(CFG)
  ) u_alloc (
      .clk          (clk),
      .rst_n        (rst_n),
      .wr_valid     (alloc_wr_valid),
      .wr           (alloc_wr_t'(alloc_wr)),
      .arm          (alloc_arm),
      .armed        (alloc_armed),
      .rd_valid     (alloc_rd_valid),
      .rd           (alloc_wr_t'(alloc_wr)),
      .rd_data      (rd_data_unused),
      .ul_slot_valid(ul_slot_valid),
      .ul_slot      (ul_slot),
      .dl_slot_valid(dl_slot_valid),
      .dl_slot      (dl_slot),
      .swap         (alloc_swap),
      .carry        (alloc_carry),
      .busy         (alloc_busy),
      .ce_req_valid (ce_req_valid),
      .ce_req       (ce_req),
      .ce_rsp       (ce_rsp),
      .ul_req_valid (ul_req_valid),
      .ul_req       (ul_req),
      .ul_rsp       (ul_rsp),
      .dl_req_valid (dl_req_valid),
      .dl_req       (dl_req),
      .dl_rsp       (dl_rsp)
  );

  olm_ingress #(
      .CFG(CFG)
  ) u_ingress (
      .clk               (clk),
      .rst_n             (rst_n && dp_rst_n),
      .sys_rst_n         (rst_n),
      .ctrl              (ctrl_t'(ctrl)),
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
      .ce_alloc_req_valid(ce_req_valid),
      .ce_alloc_req      (ce_req),
      .ce_alloc_rsp      (ce_rsp),
      .ul_alloc_req_valid(ul_req_valid),
      .ul_alloc_req      (ul_req),
      .ul_alloc_rsp      (ul_rsp),
      .dl_alloc_req_valid(dl_req_valid),
      .dl_alloc_req      (dl_req),
      .dl_alloc_rsp      (dl_rsp),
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
      .srs               (srs_out),
      .evt               (evt_out)
  );

  olm_hbuf #(
      .CFG(CFG)
  ) u_hbuf (
      .clk          (clk),
      .rst_n        (rst_n && dp_rst_n),
      .wr_valid     (hbuf_wr_valid),
      .wr_addr      (hbuf_wr_addr),
      .wr_data      (hbuf_wr_data),
      .rd0_req_valid(rd_req_valid),
      .rd0_req_ready(rd_req_ready),
      .rd0_req_addr (rd_req_addr),
      .rd0_rsp_valid(rd_rsp_valid),
      .rd0_rsp_data (rd_rsp_data),
      .rd1_req_valid(1'b0),
      .rd1_req_ready(),
      .rd1_req_addr ('0),
      .rd1_rsp_valid(),
      .rd1_rsp_data ()
  );

  assign evt = evt_out;
  assign srs = srs_out;

endmodule
