module olm_wstore_free
  import olm_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    localparam int unsigned NUM_SLOT = CFG.ws_slots,
    localparam int unsigned SLOT_IDX_W = $clog2(NUM_SLOT)
) (
    input  logic                  clk,
    // verilator lint_off SYNCASYNCNET
    // the assertions' disable iff samples the reset, the logic uses it only asynchronously
    input  logic                  rst_n,
    // verilator lint_on SYNCASYNCNET
    output logic                  pick_valid,
    output logic [SLOT_IDX_W-1:0] pick_slot,
    input  logic                  take_valid,
    input  logic                  unmap_valid,
    input  logic                  unmap_held,
    input  logic [SLOT_IDX_W-1:0] unmap_slot,
    input  logic                  discard_valid,
    input  logic [SLOT_IDX_W-1:0] discard_slot,
    input  logic                  release_valid,
    input  logic [SLOT_IDX_W-1:0] release_slot,
    output logic [  NUM_SLOT-1:0] free_mask,
    output logic                  held_valid,
    output logic [SLOT_IDX_W-1:0] held_slot
);

  logic [  NUM_SLOT-1:0] free_q;
  logic [  NUM_SLOT-1:0] free_next;
  logic                  held_done;
  logic                  pick_any;
  logic [SLOT_IDX_W-1:0] pick_next;

  assign held_done = held_valid && release_valid && release_slot == held_slot;

  // bitmap update
  always_comb begin
    free_next = free_q;
    if (take_valid) begin
      free_next[pick_slot] = 1'b0;
    end
    if (unmap_valid && !unmap_held) begin
      free_next[unmap_slot] = 1'b1;
    end
    if (discard_valid) begin
      free_next[discard_slot] = 1'b1;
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
  // keeps the store busy for longer than that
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
      if (unmap_valid && unmap_held) begin
        held_valid <= 1'b1;
        held_slot  <= unmap_slot;
      end else if (held_done) begin
        held_valid <= 1'b0;
      end
    end
  end

  assign free_mask = free_q;

`ifndef SYNTHESIS
`ifdef FORMAL
  f_pick_free :
  assert property (@(posedge clk) !rst_n || !pick_valid || free_q[pick_slot]);
  f_unmap_used :
  assert property (@(posedge clk) !rst_n || !unmap_valid || !free_q[unmap_slot]);
  f_discard_used :
  assert property (@(posedge clk) !rst_n || !discard_valid || !free_q[discard_slot]);
  f_held_single :
  assert property (@(posedge clk)
    !rst_n || !(unmap_valid && unmap_held) || !held_valid || held_done);
  f_held_used :
  assert property (@(posedge clk) !rst_n || !held_valid || !free_q[held_slot]);
`else
  a_pick_free :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> free_q[pick_slot]);
  a_unmap_used :
  assert property (@(posedge clk) disable iff (!rst_n) unmap_valid |-> !free_q[unmap_slot]);
  a_discard_used :
  assert property (@(posedge clk) disable iff (!rst_n) discard_valid |-> !free_q[discard_slot]);
  a_held_single :
  assert property (@(posedge clk) disable iff (!rst_n)
    unmap_valid && unmap_held && held_valid |-> held_done);
  a_held_used :
  assert property (@(posedge clk) disable iff (!rst_n) held_valid |-> !free_q[held_slot]);
  a_pick_known :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> 32'(pick_slot) < NUM_SLOT);
`endif
`endif

endmodule
