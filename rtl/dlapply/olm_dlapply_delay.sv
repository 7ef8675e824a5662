module olm_dlapply_delay #(
    parameter type T = logic,
    parameter int unsigned DELAY = 24,
    parameter int unsigned DEPTH = 16
) (
    input logic clk,
    input logic rst_n,

    input logic in_valid,
    input T     in_data,

    output logic out_valid,
    output T     out_data
);

  localparam int unsigned AW = $clog2(DEPTH);
  localparam int unsigned WIDTH = $bits(T);

  // the read is issued one cycle ahead, because RAM data follow the read by a cycle
  localparam int unsigned READ_AGE = DELAY - 1;

  if (DELAY < 3) begin : g_delay_check
    $error("olm_dlapply_delay: DELAY must be at least 3");
  end

  if (DEPTH < (DELAY + 1) / 2 + 1 || DEPTH != (1 << AW)) begin : g_depth_check
    $error("olm_dlapply_delay: DEPTH must be a power of two above the beats in flight");
  end

  logic [READ_AGE-1:0] age;
  logic [      AW-1:0] wr_ptr;
  logic [      AW-1:0] rd_ptr;
  logic                read;
  logic [   WIDTH-1:0] rdata;

  assign read = age[READ_AGE-1];

  // age of every beat in flight, one bit per cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age       <= '0;
      wr_ptr    <= '0;
      rd_ptr    <= '0;
      out_valid <= 1'b0;
    end else begin
      age       <= {age[READ_AGE-2:0], in_valid};
      out_valid <= read;
      if (in_valid) begin
        wr_ptr <= wr_ptr + 1'b1;
      end
      if (read) begin
        rd_ptr <= rd_ptr + 1'b1;
      end
    end
  end

  olm_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk  (clk),
      .we   (in_valid),
      .waddr(wr_ptr),
      .wdata(WIDTH'(in_data)),
      .re   (read),
      .raddr(rd_ptr),
      .rdata(rdata)
  );

  assign out_data = T'(rdata);

`ifndef SYNTHESIS
  // beats in flight, counted apart from the pointers
  int unsigned          in_flight;
  logic        [AW-1:0] ptr_distance;

  assign ptr_distance = wr_ptr - rd_ptr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight <= 0;
    end else begin
      in_flight <= in_flight + 32'(in_valid) - 32'(out_valid);
    end
  end

  a_in_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |=> !in_valid);

  a_fixed_delay :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> ##DELAY out_valid);

  a_room :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight <= DEPTH);

  a_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
    ptr_distance == AW'(in_flight - 32'(out_valid)));
`endif

endmodule
