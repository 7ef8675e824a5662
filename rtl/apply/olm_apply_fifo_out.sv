module olm_apply_fifo_out #(
    parameter type T = logic,
    parameter int unsigned NUM_PART = 1,
    parameter int unsigned DEPTH = 2,
    localparam int unsigned WIDTH = NUM_PART * $bits(T),
    localparam int unsigned CW = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic out_rst_n,

    input  logic             in_valid,
    input  logic [WIDTH-1:0] in_data,
    output logic [   CW-1:0] count,
    output logic             pop,

    output logic m_valid,
    input  logic m_ready,
    output T     m_data,
    output logic m_last
);

  localparam int unsigned PW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned PART_W = (NUM_PART > 1) ? $clog2(NUM_PART) : 1;

  // read register stage, a packed array so that it stays in flops
  T     [ DEPTH-1:0][NUM_PART-1:0] stage_q;
  logic [    PW-1:0]               stage_wr;
  logic [    PW-1:0]               stage_rd;
  logic [PART_W-1:0]               stage_part;
  logic [PART_W-1:0]               m_part;
  logic                            stage_valid;
  logic                            load;

  assign stage_valid = (count != '0);
  assign load = stage_valid && (!m_valid || m_ready);
  assign pop = load && (32'(stage_part) == NUM_PART - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_wr <= '0;
      stage_rd <= '0;
      count    <= '0;
    end else begin
      if (in_valid) begin
        stage_wr <= (32'(stage_wr) == DEPTH - 1) ? '0 : stage_wr + 1'b1;
      end
      if (pop) begin
        stage_rd <= (32'(stage_rd) == DEPTH - 1) ? '0 : stage_rd + 1'b1;
      end
      count <= count + CW'(in_valid) - CW'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      stage_q[stage_wr] <= in_data;
    end
  end

  // part of the oldest entry to load next, and part on the output
  if (NUM_PART > 1) begin : g_part
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stage_part <= '0;
      end else if (load) begin
        stage_part <= (32'(stage_part) == NUM_PART - 1) ? '0 : stage_part + 1'b1;
      end
    end

    always_ff @(posedge clk or negedge out_rst_n) begin
      if (!out_rst_n) begin
        m_part <= '0;
      end else if (load) begin
        m_part <= stage_part;
      end
    end
  end else begin : g_whole
    assign stage_part = '0;
    assign m_part     = '0;
  end

  // output register, kept through a datapath reset so that an offered beat is never withdrawn
  always_ff @(posedge clk or negedge out_rst_n) begin
    if (!out_rst_n) begin
      m_valid <= 1'b0;
      m_data  <= '0;
    end else if (!m_valid || m_ready) begin
      m_valid <= stage_valid;
      if (stage_valid) begin
        m_data <= stage_q[stage_rd][stage_part];
      end
    end
  end

  assign m_last = (32'(m_part) == NUM_PART - 1);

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

  // occupied entries, kept apart from the pointers and the count
  logic [DEPTH-1:0] used;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used <= '0;
    end else begin
      for (int i = 0; i < DEPTH; i++) begin
        if (in_valid && (32'(stage_wr) == i)) begin
          used[i] <= 1'b1;
        end else if (pop && (32'(stage_rd) == i)) begin
          used[i] <= 1'b0;
        end
      end
    end
  end

  a_out_hold :
  assert property (@(posedge clk) disable iff (!out_rst_n)
    m_stall |-> m_valid && (m_data == m_held));

  a_write_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> !used[stage_wr]);

  a_load_held_entry :
  assert property (@(posedge clk) disable iff (!rst_n) load |-> used[stage_rd]);

  a_entry_count :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) == $countones(used));
`endif

endmodule
