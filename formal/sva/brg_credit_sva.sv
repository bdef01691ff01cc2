module brg_credit_sva
  import brg_pkg::*;
  import brg_rx_pkg::*;
#(
    parameter int BUF_FLITS  = brg_pkg::INGRESS_FLITS,
    parameter int VC_RESERVE = brg_pkg::INGRESS_VC_RESERVE
) (
    input logic                                         i_clk,
    input logic                                         i_rst_n,
    input logic                                         i_run,
    input logic                                         i_link_up,
    input logic                                         i_rx_valid,
    input side_t                                        i_rx_side,
    input logic                                         o_rx_ctrl_valid,
    input ctrl_t                                        o_rx_ctrl,
    input ctrl_t                                        o_cr,
    input logic                                         i_cr_sent,
    input logic                                         o_ack_valid,
    input logic     [NUM_DATA_VCS-1:0][NUM_STREAMS-1:0] o_ej_q_valid,
    input ing_cnt_t                                     o_cnt
);

  localparam int NUM_POOLS = NUM_VCS + 1;
  localparam int SHARED_POOL = NUM_VCS;
  localparam int COUNT_W = CREDIT_W + 3;
  localparam int QUIET_CYCLES = 6;
  localparam int QUIET_W = $clog2(QUIET_CYCLES + 1);

  typedef logic signed [COUNT_W-1:0] count_t;

  // Credit view of the sender rebuilt at the ports: set from the INIT whose
  // INIT_ACK is taken, less every data flit that arrives after it, plus every
  // return sent. An overrun means the sender broke the credit rule, so the
  // view is dropped until the next INIT.
  logic                    link_now;
  logic                    init_sent_r;
  logic   [INIT_SEQ_W-1:0] init_sent_seq_r;
  logic                    init_match;
  logic                    view_valid_r;
  count_t [ NUM_POOLS-1:0] view_r;
  count_t [ NUM_POOLS-1:0] arrive;
  count_t [ NUM_POOLS-1:0] returned;
  count_t [ NUM_POOLS-1:0] advertised;
  count_t [ NUM_POOLS-1:0] pending;
  count_t [ NUM_POOLS-1:0] pool_cap;
  logic   [   QUIET_W-1:0] since_rx_r;
  logic   [   QUIET_W-1:0] since_busy_r;
  logic                    view_on;
  logic                    quiet;

  assign link_now = i_run && i_link_up;
  assign init_match = o_rx_ctrl_valid && o_rx_ctrl.init_ack && o_cr.init && init_sent_r &&
      o_rx_ctrl.init_ack_seq == o_cr.init_seq && init_sent_seq_r == o_cr.init_seq;

  always_comb begin
    for (int p = 0; p < NUM_POOLS; p++) begin
      pool_cap[p] = (p == SHARED_POOL) ? count_t'(BUF_FLITS - NUM_VCS * VC_RESERVE) :
          count_t'(VC_RESERVE);
      arrive[p] = '0;
      returned[p] = '0;
      advertised[p] = (p == SHARED_POOL) ? count_t'(o_cr.ret_shared) : count_t'(o_cr.ret_rsv[p]);
      pending[p] = o_cr.init ? '0 : advertised[p];
    end
    if (i_rx_valid && !i_rx_side.ctrl && link_now && i_rx_side.vc <= VC_ACK) begin
      arrive[i_rx_side.pool?SHARED_POOL : 32'(i_rx_side.vc)] = count_t'(1);
    end
    if (i_cr_sent && !o_cr.init) begin
      returned = pending;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_sent_r  <= 1'b0;
      view_valid_r <= 1'b0;
      since_rx_r   <= '0;
      since_busy_r <= '0;
    end else begin
      if (!link_now) begin
        init_sent_r <= 1'b0;
      end else if (i_cr_sent && o_cr.init) begin
        init_sent_r     <= 1'b1;
        init_sent_seq_r <= o_cr.init_seq;
      end
      if (init_match) begin
        view_valid_r <= 1'b1;
        for (int p = 0; p < NUM_POOLS; p++) begin
          view_r[p] <= advertised[p] - arrive[p];
        end
      end else begin
        if (o_cr.init || o_cnt.overrun) begin
          view_valid_r <= 1'b0;
        end
        for (int p = 0; p < NUM_POOLS; p++) begin
          view_r[p] <= view_r[p] - arrive[p] + returned[p];
        end
      end
      if (i_rx_valid && !i_rx_side.ctrl) begin
        since_rx_r <= '0;
      end else if (32'(since_rx_r) < QUIET_CYCLES) begin
        since_rx_r <= since_rx_r + 1'b1;
      end
      if (o_ej_q_valid != '0 || o_ack_valid) begin
        since_busy_r <= '0;
      end else if (32'(since_busy_r) < QUIET_CYCLES) begin
        since_busy_r <= since_busy_r + 1'b1;
      end
    end
  end

  assign view_on = view_valid_r && !o_cr.init && !o_cnt.overrun;
  assign quiet   = 32'(since_rx_r) == QUIET_CYCLES && 32'(since_busy_r) == QUIET_CYCLES;

  for (genvar p = 0; p < NUM_POOLS; p++) begin : g_pool
    count_t pool_view;
    count_t pool_pending;
    count_t pool_advertised;

    assign pool_view = view_r[p];
    assign pool_pending = pending[p];
    assign pool_advertised = advertised[p];

    a_init_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_cr.init |-> advertised[p] <= pool_cap[p])
    else $error("brg_credit_sva: pool %0d INIT advertises %0d credits", p, 32'(pool_advertised));

    a_credit_created :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        view_on |-> view_r[p] + pending[p] <= pool_cap[p])
    else
      $error(
          "brg_credit_sva: pool %0d sender view %0d and pending returns %0d exceed the pool",
          p,
          32'(pool_view),
          32'(pool_pending)
      );

    a_credit_lost :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        view_on && quiet |-> view_r[p] + pending[p] == pool_cap[p])
    else
      $error(
          "brg_credit_sva: pool %0d idle with sender view %0d and pending returns %0d",
          p,
          32'(pool_view),
          32'(pool_pending)
      );
  end

endmodule

bind brg_ingress brg_credit_sva #(
    .BUF_FLITS (BUF_FLITS),
    .VC_RESERVE(VC_RESERVE)
) u_credit_sva (.*);
