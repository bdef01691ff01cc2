module brg_macro_model_1p #(
    parameter DEPTH      = 64,
    parameter WIDTH      = 32,
    parameter ADDR_WIDTH = 6
) (
    input                   clk,
    input                   ce_in,
    input                   we_in,
    input  [ADDR_WIDTH-1:0] addr_in,
    input  [     WIDTH-1:0] wd_in,
    output [     WIDTH-1:0] rd_out
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] rd_r;
  integer i;

  // Read data is held until the next read, and a write leaves it unchanged. The RAM
  // wrappers rely on both.
  always @(posedge clk) begin
    if (ce_in === 1'bx || (ce_in === 1'b1 && (^addr_in === 1'bx || we_in === 1'bx))) begin
      rd_r <= {WIDTH{1'bx}};
      if (we_in !== 1'b0) begin
        for (i = 0; i < DEPTH; i = i + 1) begin
          mem[i] <= {WIDTH{1'bx}};
        end
      end
    end else if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end else if (ce_in) begin
      rd_r <= mem[addr_in];
    end
  end

  assign rd_out = rd_r;

endmodule
