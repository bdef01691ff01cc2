module brg_host_tx_events
  import brg_pkg::*;
  import brg_host_tx_pkg::*;
#(
    parameter int DEPTH = 4
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    // front end of each stream
    input  logic [NUM_STREAMS-1:0] i_front_valid,
    input  evt_t [NUM_STREAMS-1:0] i_front_evt,
    output logic [NUM_STREAMS-1:0] o_front_ready,
    // dispatch drops
    input  logic                   i_disp_valid,
    input  logic [   STREAM_W-1:0] i_disp_stream,
    input  evt_t                   i_disp_evt,
    output logic                   o_disp_ready,
    // event stream
    output logic                   o_evt_valid,
    output evt_t                   o_evt,
    input  logic                   i_evt_ready
);

  localparam int NUM_SOURCES = NUM_STREAMS + 1;
  localparam int SOURCE_W = $clog2(NUM_SOURCES);
  localparam int COUNT_W = $clog2(DEPTH + 1);

  logic [NUM_STREAMS-1:0] front_held_r;
  logic disp_held_r;
  logic disp_first_r;
  logic disp_held;
  logic front_held;
  logic disp_first;
  logic [NUM_SOURCES-1:0] req;
  logic [NUM_SOURCES-1:0] grant;
  logic [SOURCE_W-1:0] grant_idx;
  logic any;
  logic push_ready;
  logic take;
  evt_t push_evt;
  // occupancy is not needed, the sources stall on push ready
  /* verilator lint_off UNUSEDSIGNAL */
  logic [COUNT_W-1:0] count;
  /* verilator lint_on UNUSEDSIGNAL */

  // a stream's front-end and drop events leave in the order they were raised
  assign disp_held  = i_disp_valid && disp_held_r;
  assign front_held = i_front_valid[i_disp_stream] && front_held_r[i_disp_stream];
  assign disp_first = disp_held && (!front_held || disp_first_r);

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      req[s] = i_front_valid[s] && !(i_disp_valid && i_disp_stream == STREAM_W'(s) && disp_first);
    end
    req[NUM_STREAMS] = i_disp_valid && !(i_front_valid[i_disp_stream] && !disp_first);
  end

  brg_rr_arb #(
      .N(NUM_SOURCES)
  ) u_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (req),
      .i_take     (take),
      .o_grant    (grant),
      .o_grant_idx(grant_idx),
      .o_valid    (any)
  );

  assign take = any && push_ready;
  assign o_front_ready = grant[NUM_STREAMS-1:0] & {NUM_STREAMS{push_ready}};
  assign o_disp_ready = grant[NUM_STREAMS] && push_ready;
  assign push_evt = (32'(grant_idx) == NUM_STREAMS) ? i_disp_evt :
      i_front_evt[grant_idx[STREAM_W-1:0]];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      front_held_r <= '0;
      disp_held_r  <= 1'b0;
      disp_first_r <= 1'b0;
    end else begin
      front_held_r <= i_front_valid & ~o_front_ready;
      disp_held_r  <= i_disp_valid && !o_disp_ready;
      disp_first_r <= disp_first;
    end
  end

  brg_fifo #(
      .WIDTH(EVT_W),
      .DEPTH(DEPTH)
  ) u_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(take),
      .o_push_ready(push_ready),
      .i_push_data (push_evt),
      .o_pop_valid (o_evt_valid),
      .i_pop_ready (i_evt_ready),
      .o_pop_data  (o_evt),
      .o_count     (count)
  );

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant))
  else $error("brg_host_tx_events: grant not one-hot");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_evt_valid && !i_evt_ready |=> o_evt_valid && $stable(
      o_evt
  ))
  else $error("brg_host_tx_events: event changed while stalled");

endmodule
