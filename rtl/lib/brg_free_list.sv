module brg_free_list #(
    parameter  int DEPTH       = 16,
    localparam int IDX_WIDTH   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    output logic                   o_alloc_valid,
    output logic [  IDX_WIDTH-1:0] o_alloc_idx,
    input  logic                   i_alloc,
    input  logic                   i_free,
    input  logic [  IDX_WIDTH-1:0] i_free_idx,
    output logic [COUNT_WIDTH-1:0] o_free_count
);

  localparam logic [COUNT_WIDTH-1:0] FULL_COUNT = COUNT_WIDTH'(DEPTH);
  localparam int FLOP_LIMIT = 16;

  // fresh indices, handed out once each after reset in place of an initial sweep
  logic [COUNT_WIDTH-1:0] fresh_r;
  logic fresh_valid;

  // recycled indices
  logic recycled_push_ready;
  logic recycled_valid;
  logic recycled_pop;
  logic [IDX_WIDTH-1:0] recycled_idx;
  logic [COUNT_WIDTH-1:0] recycled_count;

  logic [COUNT_WIDTH-1:0] free_count_r;
  logic [COUNT_WIDTH-1:0] free_count_nxt;

  assign fresh_valid   = (fresh_r != FULL_COUNT);
  assign recycled_pop  = i_alloc && !fresh_valid;

  assign o_alloc_valid = fresh_valid || recycled_valid;
  assign o_alloc_idx   = fresh_valid ? IDX_WIDTH'(fresh_r) : recycled_idx;

  if (DEPTH <= FLOP_LIMIT) begin : g_flop_queue
    brg_fifo #(
        .WIDTH(IDX_WIDTH),
        .DEPTH(DEPTH)
    ) u_recycled (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_push_valid(i_free),
        .o_push_ready(recycled_push_ready),
        .i_push_data (i_free_idx),
        .o_pop_valid (recycled_valid),
        .i_pop_ready (recycled_pop),
        .o_pop_data  (recycled_idx),
        .o_count     (recycled_count)
    );
  end else begin : g_ram_queue
    brg_fifo_ram #(
        .WIDTH(IDX_WIDTH),
        .DEPTH(DEPTH)
    ) u_recycled (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_push_valid(i_free),
        .o_push_ready(recycled_push_ready),
        .i_push_data (i_free_idx),
        .o_pop_valid (recycled_valid),
        .i_pop_ready (recycled_pop),
        .o_pop_data  (recycled_idx),
        .o_count     (recycled_count)
    );
  end

  // free count
  always_comb begin
    free_count_nxt = free_count_r;
    if (i_free && !i_alloc) begin
      free_count_nxt = free_count_r + 1'b1;
    end else if (i_alloc && !i_free) begin
      free_count_nxt = free_count_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_r      <= '0;
      free_count_r <= FULL_COUNT;
    end else begin
      if (i_alloc && fresh_valid) begin
        fresh_r <= fresh_r + 1'b1;
      end
      free_count_r <= free_count_nxt;
    end
  end

  assign o_free_count = free_count_r;

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> o_alloc_valid)
  else $error("brg_free_list: alloc while empty");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_free |-> recycled_push_ready)
  else $error("brg_free_list: free while every index is free");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_free |-> 32'(i_free_idx) < DEPTH)
  else $error("brg_free_list: freed index %0d out of range", i_free_idx);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(free_count_r) == DEPTH - 32'(fresh_r) + 32'(recycled_count))
  else $error("brg_free_list: free count does not match the pool");

`ifndef SYNTHESIS
  // ownership bitmap
  logic [DEPTH-1:0] allocated_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      allocated_r <= '0;
    end else begin
      if (i_alloc) begin
        allocated_r[o_alloc_idx] <= 1'b1;
      end
      if (i_free) begin
        allocated_r[i_free_idx] <= 1'b0;
      end
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> !allocated_r[o_alloc_idx])
  else $error("brg_free_list: index %0d handed out while allocated", o_alloc_idx);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_free |-> allocated_r[i_free_idx])
  else $error("brg_free_list: index %0d freed while not allocated", i_free_idx);
`endif

endmodule
