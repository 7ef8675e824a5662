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
  localparam int unsigned STAGE_PW = $clog2(STAGE_DEPTH);
  localparam int unsigned STAGE_CW = $clog2(STAGE_DEPTH + 1);

  logic [   PTR_W-1:0] wr_ptr;
  logic [   PTR_W-1:0] rd_ptr;
  logic [      CW-1:0] ram_count;
  logic [      CW-1:0] held;
  logic                full;
  logic                write;
  logic                read;
  logic                read_q;
  logic                read_bank_q;
  logic                wr_bank;
  logic                rd_bank;

  logic                stage_valid;
  logic                stage_pop;
  T                    stage_data;
  logic [STAGE_CW-1:0] stage_count;
  logic [   WIDTH-1:0] bank_rdata  [NUM_BANK];

  // occupancy, counting the beat offered at the output
  assign full = (held + CW'(m_valid)) >= CW'(DEPTH);
  assign write = in_valid && !full;
  assign in_drop = in_valid && full;

  assign wr_bank = wr_ptr[0];
  assign rd_bank = rd_ptr[0];

  // a write owns its bank for the cycle, the read waits
  assign read = (ram_count != '0) && !(write && (wr_bank == rd_bank)) &&
                ((32'(stage_count) + 32'(read_q)) < STAGE_DEPTH);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr      <= '0;
      rd_ptr      <= '0;
      ram_count   <= '0;
      held        <= '0;
      read_q      <= 1'b0;
      read_bank_q <= 1'b0;
    end else begin
      if (write) begin
        wr_ptr <= wr_ptr + 1'b1;
      end
      if (read) begin
        rd_ptr <= rd_ptr + 1'b1;
      end
      ram_count   <= ram_count + CW'(write) - CW'(read);
      held        <= held + CW'(write) - CW'(stage_pop);
      read_q      <= read;
      read_bank_q <= rd_bank;
    end
  end

  // interleaved one-port banks
  for (genvar b = 0; b < NUM_BANK; b++) begin : g_bank
    logic               bank_we;
    logic               bank_re;
    logic [BANK_AW-1:0] bank_addr;

    assign bank_we   = write && (wr_bank == 1'(b));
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
        .wdata(WIDTH'(in_data)),
        .rdata(bank_rdata[b])
    );
  end

  // read register stage, a packed array so that it stays in flops
  T     [STAGE_DEPTH-1:0] stage_q;
  logic [   STAGE_PW-1:0] stage_wr;
  logic [   STAGE_PW-1:0] stage_rd;

  assign stage_valid = (stage_count != '0);
  assign stage_data  = stage_q[stage_rd];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_wr    <= '0;
      stage_rd    <= '0;
      stage_count <= '0;
    end else begin
      if (read_q) begin
        stage_wr <= (32'(stage_wr) == STAGE_DEPTH - 1) ? '0 : stage_wr + 1'b1;
      end
      if (stage_pop) begin
        stage_rd <= (32'(stage_rd) == STAGE_DEPTH - 1) ? '0 : stage_rd + 1'b1;
      end
      stage_count <= stage_count + STAGE_CW'(read_q) - STAGE_CW'(stage_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (read_q) begin
      stage_q[stage_wr] <= T'(bank_rdata[read_bank_q]);
    end
  end

  assign stage_pop = stage_valid && (!m_valid || m_ready);

  // output register, kept through a datapath reset so that an offered beat is never withdrawn
  always_ff @(posedge clk or negedge out_rst_n) begin
    if (!out_rst_n) begin
      m_valid <= 1'b0;
      m_data  <= '0;
    end else if (!m_valid || m_ready) begin
      m_valid <= stage_valid;
      if (stage_valid) begin
        m_data <= stage_data;
      end
    end
  end

`ifndef SYNTHESIS
  logic m_stall;
  T     m_held;

  always_ff @(posedge clk or negedge out_rst_n) begin
    if (!out_rst_n) begin
      m_stall <= 1'b0;
    end else begin
      m_stall <= m_valid && !m_ready;
    end
  end

  always_ff @(posedge clk) begin
    m_held <= m_data;
  end

  a_out_hold :
  assert property (@(posedge clk) disable iff (!out_rst_n)
    m_stall |-> m_valid && (m_data == m_held));

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    write |-> (ram_count < CW'(DEPTH)) && (held < CW'(DEPTH)));

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) read |-> (ram_count != '0));

  a_held_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    (held + CW'(m_valid)) <= CW'(DEPTH) && ram_count <= held);

  a_stage_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_q |-> (32'(stage_count) < STAGE_DEPTH) || stage_pop);

  a_stage_pop :
  assert property (@(posedge clk) disable iff (!rst_n) stage_pop |-> (held != '0));
`endif

endmodule
