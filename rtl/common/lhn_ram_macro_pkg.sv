// -----------------------------------------------------------------------------
// lhn_ram_macro_pkg.sv
// ASAP7 SRAM macro table and selection
// -----------------------------------------------------------------------------

package lhn_ram_macro_pkg;

  // ---------------------------------------------------------------------------
  // Single-port macros
  // ---------------------------------------------------------------------------

  localparam int SpCount = 9;

  typedef enum int {
    Sp64x21   = 0,
    Sp64x25   = 1,
    Sp64x28   = 2,
    Sp64x256  = 3,
    Sp128x64  = 4,
    Sp256x32  = 5,
    Sp256x34  = 6,
    Sp256x256 = 7,
    Sp2048x39 = 8
  } sp_macro_e;

  localparam int SpDepth[SpCount] = '{64, 64, 64, 64, 128, 256, 256, 256, 2048};
  localparam int SpWidth[SpCount] = '{21, 25, 28, 256, 64, 32, 34, 256, 39};

  // Footprints in 0.01 um^2 from the LEF sizes, grown by the 2 um placement halo on each side
  localparam int SpArea[SpCount] = '{
      14455,
      17110,
      18630,
      189230,
      53043,
      56856,
      59478,
      327800,
      415070
  };

  // ---------------------------------------------------------------------------
  // One-read one-write macros
  // ---------------------------------------------------------------------------

  localparam int RfCount = 3;

  typedef enum int {
    Rf32x46  = 0,
    Rf64x64  = 1,
    Rf128x64 = 2
  } rf_macro_e;

  localparam int RfDepth[RfCount] = '{32, 64, 128};
  localparam int RfWidth[RfCount] = '{46, 64, 64};
  localparam int RfArea[RfCount] = '{20966, 39552, 46474};

  // ---------------------------------------------------------------------------
  // Selection
  // ---------------------------------------------------------------------------

  function automatic int tile_count(input int width, input int depth, input int macro_width,
                                    input int macro_depth);
    return ((width + macro_width - 1) / macro_width) * ((depth + macro_depth - 1) / macro_depth);
  endfunction

  // Smallest total footprint, ties to the fewer macros
  function automatic int select_sp(input int width, input int depth);
    longint best_area;
    int     best_count;
    int     best;
    best       = 0;
    best_area  = 64'h7fff_ffff_ffff_ffff;
    best_count = 0;
    for (int index = 0; index < SpCount; index++) begin
      int     count;
      longint area;
      count = tile_count(width, depth, SpWidth[index], SpDepth[index]);
      area  = longint'(count) * longint'(SpArea[index]);
      if ((area < best_area) || ((area == best_area) && (count < best_count))) begin
        best       = index;
        best_area  = area;
        best_count = count;
      end
    end
    return best;
  endfunction

  // Words kept side by side in one macro row, a power of two
  function automatic int rf_fold(input int width, input int depth, input int macro_width);
    int fold;
    fold = 1;
    for (int step = 0; step < 6; step++) begin
      if (((width * fold * 2) <= macro_width) && ((fold * 2) <= depth)) begin
        fold = fold * 2;
      end
    end
    return fold;
  endfunction

  // Narrow arrays are folded first, so that no macro is left mostly empty
  function automatic int select_1r1w(input int width, input int depth);
    longint best_area;
    int     best_count;
    int     best;
    best       = 0;
    best_area  = 64'h7fff_ffff_ffff_ffff;
    best_count = 0;
    for (int index = 0; index < RfCount; index++) begin
      int     count;
      int     fold;
      longint area;
      fold  = rf_fold(width, depth, RfWidth[index]);
      count = tile_count(width * fold, (depth + fold - 1) / fold, RfWidth[index], RfDepth[index]);
      area  = longint'(count) * longint'(RfArea[index]);
      if ((area < best_area) || ((area == best_area) && (count < best_count))) begin
        best       = index;
        best_area  = area;
        best_count = count;
      end
    end
    return best;
  endfunction

endpackage
