module olm_alloc_tb
  import olm_pkg::*;
#(
    parameter bit REDUCED = 1'b0,
    localparam cfg_t CFG = REDUCED ? CFG_REDUCED : CFG_DEFAULT
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          wr_valid,
    input  logic [ $bits(alloc_wr_t)-1:0] wr,
    input  logic                          arm,
    output logic                          armed,
    input  logic                          rd_valid,
    input  logic [ $bits(alloc_wr_t)-1:0] rd,
    output logic [                  31:0] rd_data,
    input  logic                          ul_slot_valid,
    input  logic [            SLOT_W-1:0] ul_slot,
    input  logic                          dl_slot_valid,
    input  logic [            SLOT_W-1:0] dl_slot,
    output logic                          swap,
    output logic                          carry,
    output logic                          busy,
    input  logic                          ce_req_valid,
    input  logic [$bits(alloc_req_t)-1:0] ce_req,
    output logic [$bits(alloc_rsp_t)-1:0] ce_rsp,
    input  logic                          ul_req_valid,
    input  logic [$bits(alloc_req_t)-1:0] ul_req,
    output logic [$bits(alloc_rsp_t)-1:0] ul_rsp,
    input  logic                          dl_req_valid,
    input  logic [$bits(alloc_req_t)-1:0] dl_req,
    output logic [$bits(alloc_rsp_t)-1:0] dl_rsp
);

  alloc_rsp_t ce_rsp_out;
  alloc_rsp_t ul_rsp_out;
  alloc_rsp_t dl_rsp_out;

  olm_alloc #(
      .CFG(CFG)
  ) u_alloc (
      .clk          (clk),
      .rst_n        (rst_n),
      .wr_valid     (wr_valid),
      .wr           (alloc_wr_t'(wr)),
      .arm          (arm),
      .armed        (armed),
      .rd_valid     (rd_valid),
      .rd           (alloc_wr_t'(rd)),
      .rd_data      (rd_data),
      .ul_slot_valid(ul_slot_valid),
      .ul_slot      (ul_slot),
      .dl_slot_valid(dl_slot_valid),
      .dl_slot      (dl_slot),
      .swap         (swap),
      .carry        (carry),
      .busy         (busy),
      .ce_req_valid (ce_req_valid),
      .ce_req       (alloc_req_t'(ce_req)),
      .ce_rsp       (ce_rsp_out),
      .ul_req_valid (ul_req_valid),
      .ul_req       (alloc_req_t'(ul_req)),
      .ul_rsp       (ul_rsp_out),
      .dl_req_valid (dl_req_valid),
      .dl_req       (alloc_req_t'(dl_req)),
      .dl_rsp       (dl_rsp_out)
  );

  assign ce_rsp = ce_rsp_out;
  assign ul_rsp = ul_rsp_out;
  assign dl_rsp = dl_rsp_out;

endmodule
