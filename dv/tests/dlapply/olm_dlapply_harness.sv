module olm_dlapply_harness
  import olm_pkg::*;
#(
    parameter int unsigned LAYERS = CFG_DEFAULT.num_layer
) (
    input logic clk,
    input logic rst_n,
    input logic out_rst_n,

    input logic                            dl_valid,
    input olm_cfg#(CFG_DEFAULT)::dl_beat_t dl_beat,
    input logic                            srs_valid,
    input srs_acc_t                        srs,

    output logic                           acc_valid,
    output srs_acc_t                       acc,
    output logic                           occ_valid,
    output dl_occ_t                        occ,
    input  logic                           occ_rsp_valid,
    input  dl_occ_rsp_t                    occ_rsp,
    input  logic                           pf_row_valid,
    input  olm_cfg#(CFG_DEFAULT)::pf_row_t pf_row,

    output logic                             m_dl_ant_tvalid,
    input  logic                             m_dl_ant_tready,
    output olm_cfg#(CFG_DEFAULT)::ant_beat_t m_dl_ant_tdata,
    output dl_ant_user_t                     m_dl_ant_tuser,
    output logic                             m_dl_ant_tlast,

    output olm_cfg#(CFG_DEFAULT)::dlap_evt_t evt
);

  // fewer layers keep the array small, the ports keep the full-size layout
  function automatic cfg_t with_layers(int unsigned layers);
    cfg_t cfg = CFG_DEFAULT;
    cfg.num_layer = layers;
    return cfg;
  endfunction

  localparam cfg_t CFG = with_layers(LAYERS);

  olm_cfg #(CFG)::dl_beat_t dut_beat;
  olm_cfg #(CFG)::pf_row_t  dut_row;

  // the beat carries only the first LAYERS lanes, and the row number fits the shorter run
  always_comb begin
    dut_beat.tag  = dl_beat.tag;
    dut_beat.data = $bits(dut_beat.data)'(dl_beat.data);
    dut_row.group = pf_row.group;
    dut_row.ver   = pf_row.ver;
    dut_row.row   = $bits(dut_row.row)'(pf_row.row);
    dut_row.last  = pf_row.last;
    dut_row.data  = pf_row.data;
  end

  olm_dlapply #(
      .CFG(CFG)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .out_rst_n      (out_rst_n),
      .dl_valid       (dl_valid),
      .dl_beat        (dut_beat),
      .srs_valid      (srs_valid),
      .srs            (srs),
      .acc_valid      (acc_valid),
      .acc            (acc),
      .occ_valid      (occ_valid),
      .occ            (occ),
      .occ_rsp_valid  (occ_rsp_valid),
      .occ_rsp        (occ_rsp),
      .pf_row_valid   (pf_row_valid),
      .pf_row         (dut_row),
      .m_dl_ant_tvalid(m_dl_ant_tvalid),
      .m_dl_ant_tready(m_dl_ant_tready),
      .m_dl_ant_tdata (m_dl_ant_tdata),
      .m_dl_ant_tuser (m_dl_ant_tuser),
      .m_dl_ant_tlast (m_dl_ant_tlast),
      .evt            (evt)
  );

endmodule
