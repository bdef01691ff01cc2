module brg_ingress_slots #(
    parameter  int DEPTH     = brg_pkg::INGRESS_FLITS,
    parameter  int NUM_FREES = brg_pkg::NUM_STREAMS,
    localparam int IDX_W     = $clog2(DEPTH),
    localparam int COUNT_W   = $clog2(DEPTH + 1)
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    output logic                            o_alloc_valid,
    output logic [    IDX_W-1:0]            o_alloc_idx,
    input  logic                            i_alloc,
    input  logic [NUM_FREES-1:0]            i_free,
    input  logic [NUM_FREES-1:0][IDX_W-1:0] i_free_idx,
    output logic [  COUNT_W-1:0]            o_free_count
);

  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);
  localparam int FREE_SUM_W = $clog2(NUM_FREES + 1);
  localparam int SEL_W = (NUM_FREES > 1) ? $clog2(NUM_FREES) : 1;

  // fresh indices, handed out once each after reset in place of an initial sweep
  logic [COUNT_W-1:0] fresh_r;
  logic fresh_valid;

  // recycled indices, one queue per free input
  logic [NUM_FREES-1:0] recycled_push_ready;
  logic [NUM_FREES-1:0] recycled_valid;
  logic [NUM_FREES-1:0] recycled_pop;
  logic [NUM_FREES-1:0][IDX_W-1:0] recycled_idx;
  logic [NUM_FREES-1:0][COUNT_W-1:0] recycled_count;
  logic [SEL_W-1:0] pop_sel;

  logic [COUNT_W-1:0] free_count_r;
  logic [FREE_SUM_W-1:0] free_sum;

  // allocation: fresh first, then the lowest recycled queue with an index
  assign fresh_valid = (fresh_r != FULL_COUNT);

  always_comb begin
    pop_sel = '0;
    for (int f = NUM_FREES - 1; f >= 0; f--) begin
      if (recycled_valid[f]) begin
        pop_sel = SEL_W'(f);
      end
    end
  end

  always_comb begin
    recycled_pop = '0;
    recycled_pop[pop_sel] = i_alloc && !fresh_valid;
  end

  assign o_alloc_valid = fresh_valid || (recycled_valid != '0);
  assign o_alloc_idx   = fresh_valid ? IDX_W'(fresh_r) : recycled_idx[pop_sel];

  for (genvar f = 0; f < NUM_FREES; f++) begin : g_recycled
    brg_fifo_ram #(
        .WIDTH(IDX_W),
        .DEPTH(DEPTH)
    ) u_recycled (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_push_valid(i_free[f]),
        .o_push_ready(recycled_push_ready[f]),
        .i_push_data (i_free_idx[f]),
        .o_pop_valid (recycled_valid[f]),
        .i_pop_ready (recycled_pop[f]),
        .o_pop_data  (recycled_idx[f]),
        .o_count     (recycled_count[f])
    );
  end

  // free count
  always_comb begin
    free_sum = '0;
    for (int f = 0; f < NUM_FREES; f++) begin
      free_sum = free_sum + FREE_SUM_W'(i_free[f]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_r <= '0;
      free_count_r <= FULL_COUNT;
    end else begin
      if (i_alloc && fresh_valid) begin
        fresh_r <= fresh_r + 1'b1;
      end
      free_count_r <= free_count_r + COUNT_W'(free_sum) - COUNT_W'(i_alloc);
    end
  end

  assign o_free_count = free_count_r;

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> o_alloc_valid)
  else $error("brg_ingress_slots: alloc while empty");

  for (genvar f = 0; f < NUM_FREES; f++) begin : g_free_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_free[f] |-> recycled_push_ready[f])
    else $error("brg_ingress_slots: free %0d while its queue is full", f);
  end

`ifndef SYNTHESIS
  // ownership bitmap
  logic [DEPTH-1:0] allocated_r;
  logic [31:0] recycled_total;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      allocated_r <= '0;
    end else begin
      if (i_alloc) begin
        allocated_r[o_alloc_idx] <= 1'b1;
      end
      for (int f = 0; f < NUM_FREES; f++) begin
        if (i_free[f]) begin
          allocated_r[i_free_idx[f]] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    recycled_total = '0;
    for (int f = 0; f < NUM_FREES; f++) begin
      recycled_total += 32'(recycled_count[f]);
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> !allocated_r[o_alloc_idx])
  else $error("brg_ingress_slots: index %0d handed out while allocated", o_alloc_idx);

  for (genvar f = 0; f < NUM_FREES; f++) begin : g_owner_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_free[f] |-> allocated_r[i_free_idx[f]])
    else $error("brg_ingress_slots: index %0d freed while not allocated", i_free_idx[f]);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_free[0] && i_free[NUM_FREES-1] && (NUM_FREES > 1) &&
        (i_free_idx[0] == i_free_idx[NUM_FREES-1])))
  else $error("brg_ingress_slots: one index freed twice in a cycle");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(free_count_r) == DEPTH - 32'(fresh_r) + recycled_total)
  else $error("brg_ingress_slots: free count does not match the pool");
`endif

endmodule
