module olm_regs_tb
  import olm_pkg::*;
#(
    parameter bit REDUCED = 1'b0,
    localparam cfg_t CFG = REDUCED ? CFG_REDUCED : CFG_DEFAULT
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic                                              psel,
    input  logic                                              penable,
    input  logic                                              pwrite,
    input  logic                     [                  11:0] paddr,
    input  logic                     [                  31:0] pwdata,
    input  logic                     [                   3:0] pstrb,
    output logic                     [                  31:0] prdata,
    output logic                                              pready,
    output logic                                              pslverr,
    output logic                     [     $bits(ctrl_t)-1:0] ctrl,
    output logic                                              soft_rst,
    input  logic                     [  $bits(ing_evt_t)-1:0] ing_evt,
    input  logic                     [  $bits(seq_evt_t)-1:0] seq_evt,
    input  logic                     [ $bits(ulap_evt_t)-1:0] ulap_evt,
    input  olm_cfg#(CFG)::dlap_evt_t                          dlap_evt,
    input  logic                                              ws_ul_timeout,
    input  logic                     [           GROUP_W-1:0] ws_ul_timeout_group,
    input  logic                     [$bits(dl_sw_evt_t)-1:0] dl_sw_evt,
    output logic                                              irq,
    input  logic                                              ul_slot_valid,
    input  logic                     [            SLOT_W-1:0] ul_slot,
    input  logic                                              dl_slot_valid,
    input  logic                     [            SLOT_W-1:0] dl_slot,
    input  logic                                              busy_force,
    output logic                                              alloc_busy,
    output logic                                              alloc_swap,
    output logic                                              alloc_carry,
    input  logic                                              ce_req_valid,
    input  logic                     [$bits(alloc_req_t)-1:0] ce_req,
    output logic                     [$bits(alloc_rsp_t)-1:0] ce_rsp
);

  ctrl_t             ctrl_out;
  alloc_wr_t         alloc_wr;
  logic              alloc_wr_valid;
  logic              alloc_arm;
  logic              alloc_armed;
  alloc_wr_t         alloc_rd;
  logic              alloc_rd_valid;
  logic       [31:0] alloc_rd_data;
  alloc_rsp_t        ce_rsp_out;
  alloc_rsp_t        ul_rsp_unused;
  alloc_rsp_t        dl_rsp_unused;
  logic              copy_busy;

  olm_regs #(
      .CFG(CFG)
  ) u_regs (
      .clk                (clk),
      .rst_n              (rst_n),
      .psel               (psel),
      .penable            (penable),
      .pwrite             (pwrite),
      .paddr              (paddr),
      .pwdata             (pwdata),
      .pstrb              (pstrb),
      .pprot              (3'b000),
      .prdata             (prdata),
      .pready             (pready),
      .pslverr            (pslverr),
      .ctrl               (ctrl_out),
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
      .ing_evt            (ing_evt_t'(ing_evt)),
      .seq_evt            (seq_evt_t'(seq_evt)),
      .ulap_evt           (ulap_evt_t'(ulap_evt)),
      .dlap_evt           (dlap_evt),
      .ws_ul_timeout      (ws_ul_timeout),
      .ws_ul_timeout_group(ws_ul_timeout_group),
      .dl_sw_evt          (dl_sw_evt_t'(dl_sw_evt)),
      .irq                (irq)
  );

  olm_alloc #(
      .CFG(CFG)
  ) u_alloc (
      .clk          (clk),
      .rst_n        (rst_n),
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
      .busy         (copy_busy),
      .ce_req_valid (ce_req_valid),
      .ce_req       (alloc_req_t'(ce_req)),
      .ce_rsp       (ce_rsp_out),
      .ul_req_valid (1'b0),
      .ul_req       ('0),
      .ul_rsp       (ul_rsp_unused),
      .dl_req_valid (1'b0),
      .dl_req       ('0),
      .dl_rsp       (dl_rsp_unused)
  );

  // the harness can also hold busy on its own, to reach every wait-state case
  assign alloc_busy = copy_busy || busy_force;
  assign ctrl       = ctrl_out;
  assign ce_rsp     = ce_rsp_out;

endmodule
