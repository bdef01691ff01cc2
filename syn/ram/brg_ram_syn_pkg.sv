package brg_ram_syn_pkg;

  // ASAP7 fake macros
  // Outlines are taken from the macro LEF files, in units of 10 nm.
  localparam int NUM_MACROS_1P = 9;
  localparam int NUM_MACROS_2P = 3;
  localparam int HALO = 200;

  // one-port macros, fakeram7_<depth>x<width>
  localparam int MACRO_1P_DEPTH[NUM_MACROS_1P] = '{2048, 256, 256, 256, 128, 64, 64, 64, 64};
  localparam int MACRO_1P_WIDTH[NUM_MACROS_1P] = '{39, 256, 32, 34, 64, 256, 21, 25, 28};
  localparam int MACRO_1P_SIZE_X[NUM_MACROS_1P] = '{
      2033,
      3325,
      836,
      893,
      1672,
      3325,
      551,
      1311,
      1463
  };
  localparam int MACRO_1P_SIZE_Y[NUM_MACROS_1P] = '{
      16660,
      8400,
      4200,
      4200,
      2160,
      4680,
      1120,
      600,
      600
  };

  // 1R1W macros, fakeregfile_<depth>x<width>
  localparam int MACRO_2P_DEPTH[NUM_MACROS_2P] = '{128, 64, 32};
  localparam int MACRO_2P_WIDTH[NUM_MACROS_2P] = '{64, 64, 46};
  localparam int MACRO_2P_SIZE_X[NUM_MACROS_2P] = '{836, 836, 608};
  localparam int MACRO_2P_SIZE_Y[NUM_MACROS_2P] = '{3360, 2800, 1680};

  function automatic int tiles(int depth, int width, int macro_depth, int macro_width);
    return ((depth + macro_depth - 1) / macro_depth) * ((width + macro_width - 1) / macro_width);
  endfunction

  // The cost of a tiling is the outline of its macros with their placement halo, so a
  // few large macros win over many small ones of the same capacity.
  function automatic longint footprint(int count, int size_x, int size_y);
    longint outline_x;
    longint outline_y;
    outline_x = longint'(size_x) + longint'(2 * HALO);
    outline_y = longint'(size_y) + longint'(2 * HALO);
    return longint'(count) * outline_x * outline_y;
  endfunction

  function automatic int pick_1p(int depth, int width);
    int best;
    longint best_cost;
    longint cost;
    best = 0;
    best_cost = 0;
    for (int m = 0; m < NUM_MACROS_1P; m++) begin
      cost = footprint(
          tiles(
              depth, width, MACRO_1P_DEPTH[m], MACRO_1P_WIDTH[m]
          ),
          MACRO_1P_SIZE_X[m],
          MACRO_1P_SIZE_Y[m]
      );
      if (m == 0 || cost < best_cost) begin
        best = m;
        best_cost = cost;
      end
    end
    return best;
  endfunction

  function automatic int pick_2p(int depth, int width);
    int best;
    longint best_cost;
    longint cost;
    best = 0;
    best_cost = 0;
    for (int m = 0; m < NUM_MACROS_2P; m++) begin
      cost = footprint(
          tiles(
              depth, width, MACRO_2P_DEPTH[m], MACRO_2P_WIDTH[m]
          ),
          MACRO_2P_SIZE_X[m],
          MACRO_2P_SIZE_Y[m]
      );
      if (m == 0 || cost < best_cost) begin
        best = m;
        best_cost = cost;
      end
    end
    return best;
  endfunction

endpackage
