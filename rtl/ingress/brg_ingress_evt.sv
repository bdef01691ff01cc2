module brg_ingress_evt
  import brg_pkg::*;
  import brg_rx_pkg::*;
#(
    parameter logic [PORT_W-1:0] PORT = '0
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    // error of the stage 2 flit
    input  logic                  i_flit_evt,
    input  err_code_e             i_flit_code,
    input  logic      [NID_W-1:0] i_flit_src_nid,
    input  logic      [ VC_W-1:0] i_flit_vc,
    // synthetic tail appended
    input  logic                  i_close_fire,
    input  logic      [DVC_W-1:0] i_close_vc,
    // events
    output logic                  o_evt_valid,
    output evt_t                  o_evt,
    input  logic                  i_evt_ready,
    // one pulse per event lost to a full queue
    output logic                  o_lost
);

  localparam int EVT_DEPTH = 4;
  localparam int LOST_W = 2;
  localparam int EXTRA_W = 3;
  localparam logic [EXTRA_W-1:0] EXTRA_MAX = '1;

  logic [NUM_DATA_VCS-1:0] close_evt_r;
  logic [NUM_DATA_VCS-1:0] close_evt_nxt;
  logic [NUM_DATA_VCS-1:0][EXTRA_W-1:0] close_extra_r;
  logic [NUM_DATA_VCS-1:0][EXTRA_W-1:0] close_extra_nxt;
  logic [DVC_W-1:0] close_evt_vc;
  logic evt_push;
  logic evt_push_ready;
  evt_t evt_data;
  evt_error_t evt_body;
  // occupancy is not needed, the queue is read through its push ready
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(EVT_DEPTH+1)-1:0] evt_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // lost events
  logic flit_lost;
  logic close_lost;
  logic [LOST_W-1:0] lost_backlog_r;
  logic [LOST_W-1:0] lost_backlog_nxt;

  // events: the flit's own error first, synthetic tails when the queue is free
  always_comb begin
    close_evt_vc = '0;
    for (int v = NUM_DATA_VCS - 1; v >= 0; v--) begin
      if (close_evt_r[v]) begin
        close_evt_vc = DVC_W'(v);
      end
    end
  end

  always_comb begin
    evt_body = '0;
    evt_body.source = 4'(PORT);
    if (i_flit_evt) begin
      evt_body.code   = i_flit_code;
      evt_body.detail = {10'b0, i_flit_src_nid, i_flit_vc};
    end else begin
      evt_body.code   = ERR_FRAMING;
      evt_body.detail = 32'(close_evt_vc);
    end
    evt_data = '{kind: EVT_ERROR, body: evt_body};
  end

  assign evt_push = (i_flit_evt || (close_evt_r != '0)) && evt_push_ready;

  // A close event waits for a cycle without a flit event. A VC holds one in
  // its waiting bit and up to seven more in its extra count; take before add.
  always_comb begin
    close_evt_nxt = close_evt_r;
    close_extra_nxt = close_extra_r;
    close_lost = 1'b0;
    if (evt_push && !i_flit_evt) begin
      if (close_extra_r[close_evt_vc] != '0) begin
        close_extra_nxt[close_evt_vc] = close_extra_r[close_evt_vc] - 1'b1;
      end else begin
        close_evt_nxt[close_evt_vc] = 1'b0;
      end
    end
    if (i_close_fire) begin
      if (!close_evt_nxt[i_close_vc]) begin
        close_evt_nxt[i_close_vc] = 1'b1;
      end else if (close_extra_nxt[i_close_vc] != EXTRA_MAX) begin
        close_extra_nxt[i_close_vc] = close_extra_nxt[i_close_vc] + 1'b1;
      end else begin
        close_lost = 1'b1;
      end
    end
  end

  brg_fifo #(
      .WIDTH($bits(evt_t)),
      .DEPTH(EVT_DEPTH)
  ) u_evt (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(evt_push),
      .o_push_ready(evt_push_ready),
      .i_push_data (evt_data),
      .o_pop_valid (o_evt_valid),
      .i_pop_ready (i_evt_ready),
      .o_pop_data  (o_evt),
      .o_count     (evt_count)
  );

  // A flit event is lost when the queue is full, a close event when eight of
  // its VC wait. Two can be lost in one cycle, so a backlog holds the second pulse.
  assign flit_lost = i_flit_evt && !evt_push_ready;

  always_comb begin
    lost_backlog_nxt = lost_backlog_r + LOST_W'(flit_lost) + LOST_W'(close_lost);
    if (lost_backlog_nxt != '0) begin
      lost_backlog_nxt = lost_backlog_nxt - 1'b1;
    end
  end

  assign o_lost = flit_lost || close_lost || (lost_backlog_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      close_evt_r <= '0;
      close_extra_r <= '0;
      lost_backlog_r <= '0;
    end else begin
      close_evt_r <= close_evt_nxt;
      close_extra_r <= close_extra_nxt;
      lost_backlog_r <= lost_backlog_nxt;
    end
  end

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(lost_backlog_r) + 32'(flit_lost) + 32'(close_lost) < (1 << LOST_W))
  else $error("brg_ingress_evt: lost event backlog overflow");

endmodule
