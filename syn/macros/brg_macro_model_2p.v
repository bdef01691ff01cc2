module brg_macro_model_2p #(
    parameter DEPTH      = 64,
    parameter WIDTH      = 64,
    parameter ADDR_WIDTH = 6
) (
    input                   rclk,
    input                   ren_in,
    input  [ADDR_WIDTH-1:0] raddr_in,
    output [     WIDTH-1:0] rdata_out,
    input                   wclk,
    input                   wen_in,
    input  [ADDR_WIDTH-1:0] waddr_in,
    input  [     WIDTH-1:0] wdata_in,
    input  [     WIDTH-1:0] wmask_in
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] rd_r;
  integer i;

  // a set mask bit enables the write of its data bit
  always @(posedge wclk) begin
    if (wen_in === 1'bx || (wen_in === 1'b1 && ^waddr_in === 1'bx)) begin
      for (i = 0; i < DEPTH; i = i + 1) begin
        mem[i] <= {WIDTH{1'bx}};
      end
    end else if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

  // Read data is held until the next read. A read of the address written on the same
  // edge returns the old data.
  always @(posedge rclk) begin
    if (ren_in === 1'bx || (ren_in === 1'b1 && ^raddr_in === 1'bx)) begin
      rd_r <= {WIDTH{1'bx}};
    end else if (ren_in) begin
      rd_r <= mem[raddr_in];
    end
  end

  assign rdata_out = rd_r;

endmodule
