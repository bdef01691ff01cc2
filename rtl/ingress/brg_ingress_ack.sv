module brg_ingress_ack
  import brg_pkg::*;
  import brg_rx_pkg::*;
#(
    parameter int DEPTH = brg_pkg::INGRESS_FLITS - NUM_DATA_VCS * brg_pkg::INGRESS_VC_RESERVE
) (
    input  logic    i_clk,
    input  logic    i_rst_n,
    // ack flit stored at stage 2
    input  logic    i_push_valid,
    input  rx_ack_t i_push_rec,
    // ack flits for brg_e2e
    output logic    o_ack_valid,
    output ack_t    o_ack,
    input  logic    i_ack_ready,
    // credit of a record that left, in the cycle after it left
    output logic    o_ret_valid,
    output logic    o_ret_pool
);

  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int OUT_DEPTH = 3;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(DEPTH - 1);

  // write register
  logic push_r;
  rx_ack_t push_rec_r;

  // ram ring
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] wr_ptr_nxt;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [PTR_W-1:0] rd_ptr_nxt;
  logic [COUNT_W-1:0] ram_count_r;
  logic [COUNT_W-1:0] ram_count_nxt;
  logic read_r;
  logic read_nxt;
  logic read_pending_r;
  logic ram_write;
  logic ram_read;
  rx_ack_t ram_rd_data;

  // output queue
  logic bypass;
  logic out_push;
  logic out_push_ready;
  rx_ack_t out_push_rec;
  rx_ack_t out_rec;
  logic [OUT_COUNT_W-1:0] out_count;
  logic [OUT_COUNT_W:0] out_count_nxt;
  logic pop;

  // The record is registered before the ram, so that the macro's write enable,
  // address and data all leave flops. Every record is written, also one that
  // goes straight to the output queue.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      push_r <= 1'b0;
    end else begin
      push_r <= i_push_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_push_valid) begin
      push_rec_r <= i_push_rec;
    end
  end

  // enables held off in reset, where the registers are not yet defined
  assign ram_write = i_rst_n && push_r;
  assign ram_read  = i_rst_n && read_r;

  brg_ram_2p #(
      .DEPTH(DEPTH),
      .WIDTH($bits(rx_ack_t))
  ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (ram_write),
      .i_wr_addr(wr_ptr_r),
      .i_wr_data(push_rec_r),
      .i_rd_en  (ram_read),
      .i_rd_addr(rd_ptr_r),
      .o_rd_data(ram_rd_data)
  );

  // A record bypasses the ram only when nothing older is in the ram or on its
  // way out of it, so the output queue takes at most one record per cycle.
  assign bypass = push_r && (ram_count_r == '0) && !read_r && !read_pending_r && out_push_ready;
  assign out_push = read_pending_r || bypass;
  assign out_push_rec = read_pending_r ? ram_rd_data : push_rec_r;
  assign pop = o_ack_valid && i_ack_ready;

  always_comb begin
    wr_ptr_nxt = wr_ptr_r;
    rd_ptr_nxt = rd_ptr_r;
    if (push_r) begin
      wr_ptr_nxt = (wr_ptr_r == LAST_PTR) ? '0 : wr_ptr_r + 1'b1;
    end
    if (read_r || bypass) begin
      rd_ptr_nxt = (rd_ptr_r == LAST_PTR) ? '0 : rd_ptr_r + 1'b1;
    end
    ram_count_nxt = ram_count_r + COUNT_W'(push_r && !bypass) - COUNT_W'(read_r);
  end

  // The read enable is a register formed a cycle ahead. A read issued next
  // cycle lands in the output queue the cycle after, behind the read issued now.
  assign out_count_nxt = (OUT_COUNT_W + 1)'(out_count) + (OUT_COUNT_W + 1)'(out_push) -
      (OUT_COUNT_W + 1)'(pop);
  assign read_nxt = (ram_count_nxt != '0) &&
      (out_count_nxt + (OUT_COUNT_W + 1)'(read_r) < (OUT_COUNT_W + 1)'(OUT_DEPTH));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r       <= '0;
      rd_ptr_r       <= '0;
      ram_count_r    <= '0;
      read_r         <= 1'b0;
      read_pending_r <= 1'b0;
    end else begin
      wr_ptr_r       <= wr_ptr_nxt;
      rd_ptr_r       <= rd_ptr_nxt;
      ram_count_r    <= ram_count_nxt;
      read_r         <= read_nxt;
      read_pending_r <= read_r;
    end
  end

  brg_fifo #(
      .WIDTH($bits(rx_ack_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(out_push),
      .o_push_ready(out_push_ready),
      .i_push_data (out_push_rec),
      .o_pop_valid (o_ack_valid),
      .i_pop_ready (i_ack_ready),
      .o_pop_data  (out_rec),
      .o_count     (out_count)
  );

  // reserved bits of the flit are zero by the flit format and are not kept
  always_comb begin
    o_ack = '0;
    o_ack.dst_nid = out_rec.dst_nid;
    o_ack.src_nid = out_rec.src_nid;
    o_ack.count = out_rec.count;
    o_ack.pairs = out_rec.pairs;
  end

  // credit return, registered off the ready of brg_e2e
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ret_valid <= 1'b0;
    end else begin
      o_ret_valid <= pop;
    end
  end

  always_ff @(posedge i_clk) begin
    o_ret_pool <= out_rec.pool;
  end

  // assertions
  logic [31:0] held;
  logic [31:0] wr_ptr_expect;

  assign held = 32'(push_r) + 32'(ram_count_r) + 32'(read_pending_r) + 32'(out_count);
  assign wr_ptr_expect = (32'(rd_ptr_r) + 32'(ram_count_r) >= DEPTH) ?
      32'(rd_ptr_r) + 32'(ram_count_r) - DEPTH : 32'(rd_ptr_r) + 32'(ram_count_r);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) held <= DEPTH)
  else $error("brg_ingress_ack: %0d records above the depth %0d", held, DEPTH);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_r |-> ram_count_r != '0)
  else $error("brg_ingress_ack: ram read with no record in the ram");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_push |-> out_push_ready)
  else $error("brg_ingress_ack: output queue overrun");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(wr_ptr_r) == wr_ptr_expect)
  else
    $error(
        "brg_ingress_ack: pointers %0d and %0d against %0d records in the ram",
        wr_ptr_r,
        rd_ptr_r,
        ram_count_r
    );

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ram_count_r != '0 && out_count == '0 && !read_pending_r |-> read_r)
  else $error("brg_ingress_ack: record held in the ram while the output queue is empty");

endmodule
