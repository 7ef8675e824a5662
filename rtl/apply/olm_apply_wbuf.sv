module olm_apply_wbuf
  import olm_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    parameter type side_t,
    parameter int unsigned SIDE_READ = 0,
    localparam sizes_t SZ = olm_sizes(CFG),
    localparam int unsigned NUM_BUF = 2
) (
    input logic clk,
    input logic rst_n,

    // group occurrence control
    input  logic               start,
    input  logic [GROUP_W-1:0] start_next,
    input  logic               swap,
    output logic               cur_sel,
    output logic               nxt_complete,
    output logic [GROUP_W-1:0] nxt_group,

    // row writes, also read by the hazard checks of the unit
    output logic                       row_we,
    output logic                       row_we_buf,
    output logic [SZ.ws_row_idx_w-1:0] row_we_idx,

    // prefetch
    output logic                   pf_req_valid,
    input  logic                   pf_req_ready,
    output pf_req_t                pf_req,
    input  logic                   pf_row_valid,
    input  olm_cfg#(CFG)::pf_row_t pf_row,
    input  logic                   pub_valid,
    input  pub_t                   pub,

    // sideband of the row in pf_row as the unit keeps it, and whether the unit still reads the
    // sideband of the next buffer
    input side_t side_in,
    input logic  side_busy,

    // weight read
    input  logic                                        rd_sel,
    input  logic                                        rd_half,
    output olm_cfg#(CFG)::ant_beat_t [SZ.num_layer-1:0] rd_weight,

    // sideband of both buffers
    output side_t [NUM_BUF-1:0] side
);

  localparam int unsigned ROWS = SZ.ul_ws_rows_per_slot;
  // the last row of a run completes the sideband, the sideband row or the record row after it
  localparam int unsigned SIDE_ROW = ROWS - 1;

  // The last row of a run comes ROWS cycles after a swap at the earliest. A unit that reads the
  // sideband of a beat's buffer up to SIDE_READ cycles after the beat, later than that, gets the
  // sideband held in a register until the beats of the buffer have passed.
  localparam bit SIDE_HOLD = SIDE_READ > ROWS + 1;

  logic [NUM_BUF-1:0][GROUP_W-1:0] group_q;

  // prefetch request
  logic [GROUP_W-1:0]              awaited;
  logic [GROUP_W-1:0]              awaited_next;
  logic                            want;
  logic                            want_any;
  logic                            pub_hit;
  logic                            req_pending;
  logic                            issue;

  assign awaited_next = start ? start_next : awaited;

  // a request still waiting for its handshake reads the newest version anyway
  assign req_pending = pf_req_valid && !pf_req_ready && (pf_req.group == awaited);
  assign pub_hit = pub_valid && !start && (pub.group == awaited) && !req_pending;
  assign want_any = want || start || pub_hit;
  assign issue = want_any && !pf_req_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awaited      <= '0;
      want         <= 1'b1;
      pf_req_valid <= 1'b0;
      pf_req       <= '0;
    end else begin
      awaited <= awaited_next;
      want    <= want_any && !issue;
      if (issue) begin
        pf_req_valid <= 1'b1;
        pf_req.group <= awaited_next;
      end else if (pf_req_ready) begin
        pf_req_valid <= 1'b0;
      end
    end
  end

  // row acceptance
  logic                        run_active;
  logic  [SZ.ws_row_idx_w-1:0] run_expect;
  logic                        row_first;
  logic                        side_row_we;
  logic                        side_we;
  side_t                       side_data;
  logic                        nxt_sel;

  assign nxt_sel = !cur_sel;
  assign row_first = (pf_row.row == '0);
  assign row_we = pf_row_valid && (pf_row.group == awaited) &&
                  (row_first || (run_active && (pf_row.row == run_expect)));
  assign row_we_buf = nxt_sel;
  assign row_we_idx = pf_row.row;
  assign side_row_we = row_we && (32'(pf_row.row) == SIDE_ROW);

  // sideband write, at once or when the unit no longer reads the next buffer
  if (SIDE_HOLD) begin : g_side_hold
    logic  held;
    side_t held_data;

    assign side_we   = !side_busy && (side_row_we || (held && !(row_we && row_first)));
    assign side_data = held ? held_data : side_in;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held <= 1'b0;
      end else if (side_row_we) begin
        held <= side_busy;
      end else if (side_we || (row_we && row_first)) begin
        held <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (side_row_we) begin
        held_data <= side_in;
      end
    end
  end else begin : g_side_direct
    assign side_we   = side_row_we;
    assign side_data = side_in;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_sel      <= 1'b0;
      run_active   <= 1'b0;
      run_expect   <= '0;
      nxt_complete <= 1'b0;
    end else begin
      if (swap) begin
        cur_sel <= !cur_sel;
      end

      if (row_we) begin
        run_active <= !pf_row.last;
        run_expect <= pf_row.row + 1'b1;
      end else if (pf_row_valid || (start && (start_next != awaited))) begin
        run_active <= 1'b0;
      end

      if (swap || (row_we && row_first)) begin
        nxt_complete <= 1'b0;
      end else if (side_we) begin
        nxt_complete <= 1'b1;
      end
    end
  end

  // buffer writes
  for (genvar b = 0; b < NUM_BUF; b++) begin : g_buf
    always_ff @(posedge clk) begin
      if (side_row_we && (nxt_sel == 1'(b))) begin
        group_q[b] <= pf_row.group;
      end
    end
  end

  assign nxt_group = group_q[nxt_sel];

  olm_apply_wbuf_store #(
      .CFG   (CFG),
      .side_t(side_t)
  ) u_store (
      .clk      (clk),
      .fill_sel (nxt_sel),
      .row_we   (row_we),
      .row_idx  (pf_row.row),
      .row_data (pf_row.data),
      .side_we  (side_we),
      .side_data(side_data),
      .rd_sel   (rd_sel),
      .rd_half  (rd_half),
      .rd_weight(rd_weight),
      .side     (side)
  );

`ifndef SYNTHESIS
  logic                          prev_open;
  logic    [SZ.ws_row_idx_w-1:0] prev_row;
  logic    [        GROUP_W-1:0] prev_group;
  ver_t                          prev_ver;
  logic                          req_stall;
  pf_req_t                       req_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_open <= 1'b0;
      req_stall <= 1'b0;
    end else begin
      prev_open <= pf_row_valid && !pf_row.last;
      req_stall <= pf_req_valid && !pf_req_ready;
    end
  end

  always_ff @(posedge clk) begin
    prev_row   <= pf_row.row;
    prev_group <= pf_row.group;
    prev_ver   <= pf_row.ver;
    req_held   <= pf_req;
  end

  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_stall |-> pf_req_valid && (pf_req == req_held));

  a_rows_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    pf_row_valid && !prev_open |-> (pf_row.row == '0));

  a_rows_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
    prev_open |-> pf_row_valid && (pf_row.row == prev_row + 1'b1) && (pf_row.group == prev_group)
      && (pf_row.ver == prev_ver));

  a_row_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    pf_row_valid |-> (pf_row.last == (32'(pf_row.row) == ROWS - 1)));

  a_pub_version :
  assert property (@(posedge clk) disable iff (!rst_n) pub_valid |-> pub.ver.valid);

  // the sideband of a buffer changes only once its beats have passed
  a_side_free :
  assert property (@(posedge clk) disable iff (!rst_n) side_we |-> !side_busy);

  a_swap_complete :
  assert property (@(posedge clk) disable iff (!rst_n) swap |-> nxt_complete && !row_we);
`endif

endmodule
