module brg_fifo_ram #(
    parameter  int WIDTH       = 32,
    parameter  int DEPTH       = 256,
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
  localparam int OUT_DEPTH = 2;

  logic push;
  logic pop;
  logic [COUNT_WIDTH-1:0] count_r;
  logic [COUNT_WIDTH-1:0] count_nxt;

  // ram side
  logic [PTR_WIDTH-1:0] wr_ptr_r;
  logic [PTR_WIDTH-1:0] wr_ptr_nxt;
  logic [PTR_WIDTH-1:0] rd_ptr_r;
  logic [PTR_WIDTH-1:0] rd_ptr_nxt;
  logic [COUNT_WIDTH-1:0] ram_count_r;
  logic [COUNT_WIDTH-1:0] ram_count_nxt;
  logic ram_write;
  logic ram_read;
  logic read_pending_r;
  logic [WIDTH-1:0] ram_rd_data;

  // output stage
  logic [1:0] out_count_r;
  logic [1:0] out_count_nxt;
  logic [1:0] out_kept;
  logic [WIDTH-1:0] out_head_r;
  logic [WIDTH-1:0] out_head_nxt;
  logic [WIDTH-1:0] out_tail_r;
  logic [WIDTH-1:0] out_tail_nxt;
  logic bypass;
  logic out_fill;
  logic [WIDTH-1:0] out_fill_data;

  // handshakes
  assign o_push_ready = (count_r != FULL_COUNT);
  assign o_pop_valid = (out_count_r != '0);
  assign push = i_push_valid && o_push_ready;
  assign pop = o_pop_valid && i_pop_ready;

  // routing of a push
  // A push goes straight to the output stage, behind any ram data arriving in the
  // same cycle, when the ram holds nothing older and the stage has room. The ram is
  // written only when both output slots are taken, so a pop every cycle sees no bubble.
  assign out_kept = out_count_r - {1'b0, pop};
  assign bypass = push && (ram_count_r == '0) && (out_kept + {1'b0, read_pending_r} < 2'(OUT_DEPTH));
  assign ram_write = i_rst_n && push && !bypass;

  // ram read issue, only with a free output slot for its data next cycle; held off in
  // reset, where the pointers are not yet defined and the address may be out of range
  assign ram_read = i_rst_n && (ram_count_r != '0) &&
      (out_kept + {1'b0, read_pending_r} < 2'(OUT_DEPTH));

  always_comb begin
    wr_ptr_nxt = wr_ptr_r;
    rd_ptr_nxt = rd_ptr_r;
    ram_count_nxt = ram_count_r;
    if (ram_write) begin
      wr_ptr_nxt = (wr_ptr_r == LAST_PTR) ? '0 : wr_ptr_r + 1'b1;
    end
    if (ram_read) begin
      rd_ptr_nxt = (rd_ptr_r == LAST_PTR) ? '0 : rd_ptr_r + 1'b1;
    end
    if (ram_write && !ram_read) begin
      ram_count_nxt = ram_count_r + 1'b1;
    end else if (ram_read && !ram_write) begin
      ram_count_nxt = ram_count_r - 1'b1;
    end
  end

  brg_ram_2p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (ram_write),
      .i_wr_addr(wr_ptr_r),
      .i_wr_data(i_push_data),
      .i_rd_en  (ram_read),
      .i_rd_addr(rd_ptr_r),
      .o_rd_data(ram_rd_data)
  );

  // output stage fill, ram data ahead of a bypassed push
  assign out_fill = read_pending_r || bypass;
  assign out_fill_data = read_pending_r ? ram_rd_data : i_push_data;

  always_comb begin
    out_head_nxt  = pop ? out_tail_r : out_head_r;
    out_tail_nxt  = out_tail_r;
    out_count_nxt = out_kept + {1'b0, read_pending_r} + {1'b0, bypass};
    if (out_fill) begin
      if (out_kept == '0) begin
        out_head_nxt = out_fill_data;
      end else begin
        out_tail_nxt = out_fill_data;
      end
    end
    if (read_pending_r && bypass) begin
      out_tail_nxt = i_push_data;
    end
  end

  // total count
  always_comb begin
    count_nxt = count_r;
    if (push && !pop) begin
      count_nxt = count_r + 1'b1;
    end else if (pop && !push) begin
      count_nxt = count_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r       <= '0;
      rd_ptr_r       <= '0;
      ram_count_r    <= '0;
      read_pending_r <= 1'b0;
      out_count_r    <= '0;
      count_r        <= '0;
    end else begin
      wr_ptr_r       <= wr_ptr_nxt;
      rd_ptr_r       <= rd_ptr_nxt;
      ram_count_r    <= ram_count_nxt;
      read_pending_r <= ram_read;
      out_count_r    <= out_count_nxt;
      count_r        <= count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    out_head_r <= out_head_nxt;
    out_tail_r <= out_tail_nxt;
  end

  assign o_pop_data = out_head_r;
  assign o_count = count_r;

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= DEPTH)
  else $error("brg_fifo_ram: count %0d above depth", count_r);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pop_valid && !i_pop_ready |=> o_pop_valid && $stable(
      o_pop_data
  ))
  else $error("brg_fifo_ram: pop data changed while stalled");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(out_count_r) + 32'(read_pending_r) <= OUT_DEPTH)
  else $error("brg_fifo_ram: output stage overrun");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pop_valid == (count_r != '0))
  else $error("brg_fifo_ram: stored entries not visible at the output");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ram_count_r != '0 |-> 32'(out_count_r) + 32'(read_pending_r) == OUT_DEPTH)
  else $error("brg_fifo_ram: ram holds entries while the output stage has room");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(count_r) == 32'(ram_count_r) + 32'(read_pending_r) + 32'(out_count_r))
  else $error("brg_fifo_ram: count does not match the stored entries");

endmodule
