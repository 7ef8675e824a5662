module olm_alloc_reset_check
  import olm_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input alloc_entry_t rd_entry_held,
    input logic         rd_forward,
    input logic         rd_live,
    input logic         copy_capture
);

  // no clock edge since reset
  logic first;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first <= 1'b1;
    end else begin
      first <= 1'b0;
    end
  end

  always @(posedge clk) begin
    // rd_answer is loaded at every edge, and until the first one both of its arms give 0
    f_rd_answer_unseen : assert (!first || (rd_entry_held == '0 && !rd_forward && !rd_live));

    // capture_live is loaded at every edge and read only while copy_capture is set
    f_capture_live_unseen : assert (!first || !copy_capture);

    c_first : cover (rst_n && first);
    c_capture : cover (rst_n && copy_capture);
  end

endmodule

bind olm_alloc olm_alloc_reset_check u_reset_check (
    .clk          (clk),
    .rst_n        (rst_n),
    .rd_entry_held(rd_entry_held),
    .rd_forward   (rd_forward),
    .rd_live      (rd_live),
    .copy_capture (copy_capture)
);
