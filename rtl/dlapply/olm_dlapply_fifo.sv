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
  localparam int unsigned STAGE_DEPTH = 2;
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

  logic                stage_valid;
  logic                load;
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

  // read register stage, a packed array so that it stays in flops
  T     [STAGE_DEPTH-1:0][NUM_HALF-1:0] stage_q;
  logic                                 stage_wr;
  logic                                 stage_rd;
  logic                                 stage_half;

  assign stage_valid = (stage_count != '0);
  assign load = stage_valid && (!m_valid || m_ready);
  assign pop = load && stage_half;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_wr    <= 1'b0;
      stage_rd    <= 1'b0;
      stage_half  <= 1'b0;
      stage_count <= '0;
    end else begin
      if (read_q) begin
        stage_wr <= !stage_wr;
      end
      if (load) begin
        stage_half <= !stage_half;
      end
      if (pop) begin
        stage_rd <= !stage_rd;
      end
      stage_count <= stage_count + STAGE_CW'(read_q) - STAGE_CW'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (read_q) begin
      stage_q[stage_wr] <= ram_rdata;
    end
  end

  // output register, kept through a datapath reset so that an offered beat is never withdrawn
  always_ff @(posedge clk or negedge out_rst_n) begin
    if (!out_rst_n) begin
      m_valid <= 1'b0;
      m_half  <= 1'b0;
      m_data  <= '0;
    end else if (!m_valid || m_ready) begin
      m_valid <= stage_valid;
      if (stage_valid) begin
        m_half <= stage_half;
        m_data <= stage_q[stage_rd][stage_half];
      end
    end
  end

`ifndef SYNTHESIS
  logic m_stall;
  T     m_held;
  logic load_half;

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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_half <= 1'b0;
    end else if (load) begin
      load_half <= !load_half;
    end
  end

  a_out_hold :
  assert property (@(posedge clk) disable iff (!out_rst_n)
    m_stall |-> m_valid && (m_data == m_held));

  a_in_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |=> !in_valid);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    write |-> (ram_count < CW'(DEPTH)) && (held < CW'(DEPTH)));

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) read |-> (ram_count != '0));

  a_held_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((held + CW'(m_valid && m_half)) <= CW'(DEPTH)) && (ram_count <= held));

  a_stage_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_q |-> (32'(stage_count) < STAGE_DEPTH) || pop);

  // half 0 then half 1 of every word before it is released
  a_two_beats_per_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    load |-> (stage_half == load_half) && (pop == load_half));

  // fixed delay through an empty FIFO
  a_empty_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    write && (held == '0) && !m_valid |-> ##4 m_valid && !m_half);
`endif

endmodule
