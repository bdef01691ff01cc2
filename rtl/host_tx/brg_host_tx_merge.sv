module brg_host_tx_merge
  import brg_pkg::*;
  import brg_host_tx_pkg::*;
#(
    parameter int DEPTH = MERGE_DEPTH
) (
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    // engine flits for this port
    input  logic  [NUM_STREAMS-1:0]                  i_valid,
    input  logic  [NUM_STREAMS-1:0][     FLIT_W-1:0] i_data,
    input  side_t [NUM_STREAMS-1:0]                  i_side,
    input  logic  [NUM_STREAMS-1:0]                  i_behind,
    // flits held back, seen by dispatch
    output logic  [MERGE_COUNT_W-1:0]                o_count,
    // egress write
    output logic                                     o_wr_valid,
    output logic  [     FLIT_W-1:0]                  o_wr_data,
    output side_t                                    o_wr_side
);

  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [MERGE_COUNT_W-1:0] COUNT_ONE = MERGE_COUNT_W'(1);

  logic [DEPTH-1:0][FLIT_W-1:0] data_r;
  side_t [DEPTH-1:0] side_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [PTR_W-1:0] wr_ptr_r;
  logic [MERGE_COUNT_W-1:0] count_r;
  logic [PTR_W-1:0] rd_ptr_nxt;
  logic [PTR_W-1:0] wr_ptr_nxt;
  logic [MERGE_COUNT_W-1:0] count_nxt;

  logic both;
  logic late_one;
  logic [STREAM_W-1:0] first;
  logic [STREAM_W-1:0] second;
  logic held;
  logic pass;
  logic store_first;
  logic store_second;
  logic [PTR_W-1:0] wr_ptr_inc;
  logic [PTR_W-1:0] second_ptr;
  logic [DEPTH-1:0] entry_wr;
  logic [DEPTH-1:0][STREAM_W-1:0] entry_source;

  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    return (32'(ptr) == DEPTH - 1) ? '0 : ptr + 1'b1;
  endfunction

  // Two flits of one cycle are the last flit of one packet and the header of
  // the next, or two headers of which the later decision is marked behind.
  assign both = i_valid[0] && i_valid[1];
  assign late_one = (i_side[1].head && !i_side[0].head) ||
      (i_side[1].head && i_side[0].head && i_behind[1]);
  assign first = (both ? !late_one : i_valid[1]) ? STREAM_W'(1) : STREAM_W'(0);
  assign second = ~first;

  // a lone flit passes straight to the egress while nothing is held
  assign held = count_r != '0;
  assign pass = !held && (i_valid != '0);
  assign store_first = held && (i_valid != '0);
  assign store_second = both;

  assign wr_ptr_inc = next_ptr(wr_ptr_r);
  assign second_ptr = store_first ? wr_ptr_inc : wr_ptr_r;

  // Each entry picks its engine from registers alone, so the read data passes
  // one select on its way into the queue.
  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      entry_wr[e] = (store_first && wr_ptr_r == PTR_W'(e)) ||
          (store_second && second_ptr == PTR_W'(e));
      entry_source[e] = (store_first && wr_ptr_r == PTR_W'(e)) ? first : second;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < DEPTH; e++) begin
      if (entry_wr[e]) begin
        data_r[e] <= i_data[entry_source[e]];
        side_r[e] <= i_side[entry_source[e]];
      end
    end
  end

  always_comb begin
    rd_ptr_nxt = held ? next_ptr(rd_ptr_r) : rd_ptr_r;
    wr_ptr_nxt = wr_ptr_r;
    count_nxt  = count_r - MERGE_COUNT_W'(held);
    if (store_first) begin
      wr_ptr_nxt = next_ptr(wr_ptr_nxt);
      count_nxt  = count_nxt + COUNT_ONE;
    end
    if (store_second) begin
      wr_ptr_nxt = next_ptr(wr_ptr_nxt);
      count_nxt  = count_nxt + COUNT_ONE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_ptr_r <= '0;
      wr_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      rd_ptr_r <= rd_ptr_nxt;
      wr_ptr_r <= wr_ptr_nxt;
      count_r  <= count_nxt;
    end
  end

  assign o_count    = count_r;
  assign o_wr_valid = held || pass;
  assign o_wr_data  = held ? data_r[rd_ptr_r] : i_data[first];
  assign o_wr_side  = held ? side_r[rd_ptr_r] : i_side[first];

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(count_r) + 32'(i_valid[0]) + 32'(i_valid[1]) <= DEPTH + 1)
  else $error("brg_host_tx_merge: flits over the depth of %0d", DEPTH);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      both |-> (i_side[0].head != i_side[1].head) ||
      (i_side[0].head && i_behind[0] != i_behind[1]))
  else $error("brg_host_tx_merge: two flits of one cycle without an order");

`ifndef SYNTHESIS
  // packets whole
  // Every flit written to the egress continues the packet of its engine, so
  // no packet is split by a flit of the other engine or loses its tail.
  logic [DEPTH-1:0][STREAM_W-1:0] source_r;
  logic [STREAM_W-1:0] out_source;
  logic open_r;
  logic [STREAM_W-1:0] open_source_r;
  logic [VC_W-1:0] open_vc_r;

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < DEPTH; e++) begin
      if (entry_wr[e]) begin
        source_r[e] <= entry_source[e];
      end
    end
  end

  assign out_source = held ? source_r[rd_ptr_r] : first;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= 1'b0;
    end else if (o_wr_valid) begin
      open_r <= !o_wr_side.tail;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_wr_valid && o_wr_side.head) begin
      open_source_r <= out_source;
      open_vc_r     <= o_wr_side.vc;
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_valid |-> o_wr_side.head == !open_r)
  else $error("brg_host_tx_merge: packet cut on the port");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_valid && open_r |-> out_source == open_source_r && o_wr_side.vc == open_vc_r)
  else $error("brg_host_tx_merge: flit of another engine or VC inside a packet");

  // flits kept
  logic [31:0] seen_r;
  logic [31:0] sent_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_r <= '0;
      sent_r <= '0;
    end else begin
      seen_r <= seen_r + 32'(i_valid[0]) + 32'(i_valid[1]);
      sent_r <= sent_r + 32'(o_wr_valid);
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) seen_r - sent_r == 32'(count_r))
  else $error("brg_host_tx_merge: flits lost or made up");
`endif

endmodule
