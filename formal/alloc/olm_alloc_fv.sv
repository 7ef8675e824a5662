module olm_alloc_fv
  import olm_pkg::*;
#(
    localparam cfg_t CFG = CFG_DEFAULT
) (
    input logic              clk,
    input logic              rst_in_n,
    input logic              wr_valid,
    input alloc_wr_t         wr,
    input logic              arm,
    input logic              rd_valid,
    input alloc_wr_t         rd,
    input logic              ul_slot_valid,
    input logic [SLOT_W-1:0] ul_slot,
    input logic              dl_slot_valid,
    input logic [SLOT_W-1:0] dl_slot,
    input logic              ce_req_valid,
    input alloc_req_t        ce_req,
    input logic              ul_req_valid,
    input alloc_req_t        ul_req,
    input logic              dl_req_valid,
    input alloc_req_t        dl_req
);

  // reset in the first cycle, later whenever the solver chooses
  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  assign rst_n = !init_q && rst_in_n;

  // outputs are left open
  logic        armed;
  logic [31:0] rd_data;
  logic        swap;
  logic        carry;
  logic        busy;
  alloc_rsp_t  ce_rsp;
  alloc_rsp_t  ul_rsp;
  alloc_rsp_t  dl_rsp;

  olm_alloc #(
      .CFG(CFG)
  ) u_alloc (
      .clk          (clk),
      .rst_n        (rst_n),
      .wr_valid     (wr_valid),
      .wr           (wr),
      .arm          (arm),
      .armed        (armed),
      .rd_valid     (rd_valid),
      .rd           (rd),
      .rd_data      (rd_data),
      .ul_slot_valid(ul_slot_valid),
      .ul_slot      (ul_slot),
      .dl_slot_valid(dl_slot_valid),
      .dl_slot      (dl_slot),
      .swap         (swap),
      .carry        (carry),
      .busy         (busy),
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

endmodule
