module brg_ram_2p #(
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

  // behavioral array, contents are never reset
  // The attribute lets elaboration tell wrapper arrays from memories placed elsewhere.
  (* brg_ram_array *) logic [WIDTH-1:0] mem_r[DEPTH];
  logic [WIDTH-1:0] rd_data_r;

  always_ff @(posedge i_clk) begin
    if (i_wr_en) begin
      mem_r[i_wr_addr] <= i_wr_data;
    end
  end

  // a read of the address written in the same cycle returns the old data
  always_ff @(posedge i_clk) begin
    if (i_rd_en) begin
      rd_data_r <= mem_r[i_rd_addr];
    end
  end

  assign o_rd_data = rd_data_r;

  // assertions
  if (DEPTH != (1 << ADDR_WIDTH)) begin : g_addr_check
    assert property (@(posedge i_clk) i_wr_en |-> i_wr_addr < ADDR_WIDTH'(DEPTH))
    else $error("brg_ram_2p: write address %0d out of range", i_wr_addr);
    assert property (@(posedge i_clk) i_rd_en |-> i_rd_addr < ADDR_WIDTH'(DEPTH))
    else $error("brg_ram_2p: read address %0d out of range", i_rd_addr);
  end

endmodule
