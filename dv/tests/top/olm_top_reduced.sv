module olm_top_reduced
  import olm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // uplink antenna stream
    input logic                                                        s_ul_ant_tvalid,
    input olm_cfg#(CFG_REDUCED)::ant_beat_t                            s_ul_ant_tdata,
    input logic                             [$bits(ul_ant_user_t)-1:0] s_ul_ant_tuser,
    input logic                                                        s_ul_ant_tlast,

    // channel estimates
    input logic                                                    s_ce_tvalid,
    input olm_cfg#(CFG_REDUCED)::ant_beat_t                        s_ce_tdata,
    input logic                             [$bits(ce_user_t)-1:0] s_ce_tuser,
    input logic                                                    s_ce_tlast,

    // downlink layers
    input logic                                                            s_dl_layer_tvalid,
    input olm_cfg#(CFG_REDUCED)::layer_beat_t                              s_dl_layer_tdata,
    input logic                               [$bits(dl_layer_user_t)-1:0] s_dl_layer_tuser,
    input logic                                                            s_dl_layer_tlast,

    // detected uplink layers
    output logic                                  m_ul_layer_tvalid,
    input  logic                                  m_ul_layer_tready,
    output olm_cfg#(CFG_REDUCED)::ul_out_beat_t   m_ul_layer_tdata,
    output olm_cfg#(CFG_REDUCED)::ul_layer_user_t m_ul_layer_tuser,
    output logic                                  m_ul_layer_tlast,

    // precoded downlink antennas
    output logic                                                        m_dl_ant_tvalid,
    input  logic                                                        m_dl_ant_tready,
    output olm_cfg#(CFG_REDUCED)::ant_beat_t                            m_dl_ant_tdata,
    output logic                             [$bits(dl_ant_user_t)-1:0] m_dl_ant_tuser,
    output logic                                                        m_dl_ant_tlast,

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

  olm_top #(
      .CFG(CFG_REDUCED)
  ) u_top (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_ul_ant_tvalid  (s_ul_ant_tvalid),
      .s_ul_ant_tdata   (s_ul_ant_tdata),
      .s_ul_ant_tuser   (s_ul_ant_tuser),
      .s_ul_ant_tlast   (s_ul_ant_tlast),
      .s_ce_tvalid      (s_ce_tvalid),
      .s_ce_tdata       (s_ce_tdata),
      .s_ce_tuser       (s_ce_tuser),
      .s_ce_tlast       (s_ce_tlast),
      .s_dl_layer_tvalid(s_dl_layer_tvalid),
      .s_dl_layer_tdata (s_dl_layer_tdata),
      .s_dl_layer_tuser (s_dl_layer_tuser),
      .s_dl_layer_tlast (s_dl_layer_tlast),
      .m_ul_layer_tvalid(m_ul_layer_tvalid),
      .m_ul_layer_tready(m_ul_layer_tready),
      .m_ul_layer_tdata (m_ul_layer_tdata),
      .m_ul_layer_tuser (m_ul_layer_tuser),
      .m_ul_layer_tlast (m_ul_layer_tlast),
      .m_dl_ant_tvalid  (m_dl_ant_tvalid),
      .m_dl_ant_tready  (m_dl_ant_tready),
      .m_dl_ant_tdata   (m_dl_ant_tdata),
      .m_dl_ant_tuser   (m_dl_ant_tuser),
      .m_dl_ant_tlast   (m_dl_ant_tlast),
      .s_apb_psel       (s_apb_psel),
      .s_apb_penable    (s_apb_penable),
      .s_apb_pwrite     (s_apb_pwrite),
      .s_apb_paddr      (s_apb_paddr),
      .s_apb_pwdata     (s_apb_pwdata),
      .s_apb_pstrb      (s_apb_pstrb),
      .s_apb_pprot      (s_apb_pprot),
      .s_apb_prdata     (s_apb_prdata),
      .s_apb_pready     (s_apb_pready),
      .s_apb_pslverr    (s_apb_pslverr),
      .irq              (irq)
  );

endmodule
