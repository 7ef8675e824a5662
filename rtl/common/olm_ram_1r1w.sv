module olm_ram_1r1w #(
  parameter int unsigned DEPTH = 64,
  parameter int unsigned WIDTH = 64,
  localparam int unsigned AW = $clog2(DEPTH)
) (
  input  logic             clk,
  input  logic             we,
  input  logic [AW-1:0]    waddr,
  input  logic [WIDTH-1:0] wdata,
  input  logic             re,
  input  logic [AW-1:0]    raddr,
  output logic [WIDTH-1:0] rdata
);

  // behavioural model, a read of the address written in the same cycle returns the old word
  logic [WIDTH-1:0] mem [DEPTH];

  always_ff @(posedge clk) begin
    if (we) begin
      mem[waddr] <= wdata;
    end
    if (re) begin
      rdata <= mem[raddr];
    end
  end

`ifndef SYNTHESIS
  a_waddr_range: assert property (@(posedge clk) we |-> (32'(waddr) < DEPTH));
  a_raddr_range: assert property (@(posedge clk) re |-> (32'(raddr) < DEPTH));
`endif

endmodule
