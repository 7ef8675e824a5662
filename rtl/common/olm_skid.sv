module olm_skid #(
    parameter type T = logic
) (
    input  logic clk,
    // verilator lint_off SYNCASYNCNET
    // the assertions' disable iff samples the reset, the logic uses it only asynchronously
    input  logic rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic in_valid,
    output logic in_ready,
    input  T     in_data,
    output logic out_valid,
    input  logic out_ready,
    output T     out_data
);

  T     skid_data;
  logic skid_valid;
  logic active;

  // no transfer is accepted while the buffer is in reset
  assign in_ready = active && !skid_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active     <= 1'b0;
      out_valid  <= 1'b0;
      skid_valid <= 1'b0;
    end else begin
      active <= 1'b1;
      if (out_ready || !out_valid) begin
        out_valid  <= skid_valid || (in_valid && in_ready);
        skid_valid <= 1'b0;
      end else if (in_valid && in_ready) begin
        skid_valid <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_ready || !out_valid) begin
      out_data <= skid_valid ? skid_data : in_data;
    end
    if (in_valid && in_ready && out_valid && !out_ready) begin
      skid_data <= in_data;
    end
  end

`ifndef SYNTHESIS
  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));
  a_skid_behind_out :
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid |-> out_valid);
`endif

endmodule
