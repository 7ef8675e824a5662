module olm_ulapply_reduced
  import olm_pkg::*;
(
    input logic  clk,
    input logic  rst_n,
    input logic  out_rst_n,
    input ctrl_t ctrl,

    input logic                            ul_valid,
    input olm_cfg#(CFG_REDUCED)::ul_beat_t ul_beat,

    output logic                           pf_req_valid,
    input  logic                           pf_req_ready,
    output pf_req_t                        pf_req,
    input  logic                           pf_row_valid,
    input  olm_cfg#(CFG_REDUCED)::pf_row_t pf_row,
    input  logic                           pub_valid,
    input  pub_t                           pub,

    output logic                                  m_ul_layer_tvalid,
    input  logic                                  m_ul_layer_tready,
    output olm_cfg#(CFG_REDUCED)::ul_out_beat_t   m_ul_layer_tdata,
    output olm_cfg#(CFG_REDUCED)::ul_layer_user_t m_ul_layer_tuser,
    output logic                                  m_ul_layer_tlast,

    output ulap_evt_t evt
);

  olm_ulapply #(
      .CFG(CFG_REDUCED)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .out_rst_n        (out_rst_n),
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
      .evt              (evt)
  );

endmodule
