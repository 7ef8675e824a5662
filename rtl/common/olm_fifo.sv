module olm_fifo #(
    parameter type T = logic,
    parameter int unsigned DEPTH = 4,
    localparam int unsigned CW = $clog2(DEPTH + 1)
) (
    input  logic          clk,
    // verilator lint_off SYNCASYNCNET
    // the assertions' disable iff samples the reset, the logic uses it only asynchronously
    input  logic          rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic          in_valid,
    output logic          in_ready,
    input  T              in_data,
    output logic          out_valid,
    input  logic          out_ready,
    output T              out_data,
    output logic [CW-1:0] count
);

  localparam int unsigned PW = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  T              mem    [DEPTH];
  logic [PW-1:0] wr_ptr;
  logic [PW-1:0] rd_ptr;
  logic          push;
  logic          pop;
  logic          active;

  // no transfer is accepted while the fifo is in reset
  assign in_ready  = active && (count != CW'(DEPTH));
  assign out_valid = (count != '0);
  assign push      = in_valid && in_ready;
  assign pop       = out_valid && out_ready;
  assign out_data  = mem[rd_ptr];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
      wr_ptr <= '0;
      rd_ptr <= '0;
      count  <= '0;
    end else begin
      active <= 1'b1;
      if (push) begin
        wr_ptr <= (32'(wr_ptr) == DEPTH - 1) ? '0 : wr_ptr + 1'b1;
      end
      if (pop) begin
        rd_ptr <= (32'(rd_ptr) == DEPTH - 1) ? '0 : rd_ptr + 1'b1;
      end
      count <= count + CW'(push) - CW'(pop);
    end
  end

  // storage carries qualified data only
  always_ff @(posedge clk) begin
    if (push) begin
      mem[wr_ptr] <= in_data;
    end
  end

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> (count < CW'(DEPTH)));
  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> (count != '0));
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= CW'(DEPTH));
  a_count_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
    (32'(wr_ptr) + DEPTH - 32'(rd_ptr)) % DEPTH == 32'(count) % DEPTH);
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));
  a_in_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid && !in_ready && active |=> in_valid && $stable(
      in_data
  ));
`endif

endmodule
