module olm_alloc_reader
  import olm_pkg::*;
  import olm_alloc_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    parameter type req_t = olm_pkg::alloc_req_t,
    parameter type rsp_t = olm_pkg::alloc_rsp_t,
    parameter type entry_t = olm_pkg::alloc_entry_t,
    // the current table's replica keeps every field, not only the view
    parameter bit FULL = 1'b0,
    // a second replica answers the table of the slot before the requested one
    parameter bit PREV = 1'b0,
    // the current table's view replica also keeps the modulation orders
    parameter bit MODS = 1'b0,
    localparam sizes_t SZ = olm_sizes(CFG),
    localparam int unsigned GROUPS = SZ.max_group,
    localparam int unsigned DEPTH = NUM_BANKS * GROUPS,
    localparam int unsigned AW = $clog2(DEPTH)
) (
    input  logic                    clk,
    // the assertions sample the asynchronous reset in disable iff
    // verilator lint_off SYNCASYNCNET
    input  logic                    rst_n,
    // verilator lint_on SYNCASYNCNET
    input  table_t [NUM_TABLES-1:0] next_tables,
    input  logic                    fresh,
    input  logic   [    GROUPS-1:0] written,
    input  logic                    ram_we,
    input  logic   [        AW-1:0] ram_waddr,
    input  entry_t                  ram_wdata,
    input  logic                    req_valid,
    input  req_t                    req,
    output rsp_t                    rsp
);

  // verilator lint_off UNUSEDSIGNAL
  // a view keeps only the lookup fields
  function automatic view_t to_view(entry_t entry);
    view_t view;
    view.ul_layers = entry.ul_layers;
    view.dl_layers = entry.dl_layers;
    view.dmrs_mask = entry.dmrs_mask;
    return view;
  endfunction

  function automatic mods_view_t to_mods_view(entry_t entry);
    mods_view_t data;
    data.mods = entry.mods;
    data.view = to_view(entry);
    return data;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic entry_t from_view(view_t view);
    entry_t entry;
    entry           = '0;
    entry.ul_layers = view.ul_layers;
    entry.dl_layers = view.dl_layers;
    entry.dmrs_mask = view.dmrs_mask;
    return entry;
  endfunction

  function automatic entry_t from_mods_view(mods_view_t data);
    entry_t entry;
    entry      = from_view(data.view);
    entry.mods = data.mods;
    return entry;
  endfunction

  // The replicas are read in the request cycle, with the descriptors as they are after any
  // boundary of that cycle, so that the response can leave a register.
  logic [SLOT_W-1:0] older_slot;
  logic              cur_hit;
  logic              prev_hit;
  logic              cur_blank;
  logic              prev_blank;
  logic [BANK_W-1:0] cur_bank;
  logic [BANK_W-1:0] prev_bank;

  assign older_slot = req.slot - 1'b1;

  always_comb begin
    cur_hit    = 1'b0;
    prev_hit   = 1'b0;
    cur_blank  = 1'b1;
    prev_blank = 1'b1;
    cur_bank   = '0;
    prev_bank  = '0;
    for (int unsigned t = 0; t < NUM_TABLES; t++) begin
      if (next_tables[t].valid && (next_tables[t].slot == req.slot)) begin
        cur_hit   = 1'b1;
        cur_blank = next_tables[t].blank;
        cur_bank  = next_tables[t].bank;
      end
      if (next_tables[t].valid && (next_tables[t].slot == older_slot)) begin
        prev_hit   = 1'b1;
        prev_blank = next_tables[t].blank;
        prev_bank  = next_tables[t].bank;
      end
    end
  end

  // a group past the table, a blank table and an unwritten group of the first bank read as zero
  logic group_ok;
  logic cur_read;
  logic prev_read;

  assign group_ok  = 32'(req.group) < GROUPS;
  assign cur_read  = req_valid && cur_hit && !cur_blank && group_ok;
  assign prev_read = PREV && req_valid && prev_hit && !prev_blank && group_ok;

  logic                      cur_hit_q;
  logic                      prev_hit_q;
  logic                      cur_read_q;
  logic                      prev_read_q;
  logic [        BANK_W-1:0] cur_bank_q;
  logic [        BANK_W-1:0] prev_bank_q;
  logic [$clog2(GROUPS)-1:0] group_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_hit_q   <= 1'b0;
      prev_hit_q  <= 1'b0;
      cur_read_q  <= 1'b0;
      prev_read_q <= 1'b0;
      cur_bank_q  <= '0;
      prev_bank_q <= '0;
      group_q     <= '0;
    end else begin
      cur_hit_q   <= req_valid && cur_hit;
      prev_hit_q  <= PREV && req_valid && prev_hit;
      cur_read_q  <= cur_read;
      prev_read_q <= prev_read;
      if (req_valid) begin
        cur_bank_q  <= cur_bank;
        prev_bank_q <= prev_bank;
        group_q     <= req.group[$clog2(GROUPS)-1:0];
      end
    end
  end

  logic cur_live;
  logic prev_live;

  assign cur_live  = cur_read_q && (!fresh || (cur_bank_q != FIRST_BANK) || written[group_q]);
  assign prev_live = prev_read_q && (!fresh || (prev_bank_q != FIRST_BANK) || written[group_q]);

  // replicas, written with every other replica of the allocation
  entry_t cur_entry;
  entry_t prev_entry;

  if (FULL) begin : g_full
    entry_t cur_data;

    olm_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH($bits(entry_t))
    ) u_cur (
        .clk  (clk),
        .we   (ram_we),
        .waddr(ram_waddr),
        .wdata(ram_wdata),
        .re   (cur_read),
        .raddr(AW'(bank_addr(cur_bank, req.group, GROUPS))),
        .rdata(cur_data)
    );

    assign cur_entry = cur_data;
  end else if (MODS) begin : g_mods_view
    mods_view_t cur_data;

    olm_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH($bits(mods_view_t))
    ) u_cur (
        .clk  (clk),
        .we   (ram_we),
        .waddr(ram_waddr),
        .wdata(to_mods_view(ram_wdata)),
        .re   (cur_read),
        .raddr(AW'(bank_addr(cur_bank, req.group, GROUPS))),
        .rdata(cur_data)
    );

    assign cur_entry = from_mods_view(cur_data);
  end else begin : g_view
    view_t cur_data;

    olm_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH($bits(view_t))
    ) u_cur (
        .clk  (clk),
        .we   (ram_we),
        .waddr(ram_waddr),
        .wdata(to_view(ram_wdata)),
        .re   (cur_read),
        .raddr(AW'(bank_addr(cur_bank, req.group, GROUPS))),
        .rdata(cur_data)
    );

    assign cur_entry = from_view(cur_data);
  end

  if (PREV) begin : g_prev
    view_t prev_data;

    olm_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH($bits(view_t))
    ) u_prev (
        .clk  (clk),
        .we   (ram_we),
        .waddr(ram_waddr),
        .wdata(to_view(ram_wdata)),
        .re   (prev_read),
        .raddr(AW'(bank_addr(prev_bank, req.group, GROUPS))),
        .rdata(prev_data)
    );

    assign prev_entry = from_view(prev_data);
  end else begin : g_no_prev
    assign prev_entry = '0;
  end

  // the response exists in its own cycle only and is zero in every other
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp <= '0;
    end else begin
      rsp.cur_hit  <= cur_hit_q;
      rsp.cur      <= cur_live ? cur_entry : '0;
      rsp.prev_hit <= prev_hit_q;
      rsp.prev     <= prev_live ? prev_entry : '0;
    end
  end

`ifndef SYNTHESIS
  a_answer_on_time :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> ##2 (rsp.cur_hit == $past(
      cur_hit, 2
  )) && (rsp.prev_hit == $past(
      PREV && prev_hit, 2
  )));
  a_no_answer :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(req_valid, 2) |-> (rsp == '0));
  a_layers_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    (32'(rsp.cur.ul_layers) <= SZ.num_layer) && (32'(rsp.cur.dl_layers) <= SZ.num_layer));
  a_write_not_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    ram_we && cur_read |-> (ram_waddr != AW'(bank_addr(
      cur_bank, req.group, GROUPS
  ))));
  a_write_not_read_prev :
  assert property (@(posedge clk) disable iff (!rst_n)
    ram_we && prev_read |-> (ram_waddr != AW'(bank_addr(
      prev_bank, req.group, GROUPS
  ))));
`endif

endmodule
