module olm_dlapply_wbuf
  import olm_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    parameter type side_t = logic,
    localparam sizes_t SZ = olm_sizes(CFG),
    localparam int unsigned NUM_BUF = 2
) (
    input logic clk,
    input logic rst_n,

    // fetch presented to the bank, and the buffer it fills
    input logic fetch_sent,
    input logic fill_sel,

    // response and rows from the bank
    input logic                   occ_rsp_valid,
    input dl_occ_rsp_t            occ_rsp,
    input logic                   pf_row_valid,
    // group and version of a row are those of the fetch, checked by the unit in simulation
    /* verilator lint_off UNUSEDSIGNAL */
    input olm_cfg#(CFG)::pf_row_t pf_row,
    /* verilator lint_on UNUSEDSIGNAL */

    // sideband of the row in pf_row as the unit keeps it
    input side_t side_in,

    // row writes, also read by the hazard checks of the unit
    output logic row_we,

    // weight read
    input  logic                                        rd_sel,
    input  logic                                        rd_half,
    output olm_cfg#(CFG)::ant_beat_t [SZ.num_layer-1:0] rd_weight,

    // state of both buffers
    output logic        [NUM_BUF-1:0] hit,
    output dl_ver_out_t [NUM_BUF-1:0] ver,
    output side_t       [NUM_BUF-1:0] side
);

  localparam int unsigned SIDE_ROW = SZ.ws_side_row;

  if (DL_OCC_RSP_LAT < 2 || DL_FETCH_LAT <= DL_OCC_RSP_LAT) begin : g_latency_check
    $error("olm_dlapply_wbuf: the rows must follow the response, which takes two cycles or more");
  end

  if (DL_OCC_SPACING <= DL_FETCH_LAT + SIDE_ROW) begin : g_spacing_check
    $error("olm_dlapply_wbuf: the rows of a fetch must end before the next fetch");
  end

  logic        [       NUM_BUF-1:0] hit_q;
  dl_ver_out_t [       NUM_BUF-1:0] ver_q;

  // response of a fetching occurrence
  logic        [DL_OCC_RSP_LAT-1:0] sent_q;
  logic                             rsp_take;
  logic                             side_we;

  assign rsp_take = occ_rsp_valid && sent_q[DL_OCC_RSP_LAT-1];
  assign row_we   = pf_row_valid;
  assign side_we  = row_we && (32'(pf_row.row) == SIDE_ROW);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_q <= '0;
      hit_q  <= '0;
    end else begin
      sent_q <= {sent_q[DL_OCC_RSP_LAT-2:0], fetch_sent};
      if (rsp_take) begin
        hit_q[fill_sel] <= occ_rsp.hit;
      end
    end
  end

  // buffer writes
  for (genvar b = 0; b < NUM_BUF; b++) begin : g_buf
    always_ff @(posedge clk) begin
      if (rsp_take && (fill_sel == 1'(b))) begin
        ver_q[b].slot   <= occ_rsp.ver.slot;
        ver_q[b].symbol <= occ_rsp.ver.symbol;
      end
    end
  end

  assign hit = hit_q;
  assign ver = ver_q;

  olm_apply_wbuf_store #(
      .CFG   (CFG),
      .side_t(side_t)
  ) u_store (
      .clk      (clk),
      .fill_sel (fill_sel),
      .row_we   (row_we),
      .row_idx  (pf_row.row),
      .row_data (pf_row.data),
      .side_we  (side_we),
      .side_data(side_in),
      .rd_sel   (rd_sel),
      .rd_half  (rd_half),
      .rd_weight(rd_weight),
      .side     (side)
  );

`ifndef SYNTHESIS
  // rows due after a fetch that hit, one bit per cycle counted from the fetch
  localparam int unsigned HIT_AGE = DL_OCC_RSP_LAT + 1;
  localparam int unsigned LAST_ROW_AGE = DL_FETCH_LAT + SIDE_ROW;

  logic [LAST_ROW_AGE:1] fetch_q;
  logic [LAST_ROW_AGE:HIT_AGE] hit_age;
  logic rows_due;
  int unsigned row_due;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_q <= '0;
      hit_age <= '0;
    end else begin
      fetch_q <= {fetch_q[LAST_ROW_AGE-1:1], fetch_sent};
      hit_age <= {hit_age[LAST_ROW_AGE-1:HIT_AGE], rsp_take && occ_rsp.hit};
    end
  end

  always_comb begin
    rows_due = 1'b0;
    row_due  = 0;
    for (int i = DL_FETCH_LAT; i <= LAST_ROW_AGE; i++) begin
      if (hit_age[i]) begin
        rows_due = 1'b1;
        row_due  = i - DL_FETCH_LAT;
      end
    end
  end

  a_rsp_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_sent |-> ##DL_OCC_RSP_LAT occ_rsp_valid);

  // rows come only after a fetch that hit, in order, the sideband row last
  a_rows_after_hit :
  assert property (@(posedge clk) disable iff (!rst_n) pf_row_valid == rows_due);

  a_row_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    pf_row_valid |-> (32'(pf_row.row) == row_due) && (pf_row.last == (row_due == SIDE_ROW)));

  // one fetch at a time
  a_one_fetch :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_sent |-> (fetch_q == '0));

  a_hit_version :
  assert property (@(posedge clk) disable iff (!rst_n)
    rsp_take && occ_rsp.hit |-> occ_rsp.ver.valid);
`endif

endmodule
