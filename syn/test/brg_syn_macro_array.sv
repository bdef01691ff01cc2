module brg_syn_macro_array #(
    parameter  int NUM_MACROS = 44,
    localparam int DEPTH      = 128,
    localparam int WIDTH      = 64,
    localparam int ADDR_WIDTH = $clog2(DEPTH)
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_wr_en,
    input  logic [ADDR_WIDTH-1:0] i_wr_addr,
    input  logic [     WIDTH-1:0] i_wr_data,
    input  logic [     WIDTH-1:0] i_wr_mask,
    input  logic                  i_rd_en,
    input  logic [ADDR_WIDTH-1:0] i_rd_addr,
    output logic [     WIDTH-1:0] o_rd_data
);

  logic                  wr_en_r;
  logic [ADDR_WIDTH-1:0] wr_addr_r;
  logic [     WIDTH-1:0] wr_data_r;
  logic [     WIDTH-1:0] wr_mask_r;
  logic                  rd_en_r;
  logic [ADDR_WIDTH-1:0] rd_addr_r;
  logic [     WIDTH-1:0] macro_rd_data[NUM_MACROS];
  logic [     WIDTH-1:0] rd_data_nxt;
  logic [     WIDTH-1:0] rd_data_r;

  // shared request registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_en_r <= 1'b0;
      rd_en_r <= 1'b0;
    end else begin
      wr_en_r <= i_wr_en;
      rd_en_r <= i_rd_en;
    end
  end

  always_ff @(posedge i_clk) begin
    wr_addr_r <= i_wr_addr;
    wr_data_r <= i_wr_data;
    wr_mask_r <= i_wr_mask;
    rd_addr_r <= i_rd_addr;
  end

  // macros
  // The macro is placed without the RAM wrapper, which ties the write mask, so that
  // every pin of every macro is driven from a register.
  for (genvar m = 0; m < NUM_MACROS; m++) begin : g_macro
    fakeregfile_128x64 u_macro (
        .rclk     (i_clk),
        .ren_in   (rd_en_r),
        .raddr_in (rd_addr_r),
        .rdata_out(macro_rd_data[m]),
        .wclk     (i_clk),
        .wen_in   (wr_en_r),
        .waddr_in (wr_addr_r),
        .wdata_in (wr_data_r),
        .wmask_in (wr_mask_r)
    );
  end

  // read data of all macros folded into one word
  always_comb begin
    rd_data_nxt = '0;
    for (int m = 0; m < NUM_MACROS; m++) begin
      rd_data_nxt ^= macro_rd_data[m];
    end
  end

  always_ff @(posedge i_clk) begin
    rd_data_r <= rd_data_nxt;
  end

  assign o_rd_data = rd_data_r;

  // assertions
  if (NUM_MACROS < 1) begin : g_size_check
    $error("brg_syn_macro_array: NUM_MACROS must be at least 1");
  end

endmodule
