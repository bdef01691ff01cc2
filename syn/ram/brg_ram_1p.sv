module brg_ram_1p
  import brg_ram_syn_pkg::*;
#(
    parameter  int DEPTH      = 256,
    parameter  int WIDTH      = 32,
    localparam int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                  i_clk,
    input  logic                  i_en,
    input  logic                  i_we,
    input  logic [ADDR_WIDTH-1:0] i_addr,
    input  logic [     WIDTH-1:0] i_wdata,
    output logic [     WIDTH-1:0] o_rdata
);

  localparam int MAX_FLOP_BITS = 4096;

  if (DEPTH * WIDTH <= MAX_FLOP_BITS) begin : g_flops

    // small arrays stay in flops, contents are never reset
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_en && i_we) begin
        mem_r[i_addr] <= i_wdata;
      end
      if (i_en && !i_we) begin
        rdata_r <= mem_r[i_addr];
      end
    end

    assign o_rdata = rdata_r;

  end else begin : g_macros

    // macro tiling
    localparam int MACRO = pick_1p(DEPTH, WIDTH);
    localparam int MACRO_DEPTH = MACRO_1P_DEPTH[MACRO];
    localparam int MACRO_WIDTH = MACRO_1P_WIDTH[MACRO];
    localparam int MACRO_ADDR_WIDTH = $clog2(MACRO_DEPTH);
    localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROW_WIDTH = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int TILED_ADDR_WIDTH = MACRO_ADDR_WIDTH + ROW_WIDTH;
    localparam int TILED_WIDTH = COLS * MACRO_WIDTH;

    logic [TILED_ADDR_WIDTH-1:0] addr;
    logic [MACRO_ADDR_WIDTH-1:0] offset;
    logic [ROW_WIDTH-1:0] row;
    logic [TILED_WIDTH-1:0] wdata;
    logic [TILED_WIDTH-1:0] row_rdata[ROWS];
    logic [TILED_WIDTH-1:0] rdata;

    assign addr   = TILED_ADDR_WIDTH'(i_addr);
    assign offset = addr[MACRO_ADDR_WIDTH-1:0];
    assign row    = addr[MACRO_ADDR_WIDTH+:ROW_WIDTH];
    assign wdata  = TILED_WIDTH'(i_wdata);

    // one enable per row, columns share it
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic ce;

      assign ce = i_en && (row == ROW_WIDTH'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        brg_ram_macro_1p #(
            .MACRO(MACRO)
        ) u_macro (
            .i_clk  (i_clk),
            .i_ce   (ce),
            .i_we   (i_we),
            .i_addr (offset),
            .i_wdata(wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .o_rdata(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    // row select
    // The select is the row of the last read, so the output holds between reads as
    // the macros do. The mux follows the macro outputs in the read cycle.
    if (ROWS > 1) begin : g_row_mux
      logic [ROW_WIDTH-1:0] rd_row_r;

      always_ff @(posedge i_clk) begin
        if (i_en && !i_we) begin
          rd_row_r <= row;
        end
      end

      assign rdata = row_rdata[rd_row_r];
    end else begin : g_one_row
      assign rdata = row_rdata[0];
    end

    assign o_rdata = rdata[WIDTH-1:0];

    // padding columns of the last macro
    if (TILED_WIDTH > WIDTH) begin : g_pad
      /* verilator lint_off UNUSEDSIGNAL */
      logic unused_pad;
      assign unused_pad = ^rdata[TILED_WIDTH-1:WIDTH];
      /* verilator lint_on UNUSEDSIGNAL */
    end

  end

  // assertions
  if (DEPTH != (1 << ADDR_WIDTH)) begin : g_addr_check
    assert property (@(posedge i_clk) i_en |-> i_addr < ADDR_WIDTH'(DEPTH))
    else $error("brg_ram_1p: address %0d out of range", i_addr);
  end

endmodule
