module brg_ingress_mreq
  import brg_pkg::*;
#(
    parameter  int DEPTH   = brg_pkg::INGRESS_FLITS,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    // match request of stage 2
    input  logic                i_push_valid,
    output logic                o_push_ready,
    input  mreq_t               i_push_req,
    // match requests for brg_mctl
    output logic                o_pop_valid,
    input  logic                i_pop_ready,
    output mreq_t               o_pop_req,
    output logic  [COUNT_W-1:0] o_count
);

  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int OUT_DEPTH = 2;
  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);

  logic push;
  logic pop;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;

  // write register
  logic wr_r;
  mreq_t wr_req_r;

  // ram side
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] wr_ptr_nxt;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [PTR_W-1:0] rd_ptr_nxt;
  logic [COUNT_W-1:0] ram_count_r;
  logic [COUNT_W-1:0] ram_count_nxt;
  logic ram_write;
  logic ram_read;
  logic read_pending_r;
  mreq_t ram_rd_req;

  // output stage
  logic [1:0] out_count_r;
  logic [1:0] out_count_nxt;
  logic [1:0] out_kept;
  mreq_t out_head_r;
  mreq_t out_head_nxt;
  mreq_t out_tail_r;
  mreq_t out_tail_nxt;
  logic bypass;
  logic out_fill;
  mreq_t out_fill_req;

  // handshakes
  assign o_push_ready = (count_r != FULL_COUNT);
  assign o_pop_valid = (out_count_r != '0);
  assign push = i_push_valid && o_push_ready;
  assign pop = o_pop_valid && i_pop_ready;

  // A push goes straight to the output stage when nothing older is in the
  // write register or the ram and the stage has room. Otherwise it is
  // registered and written into the ram in the next cycle, so that the
  // macro's write enable, address and data leave flops.
  assign out_kept = out_count_r - {1'b0, pop};
  assign bypass = push && !wr_r && (ram_count_r == '0) &&
      (out_kept + {1'b0, read_pending_r} < 2'(OUT_DEPTH));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_r <= 1'b0;
    end else begin
      wr_r <= push && !bypass;
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      wr_req_r <= i_push_req;
    end
  end

  // A request is counted in the ram once written, so no read meets its write.
  // The enables are held off in reset, where the pointers are not yet defined.
  assign ram_write = i_rst_n && wr_r;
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
      .WIDTH($bits(mreq_t))
  ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (ram_write),
      .i_wr_addr(wr_ptr_r),
      .i_wr_data(wr_req_r),
      .i_rd_en  (ram_read),
      .i_rd_addr(rd_ptr_r),
      .o_rd_data(ram_rd_req)
  );

  // output stage fill, ram data ahead of a bypassed push
  assign out_fill = read_pending_r || bypass;
  assign out_fill_req = read_pending_r ? ram_rd_req : i_push_req;

  always_comb begin
    out_head_nxt  = pop ? out_tail_r : out_head_r;
    out_tail_nxt  = out_tail_r;
    out_count_nxt = out_kept + {1'b0, read_pending_r} + {1'b0, bypass};
    if (out_fill) begin
      if (out_kept == '0) begin
        out_head_nxt = out_fill_req;
      end else begin
        out_tail_nxt = out_fill_req;
      end
    end
    if (read_pending_r && bypass) begin
      out_tail_nxt = i_push_req;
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

  assign o_pop_req = out_head_r;
  assign o_count   = count_r;

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= DEPTH)
  else $error("brg_ingress_mreq: count %0d above depth", count_r);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pop_valid && !i_pop_ready |=> o_pop_valid && $stable(
      o_pop_req
  ))
  else $error("brg_ingress_mreq: request changed while stalled");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(out_count_r) + 32'(read_pending_r) <= OUT_DEPTH)
  else $error("brg_ingress_mreq: output stage overrun");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(count_r) == 32'(wr_r) + 32'(ram_count_r) + 32'(read_pending_r) + 32'(out_count_r))
  else $error("brg_ingress_mreq: count does not match the stored requests");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ram_count_r != '0 && 32'(out_count_r) + 32'(read_pending_r) < OUT_DEPTH |-> ram_read)
  else $error("brg_ingress_mreq: ram holds requests while the output stage has room");

endmodule
