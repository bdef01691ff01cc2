module brg_ingress_link
  import brg_pkg::*;
  import brg_rx_pkg::*;
#(
    parameter int BUF_FLITS  = brg_pkg::INGRESS_FLITS,
    parameter int VC_RESERVE = brg_pkg::INGRESS_VC_RESERVE
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_link_now,
    // control flits at stage 1, link events at stage 2
    input  logic                              i_rx_ctrl_valid,
    // only the INIT fields of the control flit are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctrl_t                             i_rx_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                              i_s2_fall,
    input  logic                              i_s2_rise,
    input  logic                              i_restart_take,
    // own egress
    output logic                              o_cr_due,
    output ctrl_t                             o_cr,
    input  logic                              i_cr_sent,
    // INIT state for the rest of the port
    output logic                              o_init_wait,
    output logic                              o_init_seen,
    // credit check of the stage 2 flit
    input  logic  [       VC_W-1:0]           i_s2_vc,
    input  logic                              i_s2_pool,
    output logic                              o_over,
    // stored and dropped flits, flits read out of the buffer
    input  logic                              i_wr,
    input  logic                              i_drop_ret,
    input  logic  [NUM_STREAMS-1:0]           i_ret_valid,
    input  logic  [NUM_STREAMS-1:0][VC_W-1:0] i_ret_vc,
    input  logic  [NUM_STREAMS-1:0]           i_ret_pool,
    input  logic                              i_ack_ret_valid,
    input  logic                              i_ack_ret_pool
);

  localparam int SHARED_FLITS = BUF_FLITS - NUM_VCS * VC_RESERVE;
  localparam int NUM_POOLS = NUM_VCS + 1;
  localparam int SHARED_POOL = NUM_VCS;
  localparam int POOL_IDX_W = $clog2(NUM_POOLS);
  localparam int INIT_TIMER_W = $clog2(INIT_REPEAT_CYCLES);
  localparam int AGE_W = $clog2(CREDIT_RETURN_CYCLES);
  localparam int RET_TOTAL_W = CREDIT_W + 2;
  localparam logic [INIT_TIMER_W-1:0] INIT_TIMER_LAST = INIT_TIMER_W'(INIT_REPEAT_CYCLES - 2);
  localparam logic [AGE_W-1:0] AGE_LAST = AGE_W'(CREDIT_RETURN_CYCLES - 1);

  // credits
  logic [NUM_POOLS-1:0][CREDIT_W-1:0] occ_r;
  logic [NUM_POOLS-1:0][CREDIT_W-1:0] occ_nxt;
  logic [NUM_POOLS-1:0][CREDIT_W-1:0] ret_r;
  logic [NUM_POOLS-1:0][CREDIT_W-1:0] ret_nxt;
  logic [NUM_POOLS-1:0][CREDIT_W-1:0] pool_cap;
  logic [NUM_POOLS-1:0] over_r;
  logic [NUM_POOLS-1:0] over_nxt;
  logic [RET_TOTAL_W-1:0] ret_total_r;
  logic [RET_TOTAL_W-1:0] ret_total_nxt;
  logic [RET_TOTAL_W-1:0] ret_new_total;
  logic [AGE_W-1:0] age_r;
  logic [AGE_W-1:0] age_nxt;
  logic [POOL_IDX_W-1:0] pool_idx;
  logic [NUM_STREAMS-1:0][POOL_IDX_W-1:0] ret_pool_idx;
  logic [POOL_IDX_W-1:0] ack_ret_pool_idx;
  logic cr_flush;
  logic ret_due;

  // INIT handshake
  logic init_wait_r;
  logic init_due_r;
  logic init_sent_r;
  logic [INIT_SEQ_W-1:0] init_seq_r;
  logic [INIT_SEQ_W-1:0] init_seq_nxt;
  logic [INIT_TIMER_W-1:0] init_timer_r;
  logic init_start;
  logic init_ack_match;
  logic init_send;
  logic rx_init;
  logic echo_arm_r;
  logic echo_due_r;
  logic confirm_due_r;
  logic [1:0] wait_seen_r;
  logic [1:0] link_seen_r;
  logic link_steady;

  // pools
  always_comb begin
    for (int p = 0; p < NUM_POOLS; p++) begin
      pool_cap[p] = (p == SHARED_POOL) ? CREDIT_W'(SHARED_FLITS) : CREDIT_W'(VC_RESERVE);
    end
  end

  assign pool_idx = i_s2_pool ? POOL_IDX_W'(SHARED_POOL) : POOL_IDX_W'(i_s2_vc);
  assign o_over = over_r[pool_idx];

  // INIT handshake
  // sequence 0 after reset and link-up, 1 to 15 in rotation for a restart
  assign init_start = i_s2_rise || i_restart_take;
  assign init_seq_nxt = i_s2_rise ? '0 : ((init_seq_r == '1) ? INIT_SEQ_W'(1) : init_seq_r + 1'b1);
  assign init_ack_match = i_rx_ctrl_valid && i_rx_ctrl.init_ack &&
      (i_rx_ctrl.init_ack_seq == init_seq_r) && init_sent_r && init_wait_r;
  assign init_send = i_cr_sent && init_wait_r;
  assign rx_init = i_rx_ctrl_valid && i_rx_ctrl.init;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_wait_r  <= 1'b1;
      init_due_r   <= 1'b0;
      init_sent_r  <= 1'b0;
      init_seq_r   <= '0;
      init_timer_r <= '0;
    end else if (init_start) begin
      init_wait_r  <= 1'b1;
      init_due_r   <= 1'b1;
      init_sent_r  <= 1'b0;
      init_seq_r   <= init_seq_nxt;
      init_timer_r <= '0;
    end else if (i_s2_fall) begin
      init_wait_r <= 1'b1;
      init_due_r  <= 1'b0;
      init_sent_r <= 1'b0;
    end else if (init_ack_match) begin
      init_wait_r <= 1'b0;
      init_due_r  <= 1'b0;
    end else if (init_send) begin
      init_due_r   <= 1'b0;
      init_sent_r  <= 1'b1;
      init_timer_r <= '0;
    end else if (init_wait_r && init_sent_r && !init_due_r) begin
      init_timer_r <= init_timer_r + 1'b1;
      if (init_timer_r == INIT_TIMER_LAST) begin
        init_due_r <= 1'b1;
      end
    end
  end

  // The own egress owes an INIT_ACK from the second cycle after an INIT is on
  // o_rx_ctrl until its next control flit. While INIT is pending that flit must
  // carry the INIT too, or the peer would take it as the confirmation.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      echo_arm_r <= 1'b0;
      echo_due_r <= 1'b0;
      confirm_due_r <= 1'b0;
      wait_seen_r <= '0;
    end else begin
      echo_arm_r  <= rx_init;
      echo_due_r  <= init_wait_r && !i_s2_fall && (echo_arm_r || (echo_due_r && !i_cr_sent));
      wait_seen_r <= {wait_seen_r[0], init_wait_r};
      if (init_start || i_s2_fall) begin
        confirm_due_r <= 1'b0;
      end else if (init_ack_match) begin
        confirm_due_r <= 1'b1;
      end else if (i_cr_sent) begin
        confirm_due_r <= 1'b0;
      end
    end
  end

  assign o_init_wait = init_wait_r;
  assign o_init_seen = wait_seen_r[1];

  // credit accounting: occupancy per pool and returns not yet sent
  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      ret_pool_idx[s] = i_ret_pool[s] ? POOL_IDX_W'(SHARED_POOL) : POOL_IDX_W'(i_ret_vc[s]);
    end
  end

  assign ack_ret_pool_idx = i_ack_ret_pool ? POOL_IDX_W'(SHARED_POOL) : POOL_IDX_W'(VC_ACK);

  assign cr_flush = i_cr_sent && !init_wait_r;

  always_comb begin
    ret_new_total = '0;
    for (int p = 0; p < NUM_POOLS; p++) begin
      logic [CREDIT_W-1:0] read_ret;
      logic [CREDIT_W-1:0] new_ret;
      read_ret = '0;
      for (int s = 0; s < NUM_STREAMS; s++) begin
        read_ret = read_ret + CREDIT_W'(i_ret_valid[s] && (32'(ret_pool_idx[s]) == p));
      end
      read_ret = read_ret + CREDIT_W'(i_ack_ret_valid && (32'(ack_ret_pool_idx) == p));
      new_ret = CREDIT_W'(i_drop_ret && (32'(pool_idx) == p)) + read_ret;
      occ_nxt[p] = occ_r[p] + CREDIT_W'(i_wr && (32'(pool_idx) == p)) - read_ret;
      ret_nxt[p] = cr_flush ? new_ret : ret_r[p] + new_ret;
      ret_new_total = ret_new_total + RET_TOTAL_W'(new_ret);
      // a new INIT advertises free space, which holds every return so far
      if (init_start) begin
        ret_nxt[p] = '0;
      end
    end
    ret_total_nxt = cr_flush ? ret_new_total : ret_total_r + ret_new_total;
    if (init_start) begin
      ret_total_nxt = '0;
    end
    if (cr_flush || init_start || (ret_total_r == '0)) begin
      age_nxt = '0;
    end else begin
      age_nxt = (age_r == AGE_LAST) ? age_r : age_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      occ_r <= '0;
      ret_r <= '0;
      ret_total_r <= '0;
      age_r <= '0;
    end else begin
      occ_r <= occ_nxt;
      ret_r <= ret_nxt;
      ret_total_r <= ret_total_nxt;
      age_r <= age_nxt;
    end
  end

  // exhausted pools of the next cycle
  // A read moves a flit from stored to pending, so a pool sum changes only by the
  // flit of stage 2 and by the returns a control flit carries away. Both compares
  // are made from registers and the late signals only select. The flags are not
  // exact in the cycle after an INIT starts, where no flit is taken.
  always_comb begin
    for (int p = 0; p < NUM_POOLS; p++) begin
      logic [CREDIT_W:0] sum_keep;
      logic [CREDIT_W:0] sum_flush;
      logic taken;
      sum_keep = (CREDIT_W + 1)'(occ_r[p]) + (CREDIT_W + 1)'(ret_r[p]);
      sum_flush = (CREDIT_W + 1)'(occ_r[p]);
      taken = (i_wr || i_drop_ret) && (32'(pool_idx) == p);
      if (cr_flush) begin
        over_nxt[p] = taken ? (sum_flush >= (CREDIT_W + 1)'(pool_cap[p]) - 1'b1) :
            (sum_flush >= (CREDIT_W + 1)'(pool_cap[p]));
      end else begin
        over_nxt[p] = taken ? (sum_keep >= (CREDIT_W + 1)'(pool_cap[p]) - 1'b1) :
            (sum_keep >= (CREDIT_W + 1)'(pool_cap[p]));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      over_r <= '0;
    end else begin
      over_r <= over_nxt;
    end
  end

  // control flit contents for the own egress
  // Returns are held while INIT is pending, so free space less pending returns
  // stays at the value of the INIT's start and every copy is the same.
  always_comb begin
    o_cr = '0;
    if (init_wait_r) begin
      o_cr.init = 1'b1;
      o_cr.init_seq = init_seq_r;
      for (int v = 0; v < NUM_VCS; v++) begin
        o_cr.ret_rsv[v] = pool_cap[v] - occ_r[v] - ret_r[v];
      end
      o_cr.ret_shared = pool_cap[SHARED_POOL] - occ_r[SHARED_POOL] - ret_r[SHARED_POOL];
    end else begin
      for (int v = 0; v < NUM_VCS; v++) begin
        o_cr.ret_rsv[v] = ret_r[v];
      end
      o_cr.ret_shared = ret_r[SHARED_POOL];
    end
  end

  // No control flit is due until a change of the link has reached stage 2,
  // where the INIT handshake takes it, so after a drop shorter than the
  // pipeline the first control flit is the new INIT.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_seen_r <= '0;
    end else begin
      link_seen_r <= {link_seen_r[0], i_link_now};
    end
  end
  assign link_steady = i_link_now && (link_seen_r == '1);

  assign ret_due = (ret_total_r != '0) &&
      ((ret_total_r >= RET_TOTAL_W'(CREDIT_RETURN_PENDING)) || (age_r == AGE_LAST));
  assign o_cr_due = link_steady && (init_wait_r ? (init_due_r || (echo_due_r && init_sent_r)) :
      (confirm_due_r || ret_due));

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_s2_fall || i_s2_rise |-> !o_cr_due)
  else $error("brg_ingress_link: control flit due while a link change is at stage 2");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr |-> !o_over && !init_wait_r)
  else $error("brg_ingress_link: flit stored without a credit");

  for (genvar p = 0; p < NUM_POOLS; p++) begin : g_pool_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !init_wait_r |-> over_r[p] == (32'(occ_r[p]) + 32'(ret_r[p]) >= 32'(pool_cap[p])))
    else $error("brg_ingress_link: exhausted flag of pool %0d is wrong", p);

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        32'(occ_r[p]) + 32'(ret_r[p]) <= 32'(pool_cap[p]))
    else
      $error(
          "brg_ingress_link: pool %0d holds %0d flits and %0d returns above its size",
          p,
          occ_r[p],
          ret_r[p]
      );
  end

endmodule
