module olm_ram_sp #(
  parameter int unsigned DEPTH = 256,
  parameter int unsigned WIDTH = 256,
  localparam int unsigned AW = $clog2(DEPTH)
) (
  input  logic             clk,
  input  logic             en,
  input  logic             we,
  input  logic [AW-1:0]    addr,
  input  logic [WIDTH-1:0] wdata,
  output logic [WIDTH-1:0] rdata
);

  // behavioural model, replaced by the macro tiling in synthesis
  logic [WIDTH-1:0] mem [DEPTH];

  always_ff @(posedge clk) begin
    if (en) begin
      if (we) begin
        mem[addr] <= wdata;
      end else begin
        rdata <= mem[addr];
      end
    end
  end

`ifndef SYNTHESIS
  a_addr_range: assert property (@(posedge clk) en |-> (32'(addr) < DEPTH));
`endif

endmodule
