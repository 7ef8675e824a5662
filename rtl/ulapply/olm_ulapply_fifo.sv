module olm_ulapply_fifo #(
    parameter type T = logic,
    parameter int unsigned DEPTH = 512,
    localparam int unsigned CW = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic out_rst_n,

    input  logic in_valid,
    input  T     in_data,
    output logic in_drop,

    output logic m_valid,
    input  logic m_ready,
    output T     m_data
);

  localparam int unsigned NUM_BANK = 2;
  localparam int unsigned BANK_DEPTH = DEPTH / NUM_BANK;
  localparam int unsigned BANK_AW = $clog2(BANK_DEPTH);
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned WIDTH = $bits(T);
  localparam int unsigned STAGE_DEPTH = 3;
  localparam int unsigned STAGE_CW = $clog2(STAGE_DEPTH + 1);

  logic [   PTR_W-1:0] wr_ptr;
  logic [   PTR_W-1:0] rd_ptr;
  logic [      CW-1:0] ram_count;
  logic [      CW-1:0] held;
  logic                full;
  logic                write;
  logic                defer;
  logic                ram_write;
  logic [   WIDTH-1:0] ram_wdata;
  logic                late_valid;
  logic [   WIDTH-1:0] late_data;
  logic                read;
  logic                read_q;
  logic                read_bank_q;
  logic                wr_bank;
  logic                rd_bank;
  logic                m_last;

  logic                stage_pop;
  logic [STAGE_CW-1:0] stage_count;
  logic [   WIDTH-1:0] bank_rdata  [NUM_BANK];

  // occupancy, counting the beat offered at the output
  assign full = (held + CW'(m_valid && m_last)) >= CW'(DEPTH);
  assign write = in_valid && !full;
  assign in_drop = in_valid && full;

  assign wr_bank = wr_ptr[0];
  assign rd_bank = rd_ptr[0];

  // the read goes first, so that a backlog leaves at one beat per cycle
  assign read = (ram_count != '0) && ((32'(stage_count) + 32'(read_q)) < STAGE_DEPTH);

  // A beat that meets a read of its bank is written one cycle later from late_data. The read has
  // then moved to the other bank, and the next beat is at least two cycles away.
  assign defer = write && read && (wr_bank == rd_bank);
  assign ram_write = (write && !defer) || late_valid;
  assign ram_wdata = late_valid ? late_data : WIDTH'(in_data);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr      <= '0;
      rd_ptr      <= '0;
      ram_count   <= '0;
      held        <= '0;
      late_valid  <= 1'b0;
      read_q      <= 1'b0;
      read_bank_q <= 1'b0;
    end else begin
      if (ram_write) begin
        wr_ptr <= wr_ptr + 1'b1;
      end
      if (read) begin
        rd_ptr <= rd_ptr + 1'b1;
      end
      ram_count   <= ram_count + CW'(ram_write) - CW'(read);
      held        <= held + CW'(write) - CW'(stage_pop);
      late_valid  <= defer;
      read_q      <= read;
      read_bank_q <= rd_bank;
    end
  end

  always_ff @(posedge clk) begin
    if (defer) begin
      late_data <= WIDTH'(in_data);
    end
  end

  // interleaved one-port banks
  for (genvar b = 0; b < NUM_BANK; b++) begin : g_bank
    logic               bank_we;
    logic               bank_re;
    logic [BANK_AW-1:0] bank_addr;

    assign bank_we   = ram_write && (wr_bank == 1'(b));
    assign bank_re   = read && (rd_bank == 1'(b));
    assign bank_addr = bank_we ? wr_ptr[PTR_W-1:1] : rd_ptr[PTR_W-1:1];

    olm_ram_sp #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk  (clk),
        .en   (bank_we || bank_re),
        .we   (bank_we),
        .addr (bank_addr),
        .wdata(ram_wdata),
        .rdata(bank_rdata[b])
    );
  end

  // read register stage and output register
  olm_apply_fifo_out #(
      .T       (T),
      .NUM_PART(1),
      .DEPTH   (STAGE_DEPTH)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .out_rst_n(out_rst_n),
      .in_valid (read_q),
      .in_data  (bank_rdata[read_bank_q]),
      .count    (stage_count),
      .pop      (stage_pop),
      .m_valid  (m_valid),
      .m_ready  (m_ready),
      .m_data   (m_data),
      .m_last   (m_last)
  );

`ifndef SYNTHESIS
  // occupancy by address, kept apart from the pointers and counts
  logic        [DEPTH-1:0] ram_used;
  int unsigned             ram_words;
  int unsigned             words;

  assign ram_words = $countones(ram_used);
  assign words = ram_words + 32'(late_valid) + 32'(read_q) + 32'(stage_count) +
                 32'(m_valid && m_last);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_used <= '0;
    end else begin
      if (ram_write) begin
        ram_used[wr_ptr] <= 1'b1;
      end
      if (read) begin
        ram_used[rd_ptr] <= 1'b0;
      end
    end
  end

  // Every written beat is queued here and must leave in its turn with its own payload. A beat
  // held on the output through a datapath reset was queued before the reset, so it is exempt.
  T     written       [$];
  T     written_head;
  int   written_size;
  logic offered_stale;
  logic m_accept;

  assign m_accept = m_valid && m_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written.delete();
      offered_stale <= 1'b1;
    end else begin
      offered_stale <= offered_stale && m_valid && !m_accept;
      if (m_accept && !offered_stale && (written.size() != 0)) begin
        void'(written.pop_front());
      end
      if (write) begin
        written.push_back(in_data);
      end
    end
  end

  always_comb begin
    written_size = written.size();
    written_head = (written_size != 0) ? written[0] : '0;
  end

  a_word_count :
  assert property (@(posedge clk) disable iff (!rst_n) words <= DEPTH);

  a_write_room :
  assert property (@(posedge clk) disable iff (!rst_n) write |-> words < DEPTH);

  a_write_free_word :
  assert property (@(posedge clk) disable iff (!rst_n) ram_write |-> !ram_used[wr_ptr]);

  a_write_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |=> !in_valid);

  a_bank_one_port :
  assert property (@(posedge clk) disable iff (!rst_n) ram_write && read |-> wr_bank != rd_bank);

  a_late_write :
  assert property (@(posedge clk) disable iff (!rst_n) late_valid |-> ram_write && !write);

  a_read_held_word :
  assert property (@(posedge clk) disable iff (!rst_n) read |-> ram_used[rd_ptr]);

  a_held_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((held + CW'(m_valid && m_last)) <= CW'(DEPTH)) && (ram_count <= held));

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_accept && !offered_stale |-> (written_size != 0) && (m_data == written_head));
`endif

endmodule
