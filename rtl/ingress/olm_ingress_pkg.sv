package olm_ingress_pkg;

  import olm_pkg::*;

  typedef logic [SYM_PER_SLOT-1:0] sym_mask_t;

  // only the two lowest set bits of a DMRS mask count
  function automatic sym_mask_t dmrs_usable(sym_mask_t mask);
    sym_mask_t first;
    sym_mask_t rest;
    first = mask & (~mask + 1'b1);
    rest  = mask & ~first;
    return first | (rest & (~rest + 1'b1));
  endfunction

  function automatic sym_mask_t lowest_bit(sym_mask_t mask);
    return mask & (~mask + 1'b1);
  endfunction

  // index of a DMRS symbol among the usable ones, 1 for the second
  function automatic logic dmrs_index(sym_mask_t mask, logic [SYM_W-1:0] symbol);
    sym_mask_t usable;
    sym_mask_t second;
    usable = dmrs_usable(mask);
    second = usable & ~lowest_bit(usable);
    return (32'(symbol) < SYM_PER_SLOT) && second[symbol];
  endfunction

  function automatic logic dmrs_member(sym_mask_t mask, logic [SYM_W-1:0] symbol);
    sym_mask_t usable;
    usable = dmrs_usable(mask);
    return (32'(symbol) < SYM_PER_SLOT) && usable[symbol];
  endfunction

  function automatic logic srs_member(sym_mask_t mask, logic [SYM_W-1:0] symbol);
    return (32'(symbol) < SYM_PER_SLOT) && mask[symbol];
  endfunction

  // weight version required by the data of (slot, symbol) of one group
  function automatic ver_t required_version(logic [SLOT_W-1:0] slot, logic [SYM_W-1:0] symbol,
                                            logic cur_hit, sym_mask_t cur_mask, logic prev_hit,
                                            sym_mask_t prev_mask);
    sym_mask_t usable;
    sym_mask_t first;
    sym_mask_t second;
    sym_mask_t below;
    sym_mask_t prev_usable;
    ver_t      ver;

    usable      = dmrs_usable(cur_mask);
    first       = lowest_bit(usable);
    second      = usable & ~first;
    below       = sym_mask_t'((32'd1 << symbol) - 32'd1);
    prev_usable = dmrs_usable(prev_mask);

    ver         = '0;
    if (cur_hit && |(second & below)) begin
      ver = '{valid: 1'b1, slot: slot, idx: 1'b1};
    end else if (cur_hit && |(first & below)) begin
      ver = '{valid: 1'b1, slot: slot, idx: 1'b0};
    end else if (prev_hit && |prev_usable) begin
      ver = '{valid: 1'b1, slot: slot - 1'b1, idx: |(prev_usable & ~lowest_bit(prev_usable))};
    end
    return ver;
  endfunction

  // group = floor(subc / size): the power-of-two factor of the size is shifted out, the odd
  // factor is divided by a multiply with its rounded-up reciprocal
  typedef struct packed {
    int unsigned shift;
    int unsigned recip_shift;
    int unsigned recip;
  } group_div_t;

  function automatic int unsigned trailing_zeros(int unsigned value);
    int unsigned count;
    count = 0;
    while ((value & 1) == 0 && count < 31) begin
      value = value >> 1;
      count++;
    end
    return count;
  endfunction

  function automatic group_div_t group_div(int unsigned size);
    group_div_t  div;
    int unsigned odd;
    div.shift       = trailing_zeros(size);
    odd             = size >> div.shift;
    div.recip_shift = SC_W - div.shift + 1;
    div.recip       = ((1 << div.recip_shift) + odd - 1) / odd;
    return div;
  endfunction

  function automatic bit recip_exact(int unsigned size);
    group_div_t div;
    div = group_div(size);
    for (int unsigned c = 0; c < (1 << SC_W); c++) begin
      if ((((c >> div.shift) * div.recip) >> div.recip_shift) != c / size) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

endpackage
