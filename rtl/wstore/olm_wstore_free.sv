module olm_wstore_free #(
    parameter  int unsigned NUM_SLOT   = 75,
    parameter  int unsigned NUM_FREE   = 2,
    localparam int unsigned SLOT_IDX_W = $clog2(NUM_SLOT)
) (
    input  logic                                  clk,
    // verilator lint_off SYNCASYNCNET
    // the assertions' disable iff samples the reset, the logic uses it only asynchronously
    input  logic                                  rst_n,
    // verilator lint_on SYNCASYNCNET
    output logic                                  pick_valid,
    output logic [SLOT_IDX_W-1:0]                 pick_slot,
    input  logic                                  take_valid,
    input  logic [  NUM_FREE-1:0]                 free_valid,
    input  logic [  NUM_FREE-1:0][SLOT_IDX_W-1:0] free_slot,
    input  logic                                  hold_valid,
    input  logic [SLOT_IDX_W-1:0]                 hold_slot,
    input  logic                                  release_valid,
    output logic [  NUM_SLOT-1:0]                 free_mask,
    output logic                                  held_valid,
    output logic [SLOT_IDX_W-1:0]                 held_slot
);

  logic [  NUM_SLOT-1:0] free_q;
  logic [  NUM_SLOT-1:0] free_next;
  logic                  held_done;
  logic                  pick_any;
  logic [SLOT_IDX_W-1:0] pick_next;

  assign held_done = held_valid && release_valid;

  // bitmap update
  always_comb begin
    free_next = free_q;
    if (take_valid) begin
      free_next[pick_slot] = 1'b0;
    end
    for (int i = 0; i < NUM_FREE; i++) begin
      if (free_valid[i]) begin
        free_next[free_slot[i]] = 1'b1;
      end
    end
    if (held_done) begin
      free_next[held_slot] = 1'b1;
    end
  end

  // lowest free slot
  always_comb begin
    pick_any  = 1'b0;
    pick_next = '0;
    for (int s = NUM_SLOT - 1; s >= 0; s--) begin
      if (free_q[s]) begin
        pick_any  = 1'b1;
        pick_next = SLOT_IDX_W'(s);
      end
    end
  end

  // the pick lags the bitmap by one cycle, which is safe because the commit that took a slot
  // keeps the bank busy for longer than that
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q     <= '1;
      pick_valid <= 1'b0;
      pick_slot  <= '0;
      held_valid <= 1'b0;
      held_slot  <= '0;
    end else begin
      free_q     <= free_next;
      pick_valid <= pick_any && !take_valid;
      pick_slot  <= pick_next;
      if (hold_valid) begin
        held_valid <= 1'b1;
        held_slot  <= hold_slot;
      end else if (held_done) begin
        held_valid <= 1'b0;
      end
    end
  end

  assign free_mask = free_q;

`ifndef SYNTHESIS
  logic [NUM_FREE-1:0] free_used_ok;
  logic                hold_used_ok;
  logic                free_distinct_ok;

  // a freed slot is in use, in range, neither held nor taken, and freed once
  for (genvar i = 0; i < NUM_FREE; i++) begin : g_used
    assign free_used_ok[i] = !free_valid[i] ||
        (!free_q[free_slot[i]] && 32'(free_slot[i]) < NUM_SLOT &&
        !(held_valid && held_slot == free_slot[i]) && !(take_valid && pick_slot == free_slot[i]));
  end

  assign hold_used_ok = !hold_valid || (!free_q[hold_slot] && 32'(hold_slot) < NUM_SLOT &&
      !(take_valid && pick_slot == hold_slot));

  always_comb begin
    free_distinct_ok = 1'b1;
    for (int i = 0; i < NUM_FREE; i++) begin
      if (free_valid[i] && hold_valid && free_slot[i] == hold_slot) begin
        free_distinct_ok = 1'b0;
      end
      for (int j = i + 1; j < NUM_FREE; j++) begin
        if (free_valid[i] && free_valid[j] && free_slot[i] == free_slot[j]) begin
          free_distinct_ok = 1'b0;
        end
      end
    end
  end

`ifdef FORMAL
  f_pick_free :
  assert property (@(posedge clk) !rst_n || !pick_valid || free_q[pick_slot]);
  f_free_used :
  assert property (@(posedge clk) !rst_n || &free_used_ok);
  f_hold_used :
  assert property (@(posedge clk) !rst_n || hold_used_ok);
  f_free_distinct :
  assert property (@(posedge clk) !rst_n || free_distinct_ok);
  f_held_single :
  assert property (@(posedge clk) !rst_n || !hold_valid || !held_valid || held_done);
  f_held_used :
  assert property (@(posedge clk) !rst_n || !held_valid || !free_q[held_slot]);
`else
  a_pick_free :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> free_q[pick_slot]);
  a_free_used :
  assert property (@(posedge clk) disable iff (!rst_n) &free_used_ok);
  a_hold_used :
  assert property (@(posedge clk) disable iff (!rst_n) hold_used_ok);
  a_free_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) free_distinct_ok);
  a_held_single :
  assert property (@(posedge clk) disable iff (!rst_n) hold_valid && held_valid |-> held_done);
  a_held_used :
  assert property (@(posedge clk) disable iff (!rst_n) held_valid |-> !free_q[held_slot]);
  a_pick_known :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> 32'(pick_slot) < NUM_SLOT);
`endif
`endif

endmodule
