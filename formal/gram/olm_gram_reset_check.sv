module olm_gram_reset_check (
    input logic       clk,
    input logic       rst_n,
    input logic       cmd_take,
    input logic       load_ptr,
    input logic       load_busy,
    input logic       hb_rsp_valid,
    input logic       start,
    input logic       compute_ptr,
    input logic       run,
    input logic       run_half,
    input logic [1:0] half_free,
    input logic [1:0] half_loading,
    input logic [1:0] half_compute
);

  // loaded since reset, per register
  logic [1:0] dir_loaded;
  logic       run_half_loaded;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dir_loaded      <= '0;
      run_half_loaded <= 1'b0;
    end else begin
      if (cmd_take) begin
        dir_loaded[load_ptr] <= 1'b1;
      end
      if (start) begin
        run_half_loaded <= 1'b1;
      end
    end
  end

  // the H buffer answers only requests of the load in progress
  always_comb begin
    if (rst_n) begin
      assume (!hb_rsp_valid || load_busy);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // half_dir is read only at a start, from the half at compute_ptr
      f_dir_loaded : assert (!start || dir_loaded[compute_ptr]);

      // run_half is read only while run is set
      f_run_half_loaded : assert (!run || run_half_loaded);

      // invariants that make the two properties inductive
      f_held_half_loaded_0 : assert (half_free[0] || dir_loaded[0]);
      f_held_half_loaded_1 : assert (half_free[1] || dir_loaded[1]);
      f_load_target : assert (!load_busy || half_loading[load_ptr]);
      f_run_target : assert (!run || half_compute[run_half]);

      c_first_start : cover (start && !compute_ptr);
      c_second_load : cover (cmd_take && load_ptr);
    end
  end

endmodule

bind olm_gram olm_gram_reset_check u_reset_check (
    .clk         (clk),
    .rst_n       (rst_n),
    .cmd_take    (cmd_take),
    .load_ptr    (load_ptr),
    .load_busy   (load_busy),
    .hb_rsp_valid(hb_rsp_valid),
    .start       (start),
    .compute_ptr (compute_ptr),
    .run         (run),
    .run_half    (run_half),
    .half_free   ({half_state[1] == HALF_FREE, half_state[0] == HALF_FREE}),
    .half_loading({half_state[1] == HALF_LOADING, half_state[0] == HALF_LOADING}),
    .half_compute({half_state[1] == HALF_COMPUTE, half_state[0] == HALF_COMPUTE})
);
