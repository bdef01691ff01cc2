module brg_fifo #(
    parameter  int WIDTH       = 32,
    parameter  int DEPTH       = 4,
    localparam int PTR_WIDTH   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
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

  localparam logic [PTR_WIDTH-1:0] LAST_PTR = PTR_WIDTH'(DEPTH - 1);
  localparam logic [COUNT_WIDTH-1:0] FULL_COUNT = COUNT_WIDTH'(DEPTH);

  // packed storage so that synthesis keeps it as flops rather than a memory
  logic [DEPTH-1:0][WIDTH-1:0] data_r;
  logic [PTR_WIDTH-1:0] wr_ptr_r;
  logic [PTR_WIDTH-1:0] wr_ptr_nxt;
  logic [PTR_WIDTH-1:0] rd_ptr_r;
  logic [PTR_WIDTH-1:0] rd_ptr_nxt;
  logic [COUNT_WIDTH-1:0] count_r;
  logic [COUNT_WIDTH-1:0] count_nxt;
  logic push;
  logic pop;

  // handshakes
  assign o_push_ready = (count_r != FULL_COUNT);
  assign o_pop_valid = (count_r != '0);
  assign push = i_push_valid && o_push_ready;
  assign pop = o_pop_valid && i_pop_ready;

  // pointers and count
  always_comb begin
    wr_ptr_nxt = wr_ptr_r;
    rd_ptr_nxt = rd_ptr_r;
    count_nxt  = count_r;
    if (push) begin
      wr_ptr_nxt = (wr_ptr_r == LAST_PTR) ? '0 : wr_ptr_r + 1'b1;
    end
    if (pop) begin
      rd_ptr_nxt = (rd_ptr_r == LAST_PTR) ? '0 : rd_ptr_r + 1'b1;
    end
    if (push && !pop) begin
      count_nxt = count_r + 1'b1;
    end else if (pop && !push) begin
      count_nxt = count_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      wr_ptr_r <= wr_ptr_nxt;
      rd_ptr_r <= rd_ptr_nxt;
      count_r  <= count_nxt;
    end
  end

  // storage
  always_ff @(posedge i_clk) begin
    if (push) begin
      data_r[wr_ptr_r] <= i_push_data;
    end
  end

  assign o_pop_data = data_r[rd_ptr_r];
  assign o_count = count_r;

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= DEPTH)
  else $error("brg_fifo: count %0d above depth", count_r);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pop_valid && !i_pop_ready |=> o_pop_valid && $stable(
      o_pop_data
  ))
  else $error("brg_fifo: pop data changed while stalled");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(wr_ptr_r) < DEPTH && 32'(rd_ptr_r) < DEPTH)
  else $error("brg_fifo: pointer out of range");

endmodule
