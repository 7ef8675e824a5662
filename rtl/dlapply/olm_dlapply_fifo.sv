module olm_dlapply_fifo #(
    parameter type T = logic,
    parameter int unsigned DEPTH = 256,
    localparam int unsigned NUM_HALF = 2
) (
    input logic clk,
    input logic rst_n,
    input logic out_rst_n,

    input  logic                in_valid,
    input  T     [NUM_HALF-1:0] in_data,
    output logic                in_drop,

    output logic m_valid,
    input  logic m_ready,
    output T     m_data
);

  localparam int unsigned AW = $clog2(DEPTH);
  localparam int unsigned CW = $clog2(DEPTH + 1);
  localparam int unsigned WIDTH = NUM_HALF * $bits(T);
  // The third word lets a read go ahead in the gap cycle of the input stream. With two words the
  // read that a shifted write displaces comes a cycle late, and the output idles.
  localparam int unsigned STAGE_DEPTH = 3;
  localparam int unsigned STAGE_CW = $clog2(STAGE_DEPTH + 1);

  logic [      AW-1:0] wr_ptr;
  logic [      AW-1:0] rd_ptr;
  logic [      CW-1:0] ram_count;
  logic [      CW-1:0] held;
  logic                m_half;
  logic                full;
  logic                write;
  logic                read;
  logic                read_q;
  logic [   WIDTH-1:0] ram_rdata;

  logic                pop;
  logic [STAGE_CW-1:0] stage_count;

  // occupancy in subcarriers, including the one whose half 1 is offered
  assign full = (held + CW'(m_valid && m_half)) >= CW'(DEPTH);
  assign write = in_valid && !full;
  assign in_drop = in_valid && full;

  // writes come at most every other cycle, reads use the cycles between
  assign read = (ram_count != '0) && !write && ((32'(stage_count) + 32'(read_q)) < STAGE_DEPTH);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr    <= '0;
      rd_ptr    <= '0;
      ram_count <= '0;
      held      <= '0;
      read_q    <= 1'b0;
    end else begin
      if (write) begin
        wr_ptr <= wr_ptr + 1'b1;
      end
      if (read) begin
        rd_ptr <= rd_ptr + 1'b1;
      end
      ram_count <= ram_count + CW'(write) - CW'(read);
      held      <= held + CW'(write) - CW'(pop);
      read_q    <= read;
    end
  end

  olm_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk  (clk),
      .en   (write || read),
      .we   (write),
      .addr (write ? wr_ptr : rd_ptr),
      .wdata(WIDTH'(in_data)),
      .rdata(ram_rdata)
  );

  // read register stage and output register
  olm_apply_fifo_out #(
      .T       (T),
      .NUM_PART(NUM_HALF),
      .DEPTH   (STAGE_DEPTH)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .out_rst_n(out_rst_n),
      .in_valid (read_q),
      .in_data  (ram_rdata),
      .count    (stage_count),
      .pop      (pop),
      .m_valid  (m_valid),
      .m_ready  (m_ready),
      .m_data   (m_data),
      .m_last   (m_half)
  );

`ifndef SYNTHESIS
  // occupancy by address, kept apart from the pointers and counts
  logic        [DEPTH-1:0] ram_used;
  logic        [   AW-1:0] ram_addr;
  int unsigned             words;

  assign ram_addr = write ? wr_ptr : rd_ptr;
  assign words = $countones(ram_used) + 32'(read_q) + 32'(stage_count) + 32'(m_valid && m_half);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_used <= '0;
    end else if (write) begin
      ram_used[ram_addr] <= 1'b1;
    end else if (read) begin
      ram_used[ram_addr] <= 1'b0;
    end
  end

  // words written in the last three cycles, which an empty FIFO cannot offer yet
  logic        [2:0] recent_writes;
  int unsigned       young_words;

  assign young_words = $countones(recent_writes);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recent_writes <= '0;
    end else begin
      recent_writes <= {recent_writes[1:0], write};
    end
  end

  a_in_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |=> !in_valid);

  a_word_count :
  assert property (@(posedge clk) disable iff (!rst_n) words <= DEPTH);

  a_write_room :
  assert property (@(posedge clk) disable iff (!rst_n) write |-> words < DEPTH);

  a_write_free_word :
  assert property (@(posedge clk) disable iff (!rst_n) write |-> !ram_used[wr_ptr]);

  a_read_held_word :
  assert property (@(posedge clk) disable iff (!rst_n) read |-> ram_used[rd_ptr]);

  a_held_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((held + CW'(m_valid && m_half)) <= CW'(DEPTH)) && (ram_count <= held));

  // fixed delay through an empty FIFO
  a_empty_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    write && (held == '0) && !m_valid |-> ##4 m_valid && !m_half);

  // no idle output cycle while an older word is held
  a_no_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !m_valid |-> 32'(held) <= young_words);
`endif

endmodule
