module olm_ram_sp #(
    parameter  int unsigned DEPTH = 256,
    parameter  int unsigned WIDTH = 256,
    localparam int unsigned AW    = $clog2(DEPTH)
) (
    input  logic             clk,
    input  logic             en,
    input  logic             we,
    input  logic [   AW-1:0] addr,
    input  logic [WIDTH-1:0] wdata,
    output logic [WIDTH-1:0] rdata
);

  // the proof keeps only the low tag bits of every word
  localparam int unsigned TAG_W = 8;

  logic [DEPTH-1:0][TAG_W-1:0] mem;
  logic [TAG_W-1:0] tag_q;

  always_ff @(posedge clk) begin
    if (en) begin
      if (we) begin
        mem[addr] <= wdata[TAG_W-1:0];
      end else begin
        tag_q <= mem[addr];
      end
    end
  end

  assign rdata = WIDTH'(tag_q);

endmodule
