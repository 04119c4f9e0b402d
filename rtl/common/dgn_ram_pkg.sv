// =============================================================================
// dgn_ram_pkg.sv : RAM wrapper limits and ASAP7 macro table
// =============================================================================

package dgn_ram_pkg;

  // Arrays above this size are tiled onto macros in a macro build
  localparam int FLOP_MAX_BITS = 4096;

  // ---------------------------------------------------------------------------
  // Single-port macros (fakeram7)
  // ---------------------------------------------------------------------------
  // Costs are the LEF footprints grown by the 2 um placement halo on every
  // side, in units of 0.01 um2, so that many small macros lose to a few
  // large ones of nearly the same area.
  localparam int SP_MACROS = 5;
  localparam int SP_DEPTH[SP_MACROS] = '{64, 128, 256, 256, 2048};
  localparam int SP_WIDTH[SP_MACROS] = '{256, 64, 32, 256, 39};
  localparam int SP_COST[SP_MACROS] = '{189230, 53043, 56856, 327800, 415070};

  // ---------------------------------------------------------------------------
  // One-read one-write macros (fakeregfile)
  // ---------------------------------------------------------------------------
  localparam int RF_MACROS = 3;
  localparam int RF_DEPTH[RF_MACROS] = '{32, 64, 128};
  localparam int RF_WIDTH[RF_MACROS] = '{46, 64, 64};
  localparam int RF_COST[RF_MACROS] = '{20966, 39552, 46474};

  // ---------------------------------------------------------------------------
  // Macro choice
  // ---------------------------------------------------------------------------
  function automatic int tile_count(input int depth, input int width, input int macro_depth,
                                    input int macro_width);
    return ((depth + macro_depth - 1) / macro_depth) * ((width + macro_width - 1) / macro_width);
  endfunction

  // Smallest total cost, first entry on a tie
  function automatic int sp_macro(input int depth, input int width);
    int     best;
    longint best_cost;
    longint cost;
    best      = 0;
    best_cost = 0;
    for (int m = 0; m < SP_MACROS; m++) begin
      cost = longint'(tile_count(depth, width, SP_DEPTH[m], SP_WIDTH[m])) * SP_COST[m];
      if (m == 0 || cost < best_cost) begin
        best      = m;
        best_cost = cost;
      end
    end
    return best;
  endfunction

  function automatic int rf_macro(input int depth, input int width);
    int     best;
    longint best_cost;
    longint cost;
    best      = 0;
    best_cost = 0;
    for (int m = 0; m < RF_MACROS; m++) begin
      cost = longint'(tile_count(depth, width, RF_DEPTH[m], RF_WIDTH[m])) * RF_COST[m];
      if (m == 0 || cost < best_cost) begin
        best      = m;
        best_cost = cost;
      end
    end
    return best;
  endfunction

endpackage
