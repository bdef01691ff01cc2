module brg_ram_1p #(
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

  // behavioral array, contents are never reset
  // The attribute lets elaboration tell wrapper arrays from memories placed elsewhere.
  (* brg_ram_array *) logic [WIDTH-1:0] mem_r[DEPTH];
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

  // assertions
  if (DEPTH != (1 << ADDR_WIDTH)) begin : g_addr_check
    assert property (@(posedge i_clk) i_en |-> i_addr < ADDR_WIDTH'(DEPTH))
    else $error("brg_ram_1p: address %0d out of range", i_addr);
  end

endmodule
