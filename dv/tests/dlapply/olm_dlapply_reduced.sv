module olm_dlapply_reduced
  import olm_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic out_rst_n,

    input logic                            dl_valid,
    input olm_cfg#(CFG_REDUCED)::dl_beat_t dl_beat,
    input logic                            srs_valid,
    input srs_acc_t                        srs,

    output logic                           acc_valid,
    output srs_acc_t                       acc,
    output logic                           occ_valid,
    output dl_occ_t                        occ,
    input  logic                           occ_rsp_valid,
    input  dl_occ_rsp_t                    occ_rsp,
    input  logic                           pf_row_valid,
    input  olm_cfg#(CFG_REDUCED)::pf_row_t pf_row,

    output logic                             m_dl_ant_tvalid,
    input  logic                             m_dl_ant_tready,
    output olm_cfg#(CFG_REDUCED)::ant_beat_t m_dl_ant_tdata,
    output dl_ant_user_t                     m_dl_ant_tuser,
    output logic                             m_dl_ant_tlast,

    output olm_cfg#(CFG_REDUCED)::dlap_evt_t evt
);

  olm_dlapply #(
      .CFG(CFG_REDUCED)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .out_rst_n      (out_rst_n),
      .dl_valid       (dl_valid),
      .dl_beat        (dl_beat),
      .srs_valid      (srs_valid),
      .srs            (srs),
      .acc_valid      (acc_valid),
      .acc            (acc),
      .occ_valid      (occ_valid),
      .occ            (occ),
      .occ_rsp_valid  (occ_rsp_valid),
      .occ_rsp        (occ_rsp),
      .pf_row_valid   (pf_row_valid),
      .pf_row         (pf_row),
      .m_dl_ant_tvalid(m_dl_ant_tvalid),
      .m_dl_ant_tready(m_dl_ant_tready),
      .m_dl_ant_tdata (m_dl_ant_tdata),
      .m_dl_ant_tuser (m_dl_ant_tuser),
      .m_dl_ant_tlast (m_dl_ant_tlast),
      .evt            (evt)
  );

endmodule
