module olm_eqy_check (
  input  logic       clk,
  input  logic [7:0] a,
  input  logic [3:0] b,
  output logic [7:0] y
);
  always_ff @(posedge clk) y <= a + {4'b0000, b};
endmodule
