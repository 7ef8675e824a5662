module olm_seq_rob
  import olm_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    localparam int unsigned N = CFG.num_job,
    localparam int unsigned IW = $clog2(N),
    localparam int unsigned PW = IW + 1
) (
    input  logic          clk,
    // verilator lint_off SYNCASYNCNET
    // the assertions' disable iff samples the reset, the logic uses it only asynchronously
    input  logic          rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic          alloc,
    input  logic [IW-1:0] alloc_hslot,
    input  logic          retire,
    output logic [PW-1:0] head,
    output logic [PW-1:0] tail,
    output logic [IW-1:0] entry      [N],
    output logic          empty,
    output logic          full
);

  // pointers carry a wrap bit, so equal indices tell empty from full
  assign empty = (head == tail);
  assign full  = (head[IW-1:0] == tail[IW-1:0]) && (head[IW] != tail[IW]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head <= '0;
      tail <= '0;
    end else begin
      if (alloc) begin
        tail <= tail + 1'b1;
      end
      if (retire) begin
        head <= head + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc) begin
      entry[tail[IW-1:0]] <= alloc_hslot;
    end
  end

`ifndef SYNTHESIS
  // issue and retire numbers of every entry, for the order checks only
  localparam int unsigned SEQ_W = PW + 2;

  logic [SEQ_W-1:0] issue_seq;
  logic [SEQ_W-1:0] retire_seq;
  logic [SEQ_W-1:0] entry_seq  [N];
  logic [    N-1:0] live;
  logic [SEQ_W-1:0] head_seq;

  assign head_seq = entry_seq[head[IW-1:0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_seq  <= '0;
      retire_seq <= '0;
      live       <= '0;
    end else begin
      if (alloc) begin
        issue_seq <= issue_seq + 1'b1;
      end
      if (retire) begin
        retire_seq <= retire_seq + 1'b1;
      end
      if (alloc) begin
        live[tail[IW-1:0]] <= 1'b1;
      end
      if (retire) begin
        live[head[IW-1:0]] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc) begin
      entry_seq[tail[IW-1:0]] <= issue_seq;
    end
  end

  // an entry is live exactly while it lies between head and tail, numbered from the head
  logic inv_entries;

  always_comb begin
    inv_entries = 1'b1;
    for (int i = 0; i < N; i++) begin
      automatic logic [PW-1:0] offset = PW'(IW'(IW'(i) - head[IW-1:0]));
      automatic logic in_table = offset < PW'(tail - head);
      if (live[i] != in_table) begin
        inv_entries = 1'b0;
      end
      if (in_table && (entry_seq[i] != retire_seq + SEQ_W'(offset))) begin
        inv_entries = 1'b0;
      end
    end
  end

`ifndef FORMAL
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> !full && !live[tail[IW-1:0]]);
  a_retire_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    retire |-> !empty && live[head[IW-1:0]] && (head_seq == retire_seq));
  a_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    (issue_seq - retire_seq) == SEQ_W'(PW'(tail - head)));
  a_entries :
  assert property (@(posedge clk) disable iff (!rst_n) inv_entries);
`else
  // one-expression forms of the same properties for the proof
  f_entries :
  assert property (@(posedge clk) !rst_n || inv_entries);
  f_alloc_free :
  assert property (@(posedge clk) !rst_n || !alloc || (!full && !live[tail[IW-1:0]]));
  f_retire_order :
  assert property (@(posedge clk)
    !rst_n || !retire || (!empty && live[head[IW-1:0]] && (head_seq == retire_seq)));
  f_count :
  assert property (@(posedge clk) !rst_n || ((issue_seq - retire_seq) == SEQ_W'(PW'(tail - head))));
`endif
`endif

endmodule
