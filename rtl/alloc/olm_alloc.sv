module olm_alloc
  import olm_pkg::*;
  import olm_alloc_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    parameter type wr_t = olm_pkg::alloc_wr_t,
    parameter type req_t = olm_pkg::alloc_req_t,
    parameter type rsp_t = olm_pkg::alloc_rsp_t,
    parameter type entry_t = olm_pkg::alloc_entry_t
) (
    input  logic              clk,
    // the assertions sample the asynchronous reset in disable iff
    // verilator lint_off SYNCASYNCNET
    input  logic              rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic              wr_valid,
    input  wr_t               wr,
    input  logic              arm,
    output logic              armed,
    input  logic              rd_valid,
    // verilator lint_off UNUSEDSIGNAL
    // a read request carries no data
    input  wr_t               rd,
    // verilator lint_on UNUSEDSIGNAL
    output logic [      31:0] rd_data,
    input  logic              ul_slot_valid,
    input  logic [SLOT_W-1:0] ul_slot,
    input  logic              dl_slot_valid,
    input  logic [SLOT_W-1:0] dl_slot,
    output logic              swap,
    output logic              carry,
    output logic              busy,
    input  logic              ce_req_valid,
    input  req_t              ce_req,
    output rsp_t              ce_rsp,
    input  logic              ul_req_valid,
    input  req_t              ul_req,
    output rsp_t              ul_rsp,
    input  logic              dl_req_valid,
    input  req_t              dl_req,
    output rsp_t              dl_rsp
);

  localparam sizes_t SZ = olm_sizes(CFG);
  localparam int unsigned GROUPS = SZ.max_group;
  localparam int unsigned GROUP_IDX_W = $clog2(GROUPS);
  localparam int unsigned DEPTH = NUM_BANKS * GROUPS;
  localparam int unsigned AW = $clog2(DEPTH);

  // Window writes and arms are delayed by two cycles to line up with the slot boundary, which
  // arrives two cycles after its data beat.
  localparam int unsigned LAG = 2;

  // Writes held while a copy runs. A window write needs its merge read in the cycle before, so
  // at most one in two cycles reaches the lag, and no more than LAG meet one copy.
  localparam int unsigned HELD = LAG;
  localparam int unsigned COPY_LIMIT = 80;

  typedef struct packed {
    logic [GROUP_W-1:0] group;
    entry_t             entry;
  } group_wr_t;

  function automatic logic [LAYERS_W-1:0] clamp_layers(logic [LAYERS_W-1:0] value);
    return (32'(value) > SZ.num_layer) ? LAYERS_W'(SZ.num_layer) : value;
  endfunction

  function automatic logic [31:0] entry_word(entry_t entry, logic [1:0] word);
    logic [31:0] value;
    value = '0;
    case (word)
      2'd0: begin
        value[LAYERS_W-1:0] = entry.ul_layers;
        value[8+:LAYERS_W]  = entry.dl_layers;
      end
      2'd1: begin
        value[15:0]  = entry.ul_nvar;
        value[31:16] = entry.dl_reg;
      end
      2'd2: begin
        value[SYM_PER_SLOT-1:0] = entry.dmrs_mask;
        value[16+:SYM_PER_SLOT] = entry.srs_mask;
      end
      2'd3: begin
        value[0]    = entry.det;
        value[15:8] = entry.mods;
      end
    endcase
    return value;
  endfunction

  // the merge read's group with one word replaced
  function automatic entry_t merge_word(entry_t entry, logic [1:0] word, logic [31:0] data);
    entry_t value;
    value = entry;
    case (word)
      2'd0: begin
        value.ul_layers = clamp_layers(data[LAYERS_W-1:0]);
        value.dl_layers = clamp_layers(data[8+:LAYERS_W]);
      end
      2'd1: begin
        value.ul_nvar = data[15:0];
        value.dl_reg  = data[31:16];
      end
      2'd2: begin
        value.dmrs_mask = data[SYM_PER_SLOT-1:0];
        value.srs_mask  = data[16+:SYM_PER_SLOT];
      end
      2'd3: begin
        value.det  = data[0];
        value.mods = mods_t'(data[15:8]);
      end
    endcase
    return value;
  endfunction

  // slot tables
  logic                    arm_lag      [LAG];
  logic                    shadow_armed;
  table_t [NUM_TABLES-1:0] tables;
  table_t [NUM_TABLES-1:0] next_tables;
  logic   [    BANK_W-1:0] shadow_bank;
  logic                    fresh;

  olm_alloc_slots u_slots (
      .clk          (clk),
      .rst_n        (rst_n),
      .ul_slot_valid(ul_slot_valid),
      .ul_slot      (ul_slot),
      .dl_slot_valid(dl_slot_valid),
      .dl_slot      (dl_slot),
      .arm_now      (arm_lag[LAG-1]),
      .busy         (busy),
      .swap         (swap),
      .carry        (carry),
      .shadow_armed (shadow_armed),
      .tables       (tables),
      .next_tables  (next_tables),
      .shadow_bank  (shadow_bank),
      .fresh        (fresh)
  );

  always_comb begin
    armed = shadow_armed;
    for (int unsigned i = 0; i < LAG; i++) begin
      armed = armed || arm_lag[i];
    end
  end

  // groups of the first bank written since rst_n
  logic   [ GROUPS-1:0] written;

  // window readback and the copy share the window replica's read port
  logic                 copy_read;
  logic   [GROUP_W-1:0] copy_group;
  logic   [ BANK_W-1:0] copy_source;
  logic                 window_re;
  logic   [     AW-1:0] window_raddr;
  entry_t               window_rdata;
  logic                 ram_we;
  logic   [     AW-1:0] ram_waddr;
  entry_t               ram_wdata;

  assign window_re = copy_read || (rd_valid && (32'(rd.group) < GROUPS));

  always_comb begin
    if (copy_read) begin
      window_raddr = AW'(bank_addr(copy_source, copy_group, GROUPS));
    end else begin
      window_raddr = AW'(bank_addr(shadow_bank, rd.group, GROUPS));
    end
  end

  olm_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH($bits(entry_t))
  ) u_window (
      .clk  (clk),
      .we   (ram_we),
      .waddr(ram_waddr),
      .wdata(ram_wdata),
      .re   (window_re),
      .raddr(window_raddr),
      .rdata(window_rdata)
  );

  // write lag, carrying whole merged groups
  logic            wr_lag_valid     [LAG];
  group_wr_t       wr_lag           [LAG];

  // readback, the newest write still in the lag wins over the bank
  logic            rd_answer;
  logic      [1:0] rd_word;
  logic            rd_forward;
  entry_t          rd_forward_entry;
  logic            rd_live;
  entry_t          rd_entry;
  entry_t          rd_entry_held;
  logic            rd_group_written;

  assign rd_group_written = (32'(rd.group) < GROUPS) && written[rd.group[GROUP_IDX_W-1:0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_answer     <= 1'b0;
      rd_word       <= '0;
      rd_forward    <= 1'b0;
      rd_live       <= 1'b0;
      rd_entry_held <= '0;
    end else begin
      rd_answer     <= rd_valid;
      rd_entry_held <= rd_entry;
      if (rd_valid) begin
        rd_word    <= rd.word;
        rd_forward <= 1'b0;
        for (int i = LAG - 1; i >= 0; i--) begin
          if (wr_lag_valid[i] && (wr_lag[i].group == rd.group)) begin
            rd_forward <= 1'b1;
          end
        end
        rd_live <= (32'(rd.group) < GROUPS) &&
            (!fresh || (shadow_bank != FIRST_BANK) || rd_group_written);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rd_valid) begin
      for (int i = LAG - 1; i >= 0; i--) begin
        if (wr_lag_valid[i] && (wr_lag[i].group == rd.group)) begin
          rd_forward_entry <= wr_lag[i].entry;
        end
      end
    end
  end

  always_comb begin
    if (!rd_answer) begin
      rd_entry = rd_entry_held;
    end else if (rd_forward) begin
      rd_entry = rd_forward_entry;
    end else if (rd_live) begin
      rd_entry = window_rdata;
    end else begin
      rd_entry = '0;
    end
  end

  assign rd_data = entry_word(rd_entry, rd_word);

  // window writes merge into the group read in the cycle before
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < LAG; i++) begin
        wr_lag_valid[i] <= 1'b0;
        arm_lag[i]      <= 1'b0;
      end
    end else begin
      wr_lag_valid[0] <= wr_valid && (32'(wr.group) < GROUPS);
      arm_lag[0]      <= arm;
      for (int unsigned i = 1; i < LAG; i++) begin
        wr_lag_valid[i] <= wr_lag_valid[i-1];
        arm_lag[i]      <= arm_lag[i-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (wr_valid) begin
      wr_lag[0].group <= wr.group;
      wr_lag[0].entry <= merge_word(rd_entry, wr.word, wr.data);
    end
    for (int unsigned i = 1; i < LAG; i++) begin
      if (wr_lag_valid[i-1]) begin
        wr_lag[i] <= wr_lag[i-1];
      end
    end
  end

  // A write that lands in a swap's boundary-update cycle or during the copy is held, so that it
  // reaches the shadow after the copy and never the new active table.
  logic      land;
  logic      land_held;
  logic      copy_capture;
  logic      copy_write;
  logic      copy_idle;
  logic      held_pop;
  logic      held_valid     [HELD];
  group_wr_t held           [HELD];
  logic      held_valid_next[HELD];
  group_wr_t held_next      [HELD];

  assign land      = wr_lag_valid[LAG-1];
  assign land_held = land && (busy || swap);
  assign copy_idle = !copy_read && !copy_capture && !copy_write;
  assign held_pop  = held_valid[0] && copy_idle;

  always_comb begin
    logic placed;
    for (int unsigned i = 0; i < HELD; i++) begin
      held_valid_next[i] = held_valid[i];
      held_next[i]       = held[i];
    end
    if (held_pop) begin
      for (int unsigned i = 0; i + 1 < HELD; i++) begin
        held_valid_next[i] = held_valid[i+1];
        held_next[i]       = held[i+1];
      end
      held_valid_next[HELD-1] = 1'b0;
    end
    placed = 1'b0;
    for (int unsigned i = 0; i < HELD; i++) begin
      if (land_held && !placed && !held_valid_next[i]) begin
        held_valid_next[i] = 1'b1;
        held_next[i]       = wr_lag[LAG-1];
        placed             = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < HELD; i++) begin
        held_valid[i] <= 1'b0;
      end
    end else begin
      for (int unsigned i = 0; i < HELD; i++) begin
        held_valid[i] <= held_valid_next[i];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < HELD; i++) begin
      held[i] <= held_next[i];
    end
  end

  // shadow copy, read, capture, then write one group per cycle
  logic                 copy_start;
  logic   [GROUP_W-1:0] capture_group;
  logic                 capture_live;
  logic   [GROUP_W-1:0] write_group;
  entry_t               write_entry;
  logic                 copy_group_written;

  assign copy_start         = swap && !busy;
  assign copy_group_written = written[copy_group[GROUP_IDX_W-1:0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_read     <= 1'b0;
      copy_group    <= '0;
      copy_source   <= FIRST_BANK;
      copy_capture  <= 1'b0;
      capture_group <= '0;
      capture_live  <= 1'b0;
      copy_write    <= 1'b0;
      write_group   <= '0;
    end else begin
      if (copy_start) begin
        copy_read   <= 1'b1;
        copy_group  <= '0;
        copy_source <= shadow_bank;
      end else if (copy_read) begin
        copy_read  <= 32'(copy_group) + 1 < GROUPS;
        copy_group <= copy_group + 1'b1;
      end
      copy_capture <= copy_read;
      capture_group <= copy_group;
      capture_live <= !fresh || (copy_source != FIRST_BANK) || copy_group_written;
      copy_write <= copy_capture;
      write_group <= capture_group;
    end
  end

  always_ff @(posedge clk) begin
    if (copy_capture) begin
      write_entry <= capture_live ? window_rdata : '0;
    end
  end

  assign busy = !copy_idle || held_valid[0];

  // one write port for every replica
  always_comb begin
    ram_we    = 1'b0;
    ram_waddr = AW'(bank_addr(shadow_bank, wr_lag[LAG-1].group, GROUPS));
    ram_wdata = wr_lag[LAG-1].entry;
    if (copy_write) begin
      ram_we    = 1'b1;
      ram_waddr = AW'(bank_addr(shadow_bank, write_group, GROUPS));
      ram_wdata = write_entry;
    end else if (held_pop) begin
      ram_we    = 1'b1;
      ram_waddr = AW'(bank_addr(shadow_bank, held[0].group, GROUPS));
      ram_wdata = held[0].entry;
    end else if (land && !land_held) begin
      ram_we = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written <= '0;
    end else if (land && !land_held && fresh && (shadow_bank == FIRST_BANK)) begin
      written[wr_lag[LAG-1].group[GROUP_IDX_W-1:0]] <= 1'b1;
    end
  end

  // lookups, one reader and its own replicas each
  olm_alloc_reader #(
      .CFG    (CFG),
      .req_t  (req_t),
      .rsp_t  (rsp_t),
      .entry_t(entry_t),
      .FULL   (1'b1),
      .PREV   (1'b1)
  ) u_ce_reader (
      .clk        (clk),
      .rst_n      (rst_n),
      .next_tables(next_tables),
      .fresh      (fresh),
      .written    (written),
      .ram_we     (ram_we),
      .ram_waddr  (ram_waddr),
      .ram_wdata  (ram_wdata),
      .req_valid  (ce_req_valid),
      .req        (ce_req),
      .rsp        (ce_rsp)
  );

  olm_alloc_reader #(
      .CFG    (CFG),
      .req_t  (req_t),
      .rsp_t  (rsp_t),
      .entry_t(entry_t),
      .FULL   (1'b0),
      .PREV   (1'b1),
      .MODS   (1'b1)
  ) u_ul_reader (
      .clk        (clk),
      .rst_n      (rst_n),
      .next_tables(next_tables),
      .fresh      (fresh),
      .written    (written),
      .ram_we     (ram_we),
      .ram_waddr  (ram_waddr),
      .ram_wdata  (ram_wdata),
      .req_valid  (ul_req_valid),
      .req        (ul_req),
      .rsp        (ul_rsp)
  );

  olm_alloc_reader #(
      .CFG    (CFG),
      .req_t  (req_t),
      .rsp_t  (rsp_t),
      .entry_t(entry_t),
      .FULL   (1'b0),
      .PREV   (1'b0)
  ) u_dl_reader (
      .clk        (clk),
      .rst_n      (rst_n),
      .next_tables(next_tables),
      .fresh      (fresh),
      .written    (written),
      .ram_we     (ram_we),
      .ram_waddr  (ram_waddr),
      .ram_wdata  (ram_wdata),
      .req_valid  (dl_req_valid),
      .req        (dl_req),
      .rsp        (dl_rsp)
  );

`ifndef SYNTHESIS
  // a write into the copy's shadow after a swap means the shadow no longer equals the source
  logic                        held_since_copy;
  logic [$clog2(COPY_LIMIT):0] busy_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_since_copy <= 1'b0;
      busy_cycles     <= '0;
    end else begin
      if (copy_start) begin
        held_since_copy <= land_held;
      end else if (land_held) begin
        held_since_copy <= 1'b1;
      end
      busy_cycles <= busy ? busy_cycles + 1'b1 : '0;
    end
  end

  a_copy_ends :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(busy_cycles) < COPY_LIMIT);
  a_no_read_in_copy :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> !busy);
  a_no_write_in_copy :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> !busy);
  a_no_arm_in_copy :
  assert property (@(posedge clk) disable iff (!rst_n) arm |-> !busy);
  a_read_or_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(rd_valid && wr_valid));
  a_merge_read :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> $past(
      rd_valid
  ) && ($past(
      rd.group
  ) == wr.group));
  a_held_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    land_held |-> !held_valid[HELD-1] || held_pop);
  a_swap_in_copy_clean :
  assert property (@(posedge clk) disable iff (!rst_n) swap && busy |-> !held_since_copy);
  a_copy_source_active :
  assert property (@(posedge clk) disable iff (!rst_n)
    !copy_idle |-> (tables[0].bank == copy_source));
  a_window_port_free :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> !copy_read);
  a_copy_writes_all :
  assert property (@(posedge clk) disable iff (!rst_n)
    copy_write && !copy_capture |-> (32'(write_group) == GROUPS - 1));

  // the reset values of rd_answer and capture_live are never observed
  logic first_after_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_after_reset <= 1'b1;
    end else begin
      first_after_reset <= 1'b0;
    end
  end

  a_rd_answer_unseen :
  assert property (@(posedge clk) disable iff (!rst_n)
    first_after_reset |-> rd_entry_held == '0 && !rd_forward && !rd_live);
  a_capture_live_unseen :
  assert property (@(posedge clk) disable iff (!rst_n) first_after_reset |-> !copy_capture);

  // tables are read-only once they hold a slot, also in the cycle that gives them one
  for (genvar t = 0; t < NUM_TABLES; t++) begin : g_write_checks
    a_table_read_only :
    assert property (@(posedge clk) disable iff (!rst_n)
      ram_we && tables[t].valid && !tables[t].blank |-> (tables[t].bank != shadow_bank));
    a_new_table_read_only :
    assert property (@(posedge clk) disable iff (!rst_n)
      ram_we && next_tables[t].valid && !next_tables[t].blank |->
        (next_tables[t].bank != shadow_bank));
  end
`endif

endmodule
