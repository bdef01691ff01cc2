module brg_dff_map_tb;

  // Each flop of the map (renamed brg_map_<type> in the build folder) runs beside the
  // synthesis tool's own model of the same cell with random inputs. The first cycles
  // hold reset and enable active so that both start from a known value.
  localparam int CYCLES = 4000;
  localparam int START = 4;

  logic clk;
  logic data;
  logic enable;
  logic reset;
  int   cycle;
  int   errors;
  int   compares;

  `define BRG_PAIR_DFF(TYPE) \
    begin : g_``TYPE \
      logic q_ref; \
      logic q_map; \
      \$_``TYPE``_ u_ref (.C(clk), .D(data), .Q(q_ref)); \
      brg_map_``TYPE u_map (.C(clk), .D(data), .Q(q_map)); \
      always @(negedge clk) if (cycle > START) begin \
        compares++; \
        if (q_ref !== q_map) begin \
          errors++; \
          $display("FAIL %s cycle %0d: model %b map %b", `"TYPE`", cycle, q_ref, q_map); \
        end \
      end \
    end

  `define BRG_PAIR_SDFF(TYPE, R_ON) \
    begin : g_``TYPE \
      logic q_ref; \
      logic q_map; \
      logic r; \
      assign r = (cycle < START) ? R_ON : reset; \
      \$_``TYPE``_ u_ref (.C(clk), .D(data), .R(r), .Q(q_ref)); \
      brg_map_``TYPE u_map (.C(clk), .D(data), .R(r), .Q(q_map)); \
      always @(negedge clk) if (cycle > START) begin \
        compares++; \
        if (q_ref !== q_map) begin \
          errors++; \
          $display("FAIL %s cycle %0d: model %b map %b", `"TYPE`", cycle, q_ref, q_map); \
        end \
      end \
    end

  `define BRG_PAIR_SDFFE(TYPE, R_ON, E_ON) \
    begin : g_``TYPE \
      logic q_ref; \
      logic q_map; \
      logic r; \
      logic e; \
      assign r = (cycle < START) ? R_ON : reset; \
      assign e = (cycle < START) ? E_ON : enable; \
      \$_``TYPE``_ u_ref (.C(clk), .D(data), .E(e), .R(r), .Q(q_ref)); \
      brg_map_``TYPE u_map (.C(clk), .D(data), .E(e), .R(r), .Q(q_map)); \
      always @(negedge clk) if (cycle > START) begin \
        compares++; \
        if (q_ref !== q_map) begin \
          errors++; \
          $display("FAIL %s cycle %0d: model %b map %b", `"TYPE`", cycle, q_ref, q_map); \
        end \
      end \
    end

  if (1) `BRG_PAIR_DFF(DFF_P)

  if (1) `BRG_PAIR_SDFF(SDFF_PN0, 1'b0)
  if (1) `BRG_PAIR_SDFF(SDFF_PN1, 1'b0)
  if (1) `BRG_PAIR_SDFF(SDFF_PP0, 1'b1)
  if (1) `BRG_PAIR_SDFF(SDFF_PP1, 1'b1)

  if (1) `BRG_PAIR_SDFFE(SDFFE_PN0P, 1'b0, 1'b1)
  if (1) `BRG_PAIR_SDFFE(SDFFE_PN0N, 1'b0, 1'b0)
  if (1) `BRG_PAIR_SDFFE(SDFFE_PN1P, 1'b0, 1'b1)
  if (1) `BRG_PAIR_SDFFE(SDFFE_PN1N, 1'b0, 1'b0)
  if (1) `BRG_PAIR_SDFFE(SDFFE_PP0P, 1'b1, 1'b1)
  if (1) `BRG_PAIR_SDFFE(SDFFE_PP0N, 1'b1, 1'b0)
  if (1) `BRG_PAIR_SDFFE(SDFFE_PP1P, 1'b1, 1'b1)
  if (1) `BRG_PAIR_SDFFE(SDFFE_PP1N, 1'b1, 1'b0)

  if (1) `BRG_PAIR_SDFFE(SDFFCE_PN0P, 1'b0, 1'b1)
  if (1) `BRG_PAIR_SDFFE(SDFFCE_PN0N, 1'b0, 1'b0)
  if (1) `BRG_PAIR_SDFFE(SDFFCE_PN1P, 1'b0, 1'b1)
  if (1) `BRG_PAIR_SDFFE(SDFFCE_PN1N, 1'b0, 1'b0)
  if (1) `BRG_PAIR_SDFFE(SDFFCE_PP0P, 1'b1, 1'b1)
  if (1) `BRG_PAIR_SDFFE(SDFFCE_PP0N, 1'b1, 1'b0)
  if (1) `BRG_PAIR_SDFFE(SDFFCE_PP1P, 1'b1, 1'b1)
  if (1) `BRG_PAIR_SDFFE(SDFFCE_PP1N, 1'b1, 1'b0)

  localparam int TYPES = 21;

  initial begin
    clk = 1'b0;
    data = 1'b0;
    enable = 1'b0;
    reset = 1'b0;
    errors = 0;
    compares = 0;
    for (cycle = 0; cycle < CYCLES; cycle++) begin
      #5 clk = 1'b1;
      #5 clk = 1'b0;
      data = $urandom;
      enable = $urandom;
      reset = $urandom;
    end
    if (compares != TYPES * (CYCLES - START - 1)) begin
      $display("FAIL %0d compares, expected %0d", compares, TYPES * (CYCLES - START - 1));
      errors++;
    end
    $display("flop types %0d, compares %0d, errors %0d", TYPES, compares, errors);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
