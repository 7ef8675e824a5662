module olm_dlapply_occ
  import olm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // tagged layer beats and counted SRS groups
    input logic     dl_valid,
    // subcarrier and symbol end are not needed for the occurrence
    /* verilator lint_off UNUSEDSIGNAL */
    input dl_tag_t  tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     srs_valid,
    input srs_acc_t srs,

    // first beat of an occurrence and its fetch
    output logic start,
    output logic fetch,
    output logic fetch_sel,
    output logic fill_sel,

    // switch events to the downlink bank, in port order
    output logic     acc_valid,
    output srs_acc_t acc,
    output logic     occ_valid,
    output dl_occ_t  occ
);

  // The occurrence leaves one cycle after its first beat, and an SRS group is held so that both
  // reach the bank as many cycles after their own port cycle. At equal port cycles the bank
  // takes the SRS group first.
  localparam int unsigned OCC_LAT = 1;
  localparam int unsigned ACC_LAT = DL_BEAT_LAT + OCC_LAT - SRS_ACC_LAT;
  localparam int unsigned GAP_W = $clog2(DL_OCC_SPACING + 1);

  if (SRS_ACC_LAT > DL_BEAT_LAT) begin : g_align_check
    $error("olm_dlapply_occ: an SRS group must not reach the unit later than a layer beat");
  end

  // occurrence boundary
  logic               seen;
  logic [ SLOT_W-1:0] last_slot;
  logic [  SYM_W-1:0] last_symbol;
  logic [GROUP_W-1:0] last_group;

  assign start = dl_valid && (!seen || tag.grp_first || (tag.slot != last_slot) ||
                              (tag.symbol != last_symbol) || (tag.group != last_group));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen <= 1'b0;
    end else if (dl_valid) begin
      seen <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (dl_valid) begin
      last_slot   <= tag.slot;
      last_symbol <= tag.symbol;
      last_group  <= tag.group;
    end
  end

  // spacing from the last fetching occurrence
  logic [GAP_W-1:0] since_fetch;
  logic             near;

  assign near  = since_fetch < GAP_W'(DL_OCC_SPACING);
  assign fetch = start && (tag.layers != '0) && !near;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_fetch <= GAP_W'(DL_OCC_SPACING);
    end else if (fetch) begin
      since_fetch <= GAP_W'(1);
    end else if (near) begin
      since_fetch <= since_fetch + 1'b1;
    end
  end

  // buffers alternate from one fetch to the next
  assign fetch_sel = !fill_sel;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_sel <= 1'b1;
    end else if (fetch) begin
      fill_sel <= fetch_sel;
    end
  end

  // occurrence to the bank
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occ_valid <= 1'b0;
    end else begin
      occ_valid <= start;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      occ.fetch  <= fetch;
      occ.group  <= tag.group;
      occ.slot   <= tag.slot;
      occ.symbol <= tag.symbol;
    end
  end

  // SRS groups to the bank
  logic     [ACC_LAT-1:0] srs_valid_q;
  srs_acc_t               srs_q       [ACC_LAT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      srs_valid_q <= '0;
    end else begin
      srs_valid_q[0] <= srs_valid;
      for (int i = 1; i < ACC_LAT; i++) begin
        srs_valid_q[i] <= srs_valid_q[i-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    srs_q[0] <= srs;
    for (int i = 1; i < ACC_LAT; i++) begin
      srs_q[i] <= srs_q[i-1];
    end
  end

  assign acc_valid = srs_valid_q[ACC_LAT-1];
  assign acc       = srs_q[ACC_LAT-1];

`ifndef SYNTHESIS
  // fetching first beats, one bit per cycle, kept apart from the counter
  logic [DL_OCC_SPACING-2:0] fetch_history;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_history <= '0;
    end else begin
      fetch_history <= {fetch_history[DL_OCC_SPACING-3:0], fetch};
    end
  end

  a_beat_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) dl_valid |=> !dl_valid);

  // one fetch at a time
  a_fetch_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) fetch |-> fetch_history == '0);

  // a first beat with layers fetches unless a fetch started fewer than the spacing cycles ago
  a_fetch_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
    start && (tag.layers != '0) |-> fetch == (fetch_history == '0));

  a_fetch_first :
  assert property (@(posedge clk) disable iff (!rst_n) fetch |-> start && (tag.layers != '0));

  // every first beat reaches the bank, and the fetching ones swap buffers
  a_occ_follows :
  assert property (@(posedge clk) disable iff (!rst_n) start |=> occ_valid && (occ.fetch == $past(
      fetch
  )) && (occ.group == $past(
      tag.group
  )) && (occ.slot == $past(
      tag.slot
  )) && (occ.symbol == $past(
      tag.symbol
  )));

  a_occ_only_first :
  assert property (@(posedge clk) disable iff (!rst_n) occ_valid |-> $past(start));

  a_fill_swap :
  assert property (@(posedge clk) disable iff (!rst_n) fetch |=> fill_sel == $past(fetch_sel));

  // port order: the SRS group keeps its distance to the layer beats
  a_acc_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    srs_valid |-> ##ACC_LAT acc_valid && (acc == $past(
      srs, ACC_LAT
  )));

  a_acc_only_srs :
  assert property (@(posedge clk) disable iff (!rst_n) acc_valid |-> $past(srs_valid, ACC_LAT));
`endif

endmodule
