module brg_ram_macro_1p
  import brg_ram_syn_pkg::*;
#(
    parameter  int MACRO      = 0,
    localparam int DEPTH      = MACRO_1P_DEPTH[MACRO],
    localparam int WIDTH      = MACRO_1P_WIDTH[MACRO],
    localparam int ADDR_WIDTH = $clog2(DEPTH)
) (
    input  logic                  i_clk,
    input  logic                  i_ce,
    input  logic                  i_we,
    input  logic [ADDR_WIDTH-1:0] i_addr,
    input  logic [     WIDTH-1:0] i_wdata,
    output logic [     WIDTH-1:0] o_rdata
);

  if (MACRO == 0) begin : g_2048x39
    fakeram7_2048x39 u_macro (
        .clk    (i_clk),
        .ce_in  (i_ce),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end else if (MACRO == 1) begin : g_256x256
    fakeram7_256x256 u_macro (
        .clk    (i_clk),
        .ce_in  (i_ce),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end else if (MACRO == 2) begin : g_256x32
    fakeram7_256x32 u_macro (
        .clk    (i_clk),
        .ce_in  (i_ce),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end else if (MACRO == 3) begin : g_256x34
    fakeram7_256x34 u_macro (
        .clk    (i_clk),
        .ce_in  (i_ce),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end else if (MACRO == 4) begin : g_128x64
    fakeram7_128x64 u_macro (
        .clk    (i_clk),
        .ce_in  (i_ce),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end else if (MACRO == 5) begin : g_64x256
    fakeram7_64x256 u_macro (
        .clk    (i_clk),
        .ce_in  (i_ce),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end else if (MACRO == 6) begin : g_64x21
    fakeram7_64x21 u_macro (
        .clk    (i_clk),
        .ce_in  (i_ce),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end else if (MACRO == 7) begin : g_64x25
    fakeram7_64x25 u_macro (
        .clk    (i_clk),
        .ce_in  (i_ce),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end else begin : g_64x28
    fakeram7_64x28 u_macro (
        .clk    (i_clk),
        .ce_in  (i_ce),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end

  // assertions
  if (MACRO < 0 || MACRO >= NUM_MACROS_1P) begin : g_macro_check
    $error("brg_ram_macro_1p: no macro %0d", MACRO);
  end

endmodule
