module olm_wstore_hazard
  import olm_pkg::*;
#(
    parameter type tag_t = ul_tag_t
) (
    input  logic               clk,
    // verilator lint_off SYNCASYNCNET
    // the assertions' disable iff samples the reset, the logic uses it only asynchronously
    input  logic               rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic               rd_valid,
    // verilator lint_off UNUSEDSIGNAL
    // only the position fields of the beat tag are used
    input  tag_t               rd_tag,
    // verilator lint_on UNUSEDSIGNAL
    input  logic [GROUP_W-1:0] group,
    input  logic [ SLOT_W-1:0] slot,
    input  logic [  SYM_W-1:0] symbol,
    input  ver_t               prev_ver,
    input  ver_t               cur_ver,
    output logic               hold_rule,
    output logic               release_hold
);

  logic               pos_valid_q;
  logic [ SLOT_W-1:0] pos_slot_q;
  logic [  SYM_W-1:0] pos_symbol_q;
  logic               first_valid_q;
  logic [GROUP_W-1:0] first_group_q;
  logic               new_symbol;
  logic [ SLOT_W-1:0] slot_diff;
  logic               same_slot;
  logic               slot_later;
  logic               passed_first;
  logic               passed_symbol;
  logic               stale;
  logic               release_q;

  // reader position
  assign new_symbol = !pos_valid_q || rd_tag.slot != pos_slot_q || rd_tag.symbol != pos_symbol_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pos_valid_q   <= 1'b0;
      pos_slot_q    <= '0;
      pos_symbol_q  <= '0;
      first_valid_q <= 1'b0;
      first_group_q <= '0;
    end else if (rd_valid) begin
      pos_valid_q  <= 1'b1;
      pos_slot_q   <= rd_tag.slot;
      pos_symbol_q <= rd_tag.symbol;
      if (rd_tag.grp_first) begin
        first_valid_q <= 1'b1;
        first_group_q <= rd_tag.group;
      end else if (new_symbol) begin
        first_valid_q <= 1'b0;
      end
    end
  end

  // release conditions, slots compared in serial-number arithmetic
  assign slot_diff = pos_slot_q - slot;
  assign same_slot = slot_diff == '0;
  assign slot_later = !same_slot && !slot_diff[SLOT_W-1];

  assign passed_first = pos_valid_q && same_slot && pos_symbol_q == symbol && first_valid_q &&
      first_group_q >= group;
  assign passed_symbol = pos_valid_q && (slot_later || (same_slot && pos_symbol_q > symbol));
  assign stale = !(cur_ver.valid && prev_ver.valid && cur_ver.slot == prev_ver.slot &&
      cur_ver.idx == prev_ver.idx);

  assign hold_rule = passed_first || passed_symbol || stale;

  // registered to keep the compare off the table write path
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_q <= 1'b0;
    end else begin
      release_q <= hold_rule;
    end
  end

  assign release_hold = release_q;

`ifndef SYNTHESIS
`ifdef FORMAL
  f_first_in_position :
  assert property (@(posedge clk) !rst_n || !first_valid_q || pos_valid_q);
`else
  a_first_in_position :
  assert property (@(posedge clk) disable iff (!rst_n) first_valid_q |-> pos_valid_q);
  a_release_registered :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> release_hold == $past(hold_rule));
`endif
`endif

endmodule
