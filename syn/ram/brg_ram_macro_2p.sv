module brg_ram_macro_2p
  import brg_ram_syn_pkg::*;
#(
    parameter  int MACRO      = 0,
    localparam int DEPTH      = MACRO_2P_DEPTH[MACRO],
    localparam int WIDTH      = MACRO_2P_WIDTH[MACRO],
    localparam int ADDR_WIDTH = $clog2(DEPTH)
) (
    input  logic                  i_clk,
    input  logic                  i_wr_en,
    input  logic [ADDR_WIDTH-1:0] i_wr_addr,
    input  logic [     WIDTH-1:0] i_wr_data,
    input  logic                  i_rd_en,
    input  logic [ADDR_WIDTH-1:0] i_rd_addr,
    output logic [     WIDTH-1:0] o_rd_data
);

  // every write is a whole word
  localparam logic [WIDTH-1:0] FULL_MASK = '1;

  if (MACRO == 0) begin : g_128x64
    fakeregfile_128x64 u_macro (
        .rclk     (i_clk),
        .ren_in   (i_rd_en),
        .raddr_in (i_rd_addr),
        .rdata_out(o_rd_data),
        .wclk     (i_clk),
        .wen_in   (i_wr_en),
        .waddr_in (i_wr_addr),
        .wdata_in (i_wr_data),
        .wmask_in (FULL_MASK)
    );
  end else if (MACRO == 1) begin : g_64x64
    fakeregfile_64x64 u_macro (
        .rclk     (i_clk),
        .ren_in   (i_rd_en),
        .raddr_in (i_rd_addr),
        .rdata_out(o_rd_data),
        .wclk     (i_clk),
        .wen_in   (i_wr_en),
        .waddr_in (i_wr_addr),
        .wdata_in (i_wr_data),
        .wmask_in (FULL_MASK)
    );
  end else begin : g_32x46
    fakeregfile_32x46 u_macro (
        .rclk     (i_clk),
        .ren_in   (i_rd_en),
        .raddr_in (i_rd_addr),
        .rdata_out(o_rd_data),
        .wclk     (i_clk),
        .wen_in   (i_wr_en),
        .waddr_in (i_wr_addr),
        .wdata_in (i_wr_data),
        .wmask_in (FULL_MASK)
    );
  end

  // assertions
  if (MACRO < 0 || MACRO >= NUM_MACROS_2P) begin : g_macro_check
    $error("brg_ram_macro_2p: no macro %0d", MACRO);
  end

endmodule
