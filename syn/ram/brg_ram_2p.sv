module brg_ram_2p
  import brg_ram_syn_pkg::*;
#(
    parameter  int DEPTH      = 256,
    parameter  int WIDTH      = 32,
    localparam int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                  i_clk,
    input  logic                  i_wr_en,
    input  logic [ADDR_WIDTH-1:0] i_wr_addr,
    input  logic [     WIDTH-1:0] i_wr_data,
    input  logic                  i_rd_en,
    input  logic [ADDR_WIDTH-1:0] i_rd_addr,
    output logic [     WIDTH-1:0] o_rd_data
);

  localparam int MAX_FLOP_BITS = 4096;

  if (DEPTH * WIDTH <= MAX_FLOP_BITS) begin : g_flops

    // small arrays stay in flops, contents are never reset
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rd_data_r;

    always_ff @(posedge i_clk) begin
      if (i_wr_en) begin
        mem_r[i_wr_addr] <= i_wr_data;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        rd_data_r <= mem_r[i_rd_addr];
      end
    end

    assign o_rd_data = rd_data_r;

  end else begin : g_macros

    // macro tiling
    localparam int MACRO = pick_2p(DEPTH, WIDTH);
    localparam int MACRO_DEPTH = MACRO_2P_DEPTH[MACRO];
    localparam int MACRO_WIDTH = MACRO_2P_WIDTH[MACRO];
    localparam int MACRO_ADDR_WIDTH = $clog2(MACRO_DEPTH);
    localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROW_WIDTH = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int TILED_ADDR_WIDTH = MACRO_ADDR_WIDTH + ROW_WIDTH;
    localparam int TILED_WIDTH = COLS * MACRO_WIDTH;

    logic [TILED_ADDR_WIDTH-1:0] wr_addr;
    logic [TILED_ADDR_WIDTH-1:0] rd_addr;
    logic [MACRO_ADDR_WIDTH-1:0] wr_offset;
    logic [MACRO_ADDR_WIDTH-1:0] rd_offset;
    logic [ROW_WIDTH-1:0] wr_row;
    logic [ROW_WIDTH-1:0] rd_row;
    logic [TILED_WIDTH-1:0] wr_data;
    logic [TILED_WIDTH-1:0] row_rd_data[ROWS];
    logic [TILED_WIDTH-1:0] rd_data;

    assign wr_addr   = TILED_ADDR_WIDTH'(i_wr_addr);
    assign rd_addr   = TILED_ADDR_WIDTH'(i_rd_addr);
    assign wr_offset = wr_addr[MACRO_ADDR_WIDTH-1:0];
    assign rd_offset = rd_addr[MACRO_ADDR_WIDTH-1:0];
    assign wr_row    = wr_addr[MACRO_ADDR_WIDTH+:ROW_WIDTH];
    assign rd_row    = rd_addr[MACRO_ADDR_WIDTH+:ROW_WIDTH];
    assign wr_data   = TILED_WIDTH'(i_wr_data);

    // one write and one read enable per row, columns share them
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic wr_en;
      logic rd_en;

      assign wr_en = i_wr_en && (wr_row == ROW_WIDTH'(r));
      assign rd_en = i_rd_en && (rd_row == ROW_WIDTH'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        brg_ram_macro_2p #(
            .MACRO(MACRO)
        ) u_macro (
            .i_clk    (i_clk),
            .i_wr_en  (wr_en),
            .i_wr_addr(wr_offset),
            .i_wr_data(wr_data[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .i_rd_en  (rd_en),
            .i_rd_addr(rd_offset),
            .o_rd_data(row_rd_data[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    // row select
    // The select is the row of the last read, so the output holds between reads as
    // the macros do. The mux follows the macro outputs in the read cycle.
    if (ROWS > 1) begin : g_row_mux
      logic [ROW_WIDTH-1:0] rd_row_r;

      always_ff @(posedge i_clk) begin
        if (i_rd_en) begin
          rd_row_r <= rd_row;
        end
      end

      assign rd_data = row_rd_data[rd_row_r];
    end else begin : g_one_row
      assign rd_data = row_rd_data[0];
    end

    assign o_rd_data = rd_data[WIDTH-1:0];

    // padding columns of the last macro
    if (TILED_WIDTH > WIDTH) begin : g_pad
      /* verilator lint_off UNUSEDSIGNAL */
      logic unused_pad;
      assign unused_pad = ^rd_data[TILED_WIDTH-1:WIDTH];
      /* verilator lint_on UNUSEDSIGNAL */
    end

  end

  // assertions
  if (DEPTH != (1 << ADDR_WIDTH)) begin : g_addr_check
    assert property (@(posedge i_clk) i_wr_en |-> i_wr_addr < ADDR_WIDTH'(DEPTH))
    else $error("brg_ram_2p: write address %0d out of range", i_wr_addr);
    assert property (@(posedge i_clk) i_rd_en |-> i_rd_addr < ADDR_WIDTH'(DEPTH))
    else $error("brg_ram_2p: read address %0d out of range", i_rd_addr);
  end

endmodule
