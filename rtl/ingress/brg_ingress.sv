module brg_ingress
  import brg_pkg::*;
  import brg_rx_pkg::*;
#(
    parameter int BUF_FLITS = brg_pkg::INGRESS_FLITS,
    parameter int VC_RESERVE = brg_pkg::INGRESS_VC_RESERVE,
    parameter logic [PORT_W-1:0] PORT = '0
) (
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    input  logic                                         i_run,
    // shared register block, only local_nid is read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                                         i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                         i_link_up,
    // link
    input  logic                                         i_rx_valid,
    input  logic     [      FLIT_W-1:0]                  i_rx_data,
    input  side_t                                        i_rx_side,
    // own egress
    output logic                                         o_rx_ctrl_valid,
    output ctrl_t                                        o_rx_ctrl,
    output logic                                         o_cr_due,
    output ctrl_t                                        o_cr,
    input  logic                                         i_cr_sent,
    input  logic                                         i_peer_restart,
    // ack flits for brg_e2e
    output logic                                         o_ack_valid,
    output ack_t                                         o_ack,
    input  logic                                         i_ack_ready,
    // match requests for brg_mctl
    output logic                                         o_mreq_valid,
    output mreq_t                                        o_mreq,
    input  logic                                         i_mreq_ready,
    // brg_eject read interface: queue heads, then one read per cycle
    output logic     [NUM_DATA_VCS-1:0][NUM_STREAMS-1:0] o_ej_q_valid,
    output logic     [NUM_DATA_VCS-1:0][NUM_STREAMS-1:0] o_ej_q_done,
    output rx_meta_t [NUM_DATA_VCS-1:0][NUM_STREAMS-1:0] o_ej_q_meta,
    input  logic     [ NUM_STREAMS-1:0]                  i_ej_rd_req,
    input  logic     [ NUM_STREAMS-1:0][      DVC_W-1:0] i_ej_rd_vc,
    output logic     [ NUM_STREAMS-1:0]                  o_ej_rd_grant,
    output logic                                         o_ej_rd_valid,
    output logic     [    STREAM_W-1:0]                  o_ej_rd_stream,
    output rx_meta_t                                     o_ej_rd_meta,
    output logic     [      FLIT_W-1:0]                  o_ej_rd_data,
    // events and counters
    output logic                                         o_evt_valid,
    output evt_t                                         o_evt,
    input  logic                                         i_evt_ready,
    output ing_cnt_t                                     o_cnt
);

  localparam int SHARED_FLITS = BUF_FLITS - NUM_VCS * VC_RESERVE;
  localparam int NUM_POOLS = NUM_VCS + 1;
  localparam int SHARED_POOL = NUM_VCS;
  localparam int POOL_IDX_W = $clog2(NUM_POOLS);
  localparam int NUM_QUEUES = NUM_DATA_VCS * NUM_STREAMS + 1;
  localparam int QUEUE_W = $clog2(NUM_QUEUES);
  localparam int ACK_QUEUE = NUM_QUEUES - 1;
  localparam int MREQ_DEPTH = BUF_FLITS;
  localparam int EVT_DEPTH = 4;
  localparam int INIT_TIMER_W = $clog2(INIT_REPEAT_CYCLES);
  localparam int AGE_W = $clog2(CREDIT_RETURN_CYCLES);
  localparam int RET_TOTAL_W = CREDIT_W + 2;
  localparam logic [INIT_TIMER_W-1:0] INIT_TIMER_LAST = INIT_TIMER_W'(INIT_REPEAT_CYCLES - 2);
  localparam logic [AGE_W-1:0] AGE_LAST = AGE_W'(CREDIT_RETURN_CYCLES - 1);

  typedef enum logic [1:0] {
    PKT_IDLE,
    PKT_OPEN,
    PKT_DROP
  } pkt_state_e;

  typedef struct packed {
    logic fall;
    logic restart;
    logic rise;
  } mark_t;

  // input register
  logic link_up_r;
  logic link_now;
  mark_t mark0;
  logic s1_valid_r;
  side_t s1_side_r;
  logic [FLIT_W-1:0] s1_data_r;
  mark_t s1_mark_r;

  // header checks, on field views of the flit
  /* verilator lint_off UNUSEDSIGNAL */
  hdr_t s1_hdr;
  ack_t s1_ackf;
  /* verilator lint_on UNUSEDSIGNAL */
  ctrl_t s1_ctrl;
  logic s1_crc_ok;
  logic s1_nid_ok;
  logic s2_valid_r;
  // control flits end at stage 1, so the ctrl bit is not read here
  /* verilator lint_off UNUSEDSIGNAL */
  side_t s2_side_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [FLIT_W-1:0] s2_data_r;
  logic s2_crc_ok_r;
  logic s2_nid_ok_r;
  logic [STREAM_W-1:0] s2_stream_r;
  logic s2_msg_r;
  mark_t s2_mark_r;
  /* verilator lint_off UNUSEDSIGNAL */
  hdr_t s2_hdr;
  /* verilator lint_on UNUSEDSIGNAL */

  // packet state per data VC
  pkt_state_e [NUM_DATA_VCS-1:0] pkt_state_r;
  pkt_state_e [NUM_DATA_VCS-1:0] pkt_state_nxt;
  logic [NUM_DATA_VCS-1:0][STREAM_W-1:0] open_stream_r;
  logic [NUM_DATA_VCS-1:0][STREAM_W-1:0] open_stream_nxt;
  logic [NUM_DATA_VCS-1:0] close_pending_r;
  logic [NUM_DATA_VCS-1:0] close_pending_nxt;
  logic [NUM_DATA_VCS-1:0] close_evt_r;
  logic [NUM_DATA_VCS-1:0] close_evt_nxt;

  // flit decision
  logic flit_live;
  logic is_ack;
  logic is_data;
  logic [DVC_W-1:0] dvc;
  logic [POOL_IDX_W-1:0] pool_idx;
  logic over;
  logic wr;
  logic [QUEUE_W-1:0] wr_queue;
  logic drop_ret;
  logic flit_evt;
  err_code_e flit_code;
  logic imm_close;
  logic head_after_close;
  ing_cnt_t cnt_nxt;
  rx_meta_t app_meta;

  // synthetic tails
  logic close_any;
  logic close_fire;
  logic close_ready;
  logic [DVC_W-1:0] close_vc;
  logic [QUEUE_W-1:0] close_queue;

  // credits
  logic [NUM_POOLS-1:0][CREDIT_W-1:0] occ_r;
  logic [NUM_POOLS-1:0][CREDIT_W-1:0] occ_nxt;
  logic [NUM_POOLS-1:0][CREDIT_W-1:0] ret_r;
  logic [NUM_POOLS-1:0][CREDIT_W-1:0] ret_nxt;
  logic [NUM_POOLS-1:0][CREDIT_W-1:0] pool_cap;
  logic [RET_TOTAL_W-1:0] ret_total_r;
  logic [RET_TOTAL_W-1:0] ret_total_nxt;
  logic [RET_TOTAL_W-1:0] ret_new_total;
  logic [AGE_W-1:0] age_r;
  logic [AGE_W-1:0] age_nxt;
  logic buf_ret_valid;
  logic [VC_W-1:0] buf_ret_vc;
  logic buf_ret_pool;
  logic [POOL_IDX_W-1:0] buf_pool_idx;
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
  logic restart_take;
  logic init_ack_match;
  logic init_send;
  logic rx_init;
  logic echo_arm_r;
  logic echo_due_r;
  logic confirm_due_r;
  logic [1:0] wait_seen_r;

  // match requests and events
  logic [TICKET_W-1:0] ticket_r;
  logic mreq_push;
  logic mreq_push_ready;
  // occupancy is not needed: the match request queue never fills and the event
  // queue is read through its push ready
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(MREQ_DEPTH+1)-1:0] mreq_count;
  logic [$clog2(EVT_DEPTH+1)-1:0] evt_count;
  /* verilator lint_on UNUSEDSIGNAL */
  mreq_t mreq_data;
  logic evt_push;
  logic evt_push_ready;
  evt_t evt_data;
  evt_error_t evt_body;
  logic [DVC_W-1:0] close_evt_vc;

  // input register
  assign link_now = i_run && i_link_up;
  assign mark0.fall = link_up_r && !link_now;
  assign mark0.rise = link_now && !link_up_r;
  // a restart whose INIT reached stage 1 while INIT was pending is not
  // answered, even when the same flit carried the matching INIT_ACK
  assign mark0.restart = link_now && i_peer_restart && !wait_seen_r[1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_up_r  <= 1'b0;
      s1_valid_r <= 1'b0;
      s1_mark_r  <= '0;
      s2_valid_r <= 1'b0;
      s2_mark_r  <= '0;
    end else begin
      link_up_r  <= link_now;
      s1_valid_r <= i_rx_valid && link_now;
      s1_mark_r  <= mark0;
      s2_valid_r <= s1_valid_r && !s1_side_r.ctrl;
      s2_mark_r  <= s1_mark_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_side_r <= i_rx_side;
    s1_data_r <= i_rx_data;
  end

  // control flits go straight to the own egress
  assign s1_ctrl = ctrl_t'(s1_data_r[$bits(ctrl_t)-1:0]);
  assign o_rx_ctrl_valid = s1_valid_r && s1_side_r.ctrl;
  assign o_rx_ctrl = s1_ctrl;

  // header checks
  assign s1_hdr = hdr_t'(s1_data_r[HDR_FIELDS_W-1:0]);
  assign s1_ackf = ack_t'(s1_data_r[HDR_FIELDS_W-1:0]);
  assign s1_crc_ok = (hdr_crc(s1_data_r[HDR_FIELDS_W-1:0]) == s1_data_r[CRC_LSB+:CRC_W]);
  assign s1_nid_ok = (s1_side_r.vc == VC_ACK) ? (s1_ackf.dst_nid == i_cfg.local_nid) :
      (s1_hdr.dst_nid == i_cfg.local_nid);

  always_ff @(posedge i_clk) begin
    s2_side_r <= s1_side_r;
    s2_data_r <= s1_data_r;
    s2_crc_ok_r <= s1_crc_ok;
    s2_nid_ok_r <= s1_nid_ok;
    s2_stream_r <= STREAM_W'(stream_hash(s1_hdr.src_nid, s1_hdr.cls));
    s2_msg_r <= (s1_side_r.vc == VC_REQ) && (s1_hdr.opcode == OPC_MSG);
  end

  assign s2_hdr = hdr_t'(s2_data_r[HDR_FIELDS_W-1:0]);

  // pools
  always_comb begin
    for (int p = 0; p < NUM_POOLS; p++) begin
      pool_cap[p] = (p == SHARED_POOL) ? CREDIT_W'(SHARED_FLITS) : CREDIT_W'(VC_RESERVE);
    end
  end

  assign is_ack = (s2_side_r.vc == VC_ACK);
  assign is_data = (32'(s2_side_r.vc) < NUM_DATA_VCS);
  assign dvc = s2_side_r.vc[DVC_W-1:0];
  assign pool_idx = s2_side_r.pool ? POOL_IDX_W'(SHARED_POOL) : POOL_IDX_W'(s2_side_r.vc);
  assign over = (occ_r[pool_idx] + ret_r[pool_idx]) >= pool_cap[pool_idx];
  assign flit_live = s2_valid_r && !init_wait_r && (is_ack || is_data);

  // a head where a body was expected, or an overrun body, closes the open packet
  assign imm_close = flit_live && is_data && (pkt_state_r[dvc] == PKT_OPEN) &&
      !close_pending_r[dvc] && (over || s2_side_r.head);
  assign close_any = imm_close || (close_pending_r != '0);
  assign close_fire = close_any && close_ready;
  assign head_after_close = imm_close && close_fire && !over;

  always_comb begin
    close_vc = '0;
    if (imm_close) begin
      close_vc = dvc;
    end else begin
      for (int v = NUM_DATA_VCS - 1; v >= 0; v--) begin
        if (close_pending_r[v]) begin
          close_vc = DVC_W'(v);
        end
      end
    end
  end

  assign close_queue = QUEUE_W'(32'(close_vc) * NUM_STREAMS + 32'(open_stream_r[close_vc]));

  // flit decision
  always_comb begin
    pkt_state_nxt = pkt_state_r;
    open_stream_nxt = open_stream_r;
    close_pending_nxt = close_pending_r;
    wr = 1'b0;
    wr_queue = QUEUE_W'(ACK_QUEUE);
    drop_ret = 1'b0;
    flit_evt = 1'b0;
    flit_code = ERR_FRAMING;
    cnt_nxt = '0;
    mreq_push = 1'b0;

    if (close_fire) begin
      close_pending_nxt[close_vc] = 1'b0;
      cnt_nxt.framing = 1'b1;
    end

    if (s2_valid_r && !init_wait_r && !(is_ack || is_data)) begin
      flit_evt = 1'b1;
      flit_code = ERR_FRAMING;
      cnt_nxt.framing = 1'b1;
    end

    if (flit_live && is_ack) begin
      if (over) begin
        flit_evt = 1'b1;
        flit_code = ERR_OVERRUN;
        cnt_nxt.overrun = 1'b1;
      end else if (!(s2_side_r.head && s2_side_r.tail)) begin
        drop_ret = 1'b1;
        flit_evt = 1'b1;
        flit_code = ERR_FRAMING;
        cnt_nxt.framing = 1'b1;
      end else if (!s2_crc_ok_r) begin
        drop_ret = 1'b1;
        flit_evt = 1'b1;
        flit_code = ERR_HDR_CRC;
        cnt_nxt.crc_err = 1'b1;
      end else if (!s2_nid_ok_r) begin
        drop_ret = 1'b1;
        flit_evt = 1'b1;
        flit_code = ERR_DST_NID;
        cnt_nxt.nid_err = 1'b1;
      end else begin
        wr = 1'b1;
        cnt_nxt.rx_ack = 1'b1;
      end
    end

    if (flit_live && is_data) begin
      if (over) begin
        flit_evt = 1'b1;
        flit_code = ERR_OVERRUN;
        cnt_nxt.overrun = 1'b1;
        pkt_state_nxt[dvc] = s2_side_r.tail ? PKT_IDLE : PKT_DROP;
      end else if (close_pending_r[dvc] || (imm_close && !head_after_close)) begin
        // the open packet is still waiting for its synthetic tail; a head lost
        // here is reported, its body flits are dropped quietly
        drop_ret = 1'b1;
        if (s2_side_r.head) begin
          flit_evt = 1'b1;
          flit_code = ERR_FRAMING;
          cnt_nxt.framing = 1'b1;
        end
        pkt_state_nxt[dvc] = s2_side_r.tail ? PKT_IDLE : PKT_DROP;
      end else if (s2_side_r.head) begin
        if (!s2_crc_ok_r) begin
          drop_ret = 1'b1;
          flit_evt = 1'b1;
          flit_code = ERR_HDR_CRC;
          cnt_nxt.crc_err = 1'b1;
          pkt_state_nxt[dvc] = s2_side_r.tail ? PKT_IDLE : PKT_DROP;
        end else if (!s2_nid_ok_r) begin
          drop_ret = 1'b1;
          flit_evt = 1'b1;
          flit_code = ERR_DST_NID;
          cnt_nxt.nid_err = 1'b1;
          pkt_state_nxt[dvc] = s2_side_r.tail ? PKT_IDLE : PKT_DROP;
        end else begin
          wr = 1'b1;
          wr_queue = QUEUE_W'(32'(dvc) * NUM_STREAMS + 32'(s2_stream_r));
          open_stream_nxt[dvc] = s2_stream_r;
          mreq_push = s2_msg_r;
          cnt_nxt.rx_pkt = 1'b1;
          pkt_state_nxt[dvc] = s2_side_r.tail ? PKT_IDLE : PKT_OPEN;
        end
      end else begin
        case (pkt_state_r[dvc])
          PKT_OPEN: begin
            wr = 1'b1;
            wr_queue = QUEUE_W'(32'(dvc) * NUM_STREAMS + 32'(open_stream_r[dvc]));
          end
          PKT_DROP: begin
            drop_ret = 1'b1;
          end
          default: begin
            drop_ret = 1'b1;
            flit_evt = 1'b1;
            flit_code = ERR_FRAMING;
            cnt_nxt.framing = 1'b1;
          end
        endcase
        pkt_state_nxt[dvc] = s2_side_r.tail ? PKT_IDLE :
            ((pkt_state_r[dvc] == PKT_OPEN) ? PKT_OPEN : PKT_DROP);
      end
    end

    // an overrun or a head that found no free synthetic tail leaves the close pending
    if (imm_close && !(close_fire && (close_vc == dvc))) begin
      close_pending_nxt[dvc] = 1'b1;
    end

    // link down and a taken restart close what is open, INIT then waits for a head
    if (s2_mark_r.fall || s2_mark_r.rise || restart_take) begin
      for (int v = 0; v < NUM_DATA_VCS; v++) begin
        if (s2_mark_r.fall || restart_take) begin
          if (pkt_state_nxt[v] == PKT_OPEN) begin
            close_pending_nxt[v] = 1'b1;
          end
        end
        pkt_state_nxt[v] = PKT_IDLE;
      end
    end
  end

  assign app_meta = '{
          head: s2_side_r.head,
          tail: s2_side_r.tail,
          err: 1'b0,
          msg: mreq_push,
          ticket: ticket_r
      };

  brg_ingress_buf #(
      .BUF_FLITS(BUF_FLITS)
  ) u_buf (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_app_valid  (wr),
      .i_app_queue  (wr_queue),
      .i_app_meta   (app_meta),
      .i_app_pool   (s2_side_r.pool),
      .i_app_data   (s2_data_r),
      .i_close_valid(close_any),
      .i_close_queue(close_queue),
      .o_close_ready(close_ready),
      .o_q_valid    (o_ej_q_valid),
      .o_q_done     (o_ej_q_done),
      .o_q_meta     (o_ej_q_meta),
      .i_rd_req     (i_ej_rd_req),
      .i_rd_vc      (i_ej_rd_vc),
      .o_rd_grant   (o_ej_rd_grant),
      .o_rd_valid   (o_ej_rd_valid),
      .o_rd_stream  (o_ej_rd_stream),
      .o_rd_meta    (o_ej_rd_meta),
      .o_rd_data    (o_ej_rd_data),
      .o_ack_valid  (o_ack_valid),
      .o_ack        (o_ack),
      .i_ack_ready  (i_ack_ready),
      .o_ret_valid  (buf_ret_valid),
      .o_ret_vc     (buf_ret_vc),
      .o_ret_pool   (buf_ret_pool)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pkt_state_r <= {NUM_DATA_VCS{PKT_IDLE}};
      open_stream_r <= '0;
      close_pending_r <= '0;
      close_evt_r <= '0;
      o_cnt <= '0;
    end else begin
      pkt_state_r <= pkt_state_nxt;
      open_stream_r <= open_stream_nxt;
      close_pending_r <= close_pending_nxt;
      close_evt_r <= close_evt_nxt;
      o_cnt <= cnt_nxt;
    end
  end

  // INIT handshake
  // sequence 0 after reset and link-up, 1 to 15 in rotation for a restart
  assign restart_take = s2_mark_r.restart && !init_wait_r;
  assign init_start = s2_mark_r.rise || restart_take;
  assign init_seq_nxt = s2_mark_r.rise ? '0 :
      ((init_seq_r == '1) ? INIT_SEQ_W'(1) : init_seq_r + 1'b1);
  assign init_ack_match = s1_valid_r && s1_side_r.ctrl && s1_ctrl.init_ack &&
      (s1_ctrl.init_ack_seq == init_seq_r) && init_sent_r && init_wait_r;
  assign init_send = i_cr_sent && init_wait_r;
  assign rx_init = o_rx_ctrl_valid && s1_ctrl.init;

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
    end else if (s2_mark_r.fall) begin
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
      echo_due_r  <= init_wait_r && !s2_mark_r.fall && (echo_arm_r || (echo_due_r && !i_cr_sent));
      wait_seen_r <= {wait_seen_r[0], init_wait_r};
      if (init_start || s2_mark_r.fall) begin
        confirm_due_r <= 1'b0;
      end else if (init_ack_match) begin
        confirm_due_r <= 1'b1;
      end else if (i_cr_sent) begin
        confirm_due_r <= 1'b0;
      end
    end
  end

  // credit accounting: occupancy per pool and returns not yet sent
  assign buf_pool_idx = buf_ret_pool ? POOL_IDX_W'(SHARED_POOL) : POOL_IDX_W'(buf_ret_vc);
  assign cr_flush = i_cr_sent && !init_wait_r;

  always_comb begin
    ret_new_total = '0;
    for (int p = 0; p < NUM_POOLS; p++) begin
      logic [CREDIT_W-1:0] new_ret;
      new_ret = CREDIT_W'(drop_ret && (32'(pool_idx) == p)) +
          CREDIT_W'(buf_ret_valid && (32'(buf_pool_idx) == p));
      occ_nxt[p] = occ_r[p] + CREDIT_W'(wr && (32'(pool_idx) == p)) -
          CREDIT_W'(buf_ret_valid && (32'(buf_pool_idx) == p));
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

  assign ret_due = (ret_total_r != '0) &&
      ((ret_total_r >= RET_TOTAL_W'(CREDIT_RETURN_PENDING)) || (age_r == AGE_LAST));
  assign o_cr_due = link_now && (init_wait_r ? (init_due_r || (echo_due_r && init_sent_r)) :
      (confirm_due_r || ret_due));

  // match requests
  assign mreq_data = '{
          ctx: s2_hdr.ctx,
          rank: s2_hdr.rank,
          tag: s2_hdr.tag,
          port: PORT,
          ticket: ticket_r
      };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ticket_r <= '0;
    end else if (mreq_push) begin
      ticket_r <= ticket_r + 1'b1;
    end
  end

  brg_fifo_ram #(
      .WIDTH($bits(mreq_t)),
      .DEPTH(MREQ_DEPTH)
  ) u_mreq (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(mreq_push),
      .o_push_ready(mreq_push_ready),
      .i_push_data (mreq_data),
      .o_pop_valid (o_mreq_valid),
      .i_pop_ready (i_mreq_ready),
      .o_pop_data  (o_mreq),
      .o_count     (mreq_count)
  );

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
    if (flit_evt) begin
      evt_body.code   = flit_code;
      evt_body.detail = {10'b0, s2_hdr.src_nid, s2_side_r.vc};
    end else begin
      evt_body.code   = ERR_FRAMING;
      evt_body.detail = 32'(close_evt_vc);
    end
    evt_data = '{kind: EVT_ERROR, body: evt_body};
  end

  assign evt_push = (flit_evt || (close_evt_r != '0)) && evt_push_ready;

  // a close event waits for a cycle without a flit event; set after clear
  always_comb begin
    close_evt_nxt = close_evt_r;
    if (evt_push && !flit_evt) begin
      close_evt_nxt[close_evt_vc] = 1'b0;
    end
    if (close_fire) begin
      close_evt_nxt[close_vc] = 1'b1;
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

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mreq_push |-> mreq_push_ready)
  else $error("brg_ingress: match request queue full");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr |-> !over && !init_wait_r)
  else $error("brg_ingress: flit stored without a credit");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rx_ctrl_valid |-> link_up_r)
  else $error("brg_ingress: control flit passed while the link is down");

  for (genvar p = 0; p < NUM_POOLS; p++) begin : g_pool_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        32'(occ_r[p]) + 32'(ret_r[p]) <= 32'(pool_cap[p]))
    else
      $error(
          "brg_ingress: pool %0d holds %0d flits and %0d returns above its size",
          p,
          occ_r[p],
          ret_r[p]
      );
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      init_wait_r |-> pkt_state_r == {NUM_DATA_VCS{PKT_IDLE}})
  else $error("brg_ingress: packet open while INIT is pending");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr && s2_side_r.head |->
      pkt_state_r[dvc] != PKT_OPEN || head_after_close || is_ack)
  else $error("brg_ingress: head stored into an open packet");

endmodule
