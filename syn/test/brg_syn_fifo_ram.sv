module brg_syn_fifo_ram #(
    parameter  int WIDTH       = 512,
    parameter  int DEPTH       = 256,
    localparam int COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_push_valid,
    output logic                   o_push_ready,
    input  logic [      WIDTH-1:0] i_push_data,
    output logic                   o_pop_valid,
    input  logic                   i_pop_ready,
    output logic [      WIDTH-1:0] o_pop_data,
    output logic [COUNT_WIDTH-1:0] o_count
);

  brg_fifo_ram #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_push_valid),
      .o_push_ready(o_push_ready),
      .i_push_data (i_push_data),
      .o_pop_valid (o_pop_valid),
      .i_pop_ready (i_pop_ready),
      .o_pop_data  (o_pop_data),
      .o_count     (o_count)
  );

endmodule
