package olm_kbest_pkg;
  import olm_pkg::*;

  // search shape
  localparam int unsigned SURVIVORS = 8;
  localparam int unsigned CHILDREN = 4;
  localparam int unsigned QUEUE_DEPTH = 16;
  localparam int unsigned QUEUE_IDX_W = $clog2(QUEUE_DEPTH);

  // widths of the search arithmetic, fraction bits in the unit document
  localparam int unsigned EST_W = 16;
  localparam int unsigned GRID_W = 22;
  localparam int unsigned BIAS_W = 20;
  localparam int unsigned ALPHA_W = 26;
  localparam int unsigned RHO_W = 17;
  localparam int unsigned COUPLING_W = 24;
  localparam int unsigned QSUM_W = 32;
  localparam int unsigned ACC_W = 34;
  localparam int unsigned CENTRE_W = 18;
  localparam int unsigned COORD_W = 6;
  localparam int unsigned DIST_W = 20;
  localparam int unsigned ENERGY_W = 19;
  localparam int unsigned TERM_W = 30;
  localparam int unsigned METRIC_W = 24;
  localparam int unsigned GRID_FRAC = 12;

  localparam logic signed [METRIC_W-1:0] METRIC_MAX = {1'b0, {(METRIC_W - 1) {1'b1}}};

  typedef logic signed [COORD_W-1:0] coord_t;
  typedef logic signed [METRIC_W-1:0] metric_t;

  typedef struct packed {
    coord_t im;
    coord_t re;
  } point_t;

  typedef struct packed {
    logic signed [CENTRE_W-1:0] im;
    logic signed [CENTRE_W-1:0] re;
  } centre_t;

  typedef struct packed {
    logic signed [ACC_W-1:0] im;
    logic signed [ACC_W-1:0] re;
  } acc_t;

  typedef struct packed {
    logic signed [COUPLING_W-1:0] im;
    logic signed [COUPLING_W-1:0] re;
  } coupling_t;

  // scaled record of one tree level, level l searching layer layers - 1 - l
  typedef struct packed {
    logic               active;
    mod_e               mod;
    logic [BIAS_W-1:0]  bias;
    logic [ALPHA_W-1:0] alpha;
    logic [RHO_W-1:0]   rho;
  } level_coef_t;

  // sqrt(N), 1 / N and sqrt(N_i / N_j) of the unit-power QAM grids
  function automatic logic [15:0] kappa(mod_e mod);
    case (mod)
      MOD_QPSK:  return 16'd5793;
      MOD_QAM16: return 16'd12953;
      MOD_QAM64: return 16'd26545;
      default:   return 16'd53405;
    endcase
  endfunction

  function automatic logic [19:0] inv_norm(mod_e mod);
    case (mod)
      MOD_QPSK:  return 20'd524288;
      MOD_QAM16: return 20'd104858;
      MOD_QAM64: return 20'd24966;
      default:   return 20'd6168;
    endcase
  endfunction

  function automatic logic [15:0] ratio(mod_e mod_i, mod_e mod_j);
    logic [3:0][3:0][15:0] table_value;
    table_value[0] = {16'd444, 16'd894, 16'd1832, 16'd4096};
    table_value[1] = {16'd993, 16'd1999, 16'd4096, 16'd9159};
    table_value[2] = {16'd2036, 16'd4096, 16'd8394, 16'd18770};
    table_value[3] = {16'd4096, 16'd8241, 16'd16888, 16'd37763};
    return table_value[mod_i][mod_j];
  endfunction

  // coupling of the level pair target > source, in target-major order
  function automatic int unsigned level_pair(int unsigned target, int unsigned source);
    return target * (target - 1) / 2 + source;
  endfunction

  // largest odd coordinate at or below a centre component, limited to a box in the grid
  function automatic coord_t box_base(logic signed [CENTRE_W-1:0] centre, mod_e mod, logic root);
    logic signed [CENTRE_W-GRID_FRAC:0] grid_cell;
    logic signed [         COORD_W+1:0] low;
    logic signed [         COORD_W+1:0] lower;
    logic signed [         COORD_W+1:0] upper;
    logic signed [         COORD_W+1:0] base;
    int                                 side;
    side = 2 << mod;
    grid_cell  = (CENTRE_W - GRID_FRAC + 1)'((centre - (CENTRE_W + 1)'(1 <<< GRID_FRAC)) >>>
                                        (GRID_FRAC + 1));
    low = (COORD_W + 2)'(2 * grid_cell + 1);
    lower = (COORD_W + 2)'(1 - side);
    upper = root ? (COORD_W + 2)'((side > 4) ? side - 7 : 1 - side) : (COORD_W + 2)'(side - 3);
    base = root ? low - 2 : low;
    if (base < lower) base = lower;
    if (base > upper) base = upper;
    return coord_t'(base);
  endfunction

  // bits of one coordinate in the 38.211 label, bit t of the result is label bit 2t (or 2t + 1)
  function automatic logic [3:0] coord_bits(coord_t coord, mod_e mod);
    logic [3:0] bits;
    int         u;
    int         half;
    bits    = '0;
    bits[0] = coord < 0;
    u       = (coord < 0) ? -int'(coord) : int'(coord);
    half    = 1 << mod;
    for (int t = 1; t < 4; t++) begin
      if (t <= int'(mod)) begin
        bits[t] = u > half;
        u       = (u > half) ? u - half : half - u;
        half    = half / 2;
      end
    end
    return bits;
  endfunction

  // types of a search over a given number of levels
  virtual class olm_kbest_types #(
      parameter int unsigned LEVELS = 4
  );
    localparam int unsigned PAIRS = LEVELS * (LEVELS - 1) / 2;
    localparam int unsigned PAIR_SLOTS = (PAIRS > 0) ? PAIRS : 1;

    // queue entry, the scaled record of one group occurrence in level order
    typedef struct packed {
      logic [LAYERS_W-1:0]        layers;
      level_coef_t [LEVELS-1:0]   level;
      coupling_t [PAIR_SLOTS-1:0] coupling;
    } entry_t;

    // a path through the tree: its points, the centres of the levels below it, and the box of
    // the next level
    typedef struct packed {
      point_t [LEVELS-1:0] point;
      acc_t [LEVELS-1:0]   acc;
      centre_t             centre;
      point_t              base;
    } path_t;
  endclass

endpackage
