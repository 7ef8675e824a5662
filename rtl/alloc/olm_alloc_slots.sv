module olm_alloc_slots
  import olm_pkg::*;
  import olm_alloc_pkg::*;
(
    input  logic                    clk,
    // the assertions sample the asynchronous reset in disable iff
    // verilator lint_off SYNCASYNCNET
    input  logic                    rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                    ul_slot_valid,
    input  logic   [    SLOT_W-1:0] ul_slot,
    input  logic                    dl_slot_valid,
    input  logic   [    SLOT_W-1:0] dl_slot,
    input  logic                    arm_now,
    input  logic                    busy,
    output logic                    swap,
    output logic                    carry,
    output logic                    shadow_armed,
    output table_t [NUM_TABLES-1:0] tables,
    output table_t [NUM_TABLES-1:0] next_tables,
    output logic   [    BANK_W-1:0] shadow_bank,
    output logic                    fresh
);

  // boundary from either stream, the newer slot wins
  logic              ul_boundary;
  logic              dl_boundary;
  logic              boundary;
  logic [SLOT_W-1:0] new_slot;
  logic              use_shadow;
  logic              take_shadow;

  assign ul_boundary = ul_slot_valid && (!tables[0].valid || newer(ul_slot, tables[0].slot));
  assign dl_boundary = dl_slot_valid && (!tables[0].valid || newer(dl_slot, tables[0].slot));
  assign boundary    = ul_boundary || dl_boundary;

  always_comb begin
    if (ul_boundary && dl_boundary) begin
      new_slot = newer(dl_slot, ul_slot) ? dl_slot : ul_slot;
    end else if (dl_boundary) begin
      new_slot = dl_slot;
    end else begin
      new_slot = ul_slot;
    end
  end

  // Events go out in the boundary cycle itself, so that the status bits and counters change at
  // the same edge as the tables and the armed bit.
  assign use_shadow  = shadow_armed || arm_now;
  assign swap        = boundary && use_shadow;
  assign carry       = boundary && !use_shadow;

  // A swap during a copy finds the shadow equal to the copy's source, which is the active table's
  // bank, so the new table shares that bank as a carry would.
  assign take_shadow = swap && !busy;

  // lowest bank that neither the shadow nor a table kept by this boundary holds
  logic [NUM_BANKS-1:0] kept;
  logic [   BANK_W-1:0] free_bank;

  always_comb begin
    kept              = '0;
    kept[shadow_bank] = 1'b1;
    for (int unsigned t = 0; t + 1 < NUM_TABLES; t++) begin
      if (tables[t].valid && !tables[t].blank) begin
        kept[tables[t].bank] = 1'b1;
      end
    end
  end

  always_comb begin
    free_bank = '0;
    for (int b = NUM_BANKS - 1; b >= 0; b--) begin
      if (!kept[b]) begin
        free_bank = BANK_W'(b);
      end
    end
  end

  table_t new_table;

  always_comb begin
    new_table       = tables[0];
    new_table.valid = 1'b1;
    new_table.slot  = new_slot;
    if (take_shadow) begin
      new_table.blank = 1'b0;
      new_table.bank  = shadow_bank;
    end else begin
      new_table.blank = tables[0].blank || !tables[0].valid;
    end
  end

  // each table moves one place older, and the third newest is dropped
  always_comb begin
    next_tables = tables;
    if (boundary) begin
      for (int unsigned t = NUM_TABLES - 1; t > 0; t--) begin
        next_tables[t] = tables[t-1];
      end
      next_tables[0] = new_table;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned t = 0; t < NUM_TABLES; t++) begin
        tables[t] <= '{valid: 1'b0, blank: 1'b1, slot: '0, bank: '0};
      end
      shadow_armed <= 1'b0;
      shadow_bank  <= FIRST_BANK;
      fresh        <= 1'b1;
    end else begin
      tables <= next_tables;
      if (boundary) begin
        shadow_armed <= 1'b0;
      end else if (arm_now) begin
        shadow_armed <= 1'b1;
      end
      if (take_shadow) begin
        shadow_bank <= free_bank;
        if (free_bank == FIRST_BANK) begin
          fresh <= 1'b0;
        end
      end
    end
  end

`ifndef SYNTHESIS
  a_one_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) !(swap && carry));
  a_boundary_newer :
  assert property (@(posedge clk) disable iff (!rst_n) boundary && tables[0].valid |-> newer(
      new_slot, tables[0].slot
  ));
  a_boundary_sets :
  assert property (@(posedge clk) disable iff (!rst_n)
    boundary |=> tables[0].valid && (tables[0].slot == $past(
      new_slot
  )) && !shadow_armed);
  a_free_bank :
  assert property (@(posedge clk) disable iff (!rst_n) take_shadow |-> !kept[free_bank]);
  a_copy_source_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    busy |-> tables[0].valid && !tables[0].blank);

  for (genvar t = 0; t < NUM_TABLES; t++) begin : g_table_checks
    a_shadow_not_table :
    assert property (@(posedge clk) disable iff (!rst_n)
      tables[t].valid && !tables[t].blank |-> (tables[t].bank != shadow_bank));
    a_invalid_blank :
    assert property (@(posedge clk) disable iff (!rst_n) !tables[t].valid |-> tables[t].blank);
    if (t > 0) begin : g_order
      a_tables_ordered :
      assert property (@(posedge clk) disable iff (!rst_n)
        tables[t].valid |-> tables[t-1].valid && newer(
          tables[t-1].slot, tables[t].slot
      ));
    end
    for (genvar u = t + 1; u < NUM_TABLES; u++) begin : g_pair
      a_tables_distinct :
      assert property (@(posedge clk) disable iff (!rst_n)
        tables[t].valid && tables[u].valid |-> (tables[t].slot != tables[u].slot));
    end
  end
`endif

endmodule
