package olm_ram_pkg;

  // only the ASAP7 build of the RAM wrappers reads this package
  /* verilator lint_off UNUSEDPARAM */

  localparam int unsigned FLOP_BITS = 4096;

  typedef struct packed {
    int unsigned depth;
    int unsigned width;
    int unsigned area;
  } macro_t;

  // macro kinds, the one-port RAMs come before the register files
  localparam int unsigned NUM_MACRO = 7;
  localparam int unsigned NUM_ONE_PORT = 4;
  localparam int unsigned RAM_256X256 = 0;
  localparam int unsigned RAM_64X256 = 1;
  localparam int unsigned RAM_2048X39 = 2;
  localparam int unsigned RAM_256X32 = 3;
  localparam int unsigned RF_32X46 = 4;
  localparam int unsigned RF_64X64 = 5;
  localparam int unsigned RF_128X64 = 6;

  // area is the placement footprint of one macro with its 2 um halo, in um^2
  localparam macro_t MACRO[NUM_MACRO] = '{
      '{depth: 256, width: 256, area: 3278},
      '{depth: 64, width: 256, area: 1892},
      '{depth: 2048, width: 39, area: 4151},
      '{depth: 256, width: 32, area: 569},
      '{depth: 32, width: 46, area: 210},
      '{depth: 64, width: 64, area: 396},
      '{depth: 128, width: 64, area: 465}
  };

  /* verilator lint_on UNUSEDPARAM */

  function automatic int unsigned footprint(int unsigned depth, int unsigned width, macro_t macro);
    return ((depth + macro.depth - 1) / macro.depth) * ((width + macro.width - 1) / macro.width) *
        macro.area;
  endfunction

  // the first kind of the smallest footprint wins a tie
  function automatic int unsigned pick_macro(int unsigned depth, int unsigned width,
                                             logic one_port);
    int unsigned first = one_port ? 0 : NUM_ONE_PORT;
    int unsigned last = one_port ? NUM_ONE_PORT : NUM_MACRO;
    int unsigned best = first;
    int unsigned best_area = footprint(depth, width, MACRO[first]);
    for (int unsigned kind = first + 1; kind < last; kind++) begin
      if (footprint(depth, width, MACRO[kind]) < best_area) begin
        best      = kind;
        best_area = footprint(depth, width, MACRO[kind]);
      end
    end
    return best;
  endfunction

endpackage
