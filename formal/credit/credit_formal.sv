module credit_formal
  import brg_pkg::*;
  import brg_rx_pkg::*;
#(
    localparam int BUF_FLITS = 8,
    localparam int VC_RESERVE = 2,
    localparam int NUM_POOLS = NUM_VCS + 1,
    localparam int SHARED_POOL = NUM_VCS,
    localparam int COUNT_W = CREDIT_W + 3,
    localparam int QUIET_CYCLES = 6,
    localparam int SLOT_CYCLES = 2,
    localparam logic [NID_W-1:0] LOCAL_NID = NID_W'(5)
) (
    input logic                              i_clk,
    input logic                              i_link_up,
    input logic                              i_peer_restart,
    input logic                              i_send,
    input logic [       VC_W-1:0]            i_send_vc,
    input logic                              i_send_src,
    input logic                              i_send_ctrl,
    input logic                              i_ctrl_init,
    input logic                              i_cr_take,
    input logic                              i_slot_go,
    input logic                              i_ack_ready,
    input logic [NUM_STREAMS-1:0]            i_rd_req,
    input logic [NUM_STREAMS-1:0][DVC_W-1:0] i_rd_vc
);

  typedef logic signed [COUNT_W-1:0] count_t;

  logic                                         first_r = 1'b1;
  logic                                         rst_n;
  logic                                         rx_valid;
  logic     [      FLIT_W-1:0]                  rx_data;
  side_t                                        rx_side;
  logic                                         rx_ctrl_valid;
  ctrl_t                                        rx_ctrl;
  logic                                         cr_due;
  ctrl_t                                        cr;
  logic                                         cr_sent;
  logic                                         ack_valid;
  logic     [NUM_DATA_VCS-1:0][NUM_STREAMS-1:0] q_valid;
  logic     [ NUM_STREAMS-1:0]                  rd_req;
  logic     [ NUM_STREAMS-1:0]                  rd_grant;
  ing_cnt_t                                     cnt;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  assign rst_n = !first_r;

  credit_dut u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n),
      .i_local_nid    (LOCAL_NID),
      .i_link_up      (i_link_up),
      .i_rx_valid     (rx_valid),
      .i_rx_data      (rx_data),
      .i_rx_side      (rx_side),
      .o_rx_ctrl_valid(rx_ctrl_valid),
      .o_rx_ctrl      (rx_ctrl),
      .o_cr_due       (cr_due),
      .o_cr           (cr),
      .i_cr_sent      (cr_sent),
      .i_peer_restart (i_peer_restart),
      .o_ack_valid    (ack_valid),
      .i_ack_ready    (i_ack_ready),
      .i_mreq_ready   (1'b1),
      .o_ej_q_valid   (q_valid),
      .i_ej_rd_req    (rd_req),
      .i_ej_rd_vc     (i_rd_vc),
      .o_ej_rd_grant  (rd_grant),
      .i_evt_ready    (1'b1),
      .o_cnt          (cnt)
  );

  // pool sizes as the INIT after reset advertises them
  count_t [NUM_POOLS-1:0] pool_cap;

  always_comb begin
    for (int p = 0; p < NUM_POOLS; p++) begin
      pool_cap[p] = (p == SHARED_POOL) ? count_t'(BUF_FLITS - NUM_VCS * VC_RESERVE) :
          count_t'(VC_RESERVE);
    end
  end

  // eject reads only non-empty queues
  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      rd_req[s] = i_rd_req[s] && q_valid[i_rd_vc[s]][s] && rst_n;
    end
  end

  // control flits of the ingress reach the sender after one or two cycles,
  // in order, and are lost when the link goes down
  logic                                   slot_valid_r;
  ctrl_t                                  slot_r;
  logic  [             1:0]               slot_age_r;
  logic                                   slot_out;

  // sender: the egress credit rules of the link protocol
  logic                                   link_r;
  logic                                   sender_rx_valid_r;
  ctrl_t                                  sender_rx_r;
  logic                                   sender_init;
  logic                                   sender_plain;
  logic                                   sender_apply;
  logic  [     NUM_VCS-1:0][CREDIT_W-1:0] sender_rsv_r;
  logic  [    CREDIT_W-1:0]               sender_shared_r;
  logic                                   sender_applied_r;
  logic  [  INIT_SEQ_W-1:0]               sender_applied_seq_r;
  logic                                   sender_ready_r;
  logic                                   sender_ack_owed_r;
  logic  [  INIT_SEQ_W-1:0]               sender_ack_seq_r;
  logic                                   send_ctrl;
  logic                                   send_data;
  logic                                   send_rsv;
  hdr_t                                   send_hdr;
  ack_t                                   send_ack;
  logic  [HDR_FIELDS_W-1:0]               send_fields;
  ctrl_t                                  send_ctrl_flit;

  assign cr_sent  = cr_due && i_cr_take && !slot_valid_r && link_r;
  assign slot_out = slot_valid_r && (i_slot_go || 32'(slot_age_r) == SLOT_CYCLES - 1);

  always_ff @(posedge i_clk) begin
    if (!rst_n || !i_link_up) begin
      slot_valid_r <= 1'b0;
      slot_age_r   <= '0;
    end else if (cr_sent) begin
      slot_valid_r <= 1'b1;
      slot_r       <= cr;
      slot_age_r   <= '0;
    end else if (slot_out) begin
      slot_valid_r <= 1'b0;
    end else if (slot_valid_r) begin
      slot_age_r <= slot_age_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      link_r            <= 1'b0;
      sender_rx_valid_r <= 1'b0;
    end else begin
      link_r            <= i_link_up;
      sender_rx_valid_r <= slot_out && link_r;
      sender_rx_r       <= slot_r;
    end
  end

  assign sender_init = sender_rx_valid_r && link_r && sender_rx_r.init;
  assign sender_plain = sender_rx_valid_r && link_r && !sender_rx_r.init;
  assign sender_apply = sender_init && !(sender_applied_r && sender_rx_r.init_seq != '0 &&
      sender_rx_r.init_seq == sender_applied_seq_r);

  // a control flit goes first and carries the owed INIT_ACK; data needs a
  // confirmed INIT and a credit of its VC, reserved first
  assign send_ctrl = link_r && (sender_ack_owed_r || i_send_ctrl);
  assign send_rsv = sender_rsv_r[i_send_vc] != '0;
  assign send_data = link_r && i_send && !send_ctrl && sender_ready_r && !sender_ack_owed_r &&
      i_send_vc <= VC_ACK && (send_rsv || sender_shared_r != '0);

  always_ff @(posedge i_clk) begin
    if (!rst_n || !link_r) begin
      sender_rsv_r         <= '0;
      sender_shared_r      <= '0;
      sender_applied_r     <= 1'b0;
      sender_applied_seq_r <= '0;
      sender_ready_r       <= 1'b0;
      sender_ack_owed_r    <= 1'b0;
      sender_ack_seq_r     <= '0;
    end else begin
      if (sender_apply) begin
        sender_rsv_r         <= sender_rx_r.ret_rsv;
        sender_shared_r      <= sender_rx_r.ret_shared;
        sender_applied_r     <= 1'b1;
        sender_applied_seq_r <= sender_rx_r.init_seq;
        sender_ready_r       <= 1'b0;
      end else begin
        for (int v = 0; v < NUM_VCS; v++) begin
          logic [CREDIT_W-1:0] rsv;
          rsv = sender_rsv_r[v];
          if (send_data && send_rsv && i_send_vc == VC_W'(v)) begin
            rsv = rsv - 1'b1;
          end
          if (sender_plain && sender_applied_r) begin
            rsv = rsv + sender_rx_r.ret_rsv[v];
          end
          sender_rsv_r[v] <= rsv;
        end
        sender_shared_r <= sender_shared_r - CREDIT_W'(send_data && !send_rsv) +
            ((sender_plain && sender_applied_r) ? sender_rx_r.ret_shared : '0);
        if (sender_plain && sender_applied_r) begin
          sender_ready_r <= 1'b1;
        end
      end
      if (sender_init) begin
        sender_ack_owed_r <= 1'b1;
        sender_ack_seq_r  <= sender_rx_r.init_seq;
      end else if (send_ctrl) begin
        sender_ack_owed_r <= 1'b0;
      end
    end
  end

  // Single-flit packets with a valid header CRC, from two source nodes for the
  // two streams. The peer's own INIT rides on control flits with sequence 1,
  // so it never asks for a restart; restarts come on i_peer_restart.
  always_comb begin
    send_hdr = '0;
    send_hdr.dst_nid = LOCAL_NID;
    send_hdr.src_nid = NID_W'(i_send_src);
    send_hdr.opcode = OPC_DATA;
    send_ack = '0;
    send_ack.dst_nid = LOCAL_NID;
    send_ack.src_nid = NID_W'(i_send_src);
    send_ack.count = 4'd1;
    send_fields = (i_send_vc == VC_ACK) ? HDR_FIELDS_W'(send_ack) : HDR_FIELDS_W'(send_hdr);
    send_ctrl_flit = '0;
    send_ctrl_flit.init = i_ctrl_init;
    send_ctrl_flit.init_seq = INIT_SEQ_W'(1);
    send_ctrl_flit.init_ack = sender_ack_owed_r;
    send_ctrl_flit.init_ack_seq = sender_ack_seq_r;
  end

  always_comb begin
    rx_valid = send_ctrl || send_data;
    rx_side  = '0;
    rx_data  = '0;
    if (send_ctrl) begin
      rx_side.ctrl = 1'b1;
      rx_data = FLIT_W'(send_ctrl_flit);
    end else begin
      rx_side.vc = i_send_vc;
      rx_side.head = 1'b1;
      rx_side.tail = 1'b1;
      rx_side.pool = send_rsv ? POOL_RESERVED : POOL_SHARED;
      rx_data = FLIT_W'({hdr_crc(send_fields), send_fields});
    end
  end

  // Credit view of the sender rebuilt from the ingress ports: set from the
  // INIT whose INIT_ACK the ingress takes, less every data flit that arrives
  // after it, plus every return the ingress sends.
  logic                                init_sent_r;
  logic   [            INIT_SEQ_W-1:0] init_sent_seq_r;
  logic                                init_match;
  logic                                view_valid_r;
  count_t [             NUM_POOLS-1:0] view_r;
  count_t [             NUM_POOLS-1:0] arrive;
  count_t [             NUM_POOLS-1:0] returned;
  count_t [             NUM_POOLS-1:0] advertised;
  count_t [             NUM_POOLS-1:0] pending;
  count_t [             NUM_POOLS-1:0] sender_count;
  count_t [             NUM_POOLS-1:0] in_flight;
  logic                                view_on;
  logic                                sender_on;
  logic   [$clog2(QUIET_CYCLES+1)-1:0] since_rx_r;
  logic   [$clog2(QUIET_CYCLES+1)-1:0] since_busy_r;
  logic                                quiet;

  assign init_match = rx_ctrl_valid && rx_ctrl.init_ack && cr.init && init_sent_r &&
      rx_ctrl.init_ack_seq == cr.init_seq && init_sent_seq_r == cr.init_seq;

  always_comb begin
    for (int p = 0; p < NUM_POOLS; p++) begin
      arrive[p] = '0;
      returned[p] = '0;
      advertised[p] = (p == SHARED_POOL) ? count_t'(cr.ret_shared) : count_t'(cr.ret_rsv[p]);
      pending[p] = cr.init ? '0 : advertised[p];
      sender_count[p] = (p == SHARED_POOL) ? count_t'(sender_shared_r) : count_t'(sender_rsv_r[p]);
      in_flight[p] = '0;
      if (slot_valid_r && !slot_r.init) begin
        in_flight[p] += (p == SHARED_POOL) ? count_t'(slot_r.ret_shared) : count_t'(slot_r.ret_rsv[p]);
      end
      if (sender_rx_valid_r && !sender_rx_r.init) begin
        in_flight[p] += (p == SHARED_POOL) ? count_t'(sender_rx_r.ret_shared) :
            count_t'(sender_rx_r.ret_rsv[p]);
      end
    end
    if (rx_valid && !rx_side.ctrl && i_link_up && rx_side.vc <= VC_ACK) begin
      arrive[rx_side.pool?SHARED_POOL : 32'(rx_side.vc)] = count_t'(1);
    end
    if (cr_sent && !cr.init) begin
      returned = pending;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      init_sent_r  <= 1'b0;
      view_valid_r <= 1'b0;
      since_rx_r   <= '0;
      since_busy_r <= '0;
    end else begin
      if (!i_link_up) begin
        init_sent_r <= 1'b0;
      end else if (cr_sent && cr.init) begin
        init_sent_r     <= 1'b1;
        init_sent_seq_r <= cr.init_seq;
      end
      if (init_match) begin
        view_valid_r <= 1'b1;
        for (int p = 0; p < NUM_POOLS; p++) begin
          view_r[p] <= advertised[p] - arrive[p];
        end
      end else begin
        if (cr.init) begin
          view_valid_r <= 1'b0;
        end
        for (int p = 0; p < NUM_POOLS; p++) begin
          view_r[p] <= view_r[p] - arrive[p] + returned[p];
        end
      end
      if (rx_valid && !rx_side.ctrl) begin
        since_rx_r <= '0;
      end else if (32'(since_rx_r) < QUIET_CYCLES) begin
        since_rx_r <= since_rx_r + 1'b1;
      end
      if (q_valid != '0 || ack_valid) begin
        since_busy_r <= '0;
      end else if (32'(since_busy_r) < QUIET_CYCLES) begin
        since_busy_r <= since_busy_r + 1'b1;
      end
    end
  end

  assign view_on = view_valid_r && !cr.init;
  assign quiet = 32'(since_rx_r) == QUIET_CYCLES && 32'(since_busy_r) == QUIET_CYCLES;
  assign sender_on = view_on && link_r && sender_ready_r && !(slot_valid_r && slot_r.init) &&
      !(sender_rx_valid_r && sender_rx_r.init);

  always_ff @(posedge i_clk) begin
    if (rst_n) begin
      // the sender never sends without a credit, so no flit overruns its pool
      assert (!cnt.overrun);

      for (int p = 0; p < NUM_POOLS; p++) begin
        // an INIT never advertises more than the pool
        if (cr.init) begin
          assert (advertised[p] <= pool_cap[p]);
        end

        // the sender's counter plus the returns on their way to it is the
        // view rebuilt at the ingress ports
        if (sender_on) begin
          assert (sender_count[p] + in_flight[p] == view_r[p]);
        end

        // view plus pending returns never exceed the pool and never go
        // negative, and with the buffer and the link empty they fill it
        if (view_on) begin
          assert (view_r[p] >= 0 && view_r[p] + pending[p] <= pool_cap[p]);
        end
        if (view_on && quiet) begin
          assert (view_r[p] + pending[p] == pool_cap[p]);
        end
      end
    end
  end

  // reachability: INIT after reset, a peer restart and a link restart each
  // lead to an epoch whose INIT_ACK the ingress took and then to a confirmed
  // sender, the restarts after an epoch that sent data
  logic epoch_sent_r;
  logic prev_sent_r;
  logic epoch_restart_r;
  logic epoch_relink_r;
  logic link_fell_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      epoch_sent_r    <= 1'b0;
      prev_sent_r     <= 1'b0;
      epoch_restart_r <= 1'b0;
      epoch_relink_r  <= 1'b0;
      link_fell_r     <= 1'b0;
    end else begin
      if (!i_link_up) begin
        link_fell_r <= 1'b1;
      end
      if (init_match) begin
        epoch_sent_r    <= 1'b0;
        prev_sent_r     <= epoch_sent_r;
        epoch_restart_r <= cr.init_seq != '0;
        epoch_relink_r  <= link_fell_r && cr.init_seq == '0;
      end else if (view_valid_r && arrive != '0) begin
        epoch_sent_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rst_n) begin
      cover (sender_on && quiet && epoch_sent_r && !epoch_restart_r && !epoch_relink_r);
      cover (view_on && epoch_restart_r && prev_sent_r);
      cover (sender_on && quiet && epoch_restart_r && prev_sent_r);
      cover (view_on && epoch_relink_r && prev_sent_r);
      cover (sender_on && quiet && epoch_relink_r && prev_sent_r);
    end
  end

endmodule
