module tb_brg_egress;
  import brg_pkg::*;

  localparam int REQ = 0;
  localparam int RSP = 1;
  localparam int ACK = 2;
  localparam longint LINK_DELAY = 12;
  localparam int RSV_FULL = INGRESS_VC_RESERVE;
  localparam int SHARED_FULL = INGRESS_FLITS - NUM_VCS * INGRESS_VC_RESERVE;
  localparam longint LATENCY_LIMIT = 4;
  localparam longint INIT_REPEAT = 300;
  localparam logic [NID_W-1:0] LOCAL_NID = 20'h1_2345;
  localparam longint MAX_CYCLES = 1000000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  int errors = 0;
  longint cyc = 0;

  task automatic fail(input string msg);
    errors++;
    if (errors <= 40) begin
      $display("FAIL %s (cycle %0d)", msg, cyc);
    end
  endtask

  // dut signals
  logic run;
  cfg_t cfg;
  logic link_up;
  logic link_seen;
  logic alloc_valid;
  logic [VC_W-1:0] alloc_vc;
  logic [6:0] alloc_flits;
  logic wr_valid;
  logic [FLIT_W-1:0] wr_data;
  side_t wr_side;
  logic [NUM_DATA_VCS-1:0][7:0] room;
  logic [7:0] rsp_spare;
  logic ackrec_valid;
  ack_rec_t ackrec;
  logic ackrec_ready;
  logic rx_valid;
  ctrl_t rx_ctrl;
  logic cr_due;
  ctrl_t cr;
  logic cr_sent;
  logic peer_restart;
  logic tx_valid;
  logic [FLIT_W-1:0] tx_data;
  side_t tx_side;
  logic tx_ready;
  logic [7:0] depth;
  logic [CREDIT_W+1:0] missing;
  logic cr_ready;
  logic [HINT_W-1:0] hint;
  logic ack_room;
  egr_cnt_t cnt;

  brg_egress u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_run          (run),
      .i_cfg          (cfg),
      .i_link_now     (link_up && run),
      .i_link_up      (link_seen),
      .i_alloc_valid  (alloc_valid),
      .i_alloc_vc     (alloc_vc),
      .i_alloc_flits  (alloc_flits),
      .i_wr_valid     (wr_valid),
      .i_wr_data      (wr_data),
      .i_wr_side      (wr_side),
      .o_room         (room),
      .o_rsp_spare    (rsp_spare),
      .i_ackrec_valid (ackrec_valid),
      .i_ackrec       (ackrec),
      .o_ackrec_ready (ackrec_ready),
      .i_rx_ctrl_valid(rx_valid),
      .i_rx_ctrl      (rx_ctrl),
      .i_cr_due       (cr_due),
      .i_cr           (cr),
      .o_cr_sent      (cr_sent),
      .o_peer_restart (peer_restart),
      .o_tx_valid     (tx_valid),
      .o_tx_data      (tx_data),
      .o_tx_side      (tx_side),
      .i_tx_ready     (tx_ready),
      .o_depth        (depth),
      .o_missing      (missing),
      .o_cr_ready     (cr_ready),
      .o_hint         (hint),
      .o_ack_room     (ack_room),
      .o_cnt          (cnt)
  );

  // port choice directed test, runs alongside
  logic adapt_done;
  int   adapt_errors;

  tb_brg_adapt_check u_adapt_check (
      .i_clk   (clk),
      .o_done  (adapt_done),
      .o_errors(adapt_errors)
  );

  // header crc written from the crc-32/mpeg-2 definition, one byte at a time
  function automatic logic [31:0] crc_bytes(input logic [7:0] data[], input int count);
    logic [31:0] c;
    c = 32'hFFFF_FFFF;
    for (int b = 0; b < count; b++) begin
      c = c ^ {data[b], 24'h0};
      for (int k = 0; k < 8; k++) begin
        c = c[31] ? ((c << 1) ^ 32'h04C1_1DB7) : (c << 1);
      end
    end
    return c;
  endfunction

  function automatic logic [31:0] tb_crc(input logic [255:0] fields);
    logic [7:0] data[];
    data = new[32];
    for (int b = 0; b < 32; b++) begin
      data[b] = fields[255-8*b-:8];
    end
    return crc_bytes(data, 32);
  endfunction

  function automatic logic [FLIT_W-1:0] with_crc(input logic [255:0] fields);
    logic [FLIT_W-1:0] f;
    f = '0;
    f[255:0] = fields;
    f[287:256] = tb_crc(fields);
    return f;
  endfunction


  // ------------------------------------------------------------------
  // link state as the dut sees it, one register behind
  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (!rst_n) begin
      link_seen <= 1'b0;
    end else begin
      link_seen <= link_up && run;
    end
  end

  // ------------------------------------------------------------------
  // expected packets
  typedef struct {
    int serial;
    int vc;
    int len;
    bit seen;
    logic [FLIT_W-1:0] on_link[MAX_PKT_FLITS];
    logic [FLIT_W-1:0] written[MAX_PKT_FLITS];
  } pkt_t;

  pkt_t exp_q[NUM_DATA_VCS][$];
  bit in_pkt[NUM_DATA_VCS];
  int cur_idx[NUM_DATA_VCS];
  bit resync[NUM_DATA_VCS];
  int serial_next = 1;
  int delivered_pkts = 0;
  int delivered_flits[NUM_DATA_VCS];
  int lost_pkts = 0;

  typedef struct {
    logic [255:0] fields;
    bit seen;
  } ack_exp_t;
  ack_exp_t ack_exp_q[$];
  bit ack_resync;
  int delivered_acks = 0;

  typedef struct {
    ctrl_t  cr;
    longint at;
  } ctrl_exp_t;
  ctrl_exp_t ctrl_exp_q[$];

  // ------------------------------------------------------------------
  // engine driver
  // packets in allocation order, taken by the monitor at the sampling edge
  pkt_t drv_q[$];
  bit engine_busy = 1'b0;
  int gap_pct = 0;
  bit wait_cr_ready = 1'b1;
  bit engine_abort = 1'b0;

  task automatic build_pkt(input int vc, input int len, output pkt_t p);
    hdr_t h;
    logic [FLIT_W-1:0] f;
    p.serial = serial_next++;
    p.vc = vc;
    p.len = len;
    p.seen = 1'b0;
    h = '0;
    h.dst_nid = 20'($urandom);
    h.src_nid = LOCAL_NID;
    h.cls = 3'($urandom);
    h.ordered = 1'($urandom);
    h.opcode = OPC_MSG;
    h.ctx = 16'($urandom);
    h.rank = 24'($urandom);
    h.tag = 32'(p.serial);
    h.len = LEN_W'((len - 1) * 64);
    h.pkt_id = 12'($urandom);
    h.gen = 4'($urandom);
    // junk above the header fields must not reach the link
    f = {
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom
    };
    f[255:0] = h;
    p.written[0] = f;
    p.on_link[0] = with_crc(h);
    for (int i = 1; i < len; i++) begin
      f = {
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        32'(i),
        32'(p.serial)
      };
      p.written[i] = f;
      p.on_link[i] = f;
    end
  endtask

  // waits for room, allocates and writes one packet; returns the cycle of the head write
  task automatic send_pkt(input int vc, input int len, output longint head_at);
    pkt_t p;
    build_pkt(vc, len, p);
    engine_busy = 1'b1;
    forever begin
      @(posedge clk);
      if (engine_abort) begin
        engine_busy = 1'b0;
        return;
      end
      if ((32'(room[vc]) >= len) && (!wait_cr_ready || cr_ready)) break;
    end
    drv_q.push_back(p);
    alloc_valid <= 1'b1;
    alloc_vc <= VC_W'(vc);
    alloc_flits <= 7'(len);
    @(posedge clk);
    alloc_valid <= 1'b0;
    head_at = -1;
    for (int i = 0; i < len; i++) begin
      while ((gap_pct != 0) && ($urandom_range(
          99
      ) < gap_pct)) begin
        wr_valid <= 1'b0;
        @(posedge clk);
      end
      if (engine_abort) break;
      wr_valid <= 1'b1;
      wr_data <= p.written[i];
      wr_side <= '0;
      wr_side.vc <= VC_W'(vc);
      wr_side.head <= (i == 0);
      wr_side.tail <= (i == len - 1);
      wr_side.pool <= 1'($urandom);
      if (i == 0) head_at = cyc;
      @(posedge clk);
    end
    wr_valid <= 1'b0;
    engine_busy = 1'b0;
  endtask

  // two packets with the second allocated while the tail of the first is written
  task automatic send_pair(input int vc_a, input int len_a, input int vc_b, input int len_b);
    pkt_t a;
    pkt_t b;
    bit   b_alloc;
    build_pkt(vc_a, len_a, a);
    build_pkt(vc_b, len_b, b);
    engine_busy = 1'b1;
    forever begin
      @(posedge clk);
      if (engine_abort) begin
        engine_busy = 1'b0;
        return;
      end
      if ((32'(room[vc_a]) >= len_a) && cr_ready) break;
    end
    drv_q.push_back(a);
    alloc_valid <= 1'b1;
    alloc_vc <= VC_W'(vc_a);
    alloc_flits <= 7'(len_a);
    @(posedge clk);
    b_alloc = 1'b0;
    for (int i = 0; i < len_a; i++) begin
      alloc_valid <= 1'b0;
      wr_valid <= 1'b1;
      wr_data <= a.written[i];
      wr_side <= '0;
      wr_side.vc <= VC_W'(vc_a);
      wr_side.head <= (i == 0);
      wr_side.tail <= (i == len_a - 1);
      // the room read here must already count the first allocation
      if ((i == len_a - 1) && (i >= 1) && (32'(room[vc_b]) >= len_b) && cr_ready) begin
        drv_q.push_back(b);
        alloc_valid <= 1'b1;
        alloc_vc <= VC_W'(vc_b);
        alloc_flits <= 7'(len_b);
        b_alloc = 1'b1;
      end
      @(posedge clk);
      if (engine_abort) break;
    end
    alloc_valid <= 1'b0;
    wr_valid <= 1'b0;
    if (b_alloc && !engine_abort) begin
      for (int i = 0; i < len_b; i++) begin
        wr_valid <= 1'b1;
        wr_data <= b.written[i];
        wr_side <= '0;
        wr_side.vc <= VC_W'(vc_b);
        wr_side.head <= (i == 0);
        wr_side.tail <= (i == len_b - 1);
        @(posedge clk);
        if (engine_abort) break;
      end
      wr_valid <= 1'b0;
    end
    engine_busy = 1'b0;
  endtask

  // allocation as the dut samples it
  always @(posedge clk) begin
    if (rst_n && alloc_valid) begin
      pkt_t p;
      p = drv_q.pop_front();
      if (link_seen) begin
        exp_q[p.vc].push_back(p);
      end
    end
  end

  // ------------------------------------------------------------------
  // ack record driver
  int ack_pct = 0;
  ack_rec_t ack_next;

  function automatic ack_rec_t random_rec();
    ack_rec_t r;
    r = '0;
    r.dst_nid = 20'($urandom);
    r.count = 4'($urandom_range(ACK_PAIRS, 1));
    for (int i = 0; i < ACK_PAIRS; i++) begin
      if (i < int'(r.count)) begin
        r.pairs[i] = ack_pair_t'(16'($urandom));
      end
    end
    return r;
  endfunction

  function automatic logic [255:0] ack_wire(input ack_rec_t r);
    ack_t a;
    a = '0;
    a.dst_nid = r.dst_nid;
    a.src_nid = LOCAL_NID;
    a.count = r.count;
    a.pairs = r.pairs;
    return a;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      ackrec_valid <= 1'b0;
    end else begin
      if (ackrec_valid && ackrec_ready) begin
        if (link_seen) begin
          ack_exp_q.push_back('{fields: ack_wire(ackrec), seen: 1'b0});
        end
        ackrec_valid <= 1'b0;
      end
      if ((!ackrec_valid || ackrec_ready) && (ack_pct != 0) && ($urandom_range(99) < ack_pct)) begin
        ackrec_valid <= 1'b1;
        ackrec <= random_rec();
      end
    end
  end

  // ------------------------------------------------------------------
  // own ingress: returns to send, held until taken
  int cr_pct = 0;
  int own_init_seq = 0;
  bit cr_offer_valid = 1'b0;
  ctrl_t cr_offer;
  bit cr_withdraw = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      cr_due <= 1'b0;
      cr <= '0;
    end else begin
      if (cr_due && cr_sent) begin
        ctrl_exp_q.push_back('{cr: cr, at: cyc});
        cr_due <= 1'b0;
      end
      if ((!cr_due || cr_sent) && (cr_pct != 0) && ($urandom_range(99) < cr_pct)) begin
        ctrl_t c;
        c = '0;
        c.ret_shared = CREDIT_W'($urandom_range(16));
        for (int v = 0; v < NUM_VCS; v++) begin
          c.ret_rsv[v] = CREDIT_W'($urandom_range(4));
        end
        if ($urandom_range(9) == 0) begin
          c.init = 1'b1;
          c.init_seq = INIT_SEQ_W'(own_init_seq++);
        end
        if (!c.init && c.ret_shared == 0) c.ret_shared = 1;
        // fields the egress fills itself
        c.hint = 8'($urandom);
        c.init_ack = 1'($urandom);
        c.init_ack_seq = 4'($urandom);
        cr_due <= 1'b1;
        cr <= c;
      end
      // returns or an INIT that a test presents, or withdraws
      if (cr_withdraw) begin
        cr_due <= 1'b0;
        cr_withdraw = 1'b0;
      end else if (cr_offer_valid) begin
        cr_due <= 1'b1;
        cr <= cr_offer;
        cr_offer_valid = 1'b0;
      end
    end
  end

  // ------------------------------------------------------------------
  // peer: link pacing, receive buffer model and credit returns
  int tx_ready_pct = 100;

  always @(posedge clk) begin
    if (!rst_n) begin
      tx_ready <= 1'b0;
    end else begin
      tx_ready <= ($urandom_range(99) < tx_ready_pct);
    end
  end

  typedef struct {
    int vc;
    bit pool;
    longint release_at;
  } held_t;
  held_t peer_buf[$];
  int peer_rsv[NUM_VCS];
  int peer_shared;
  int adv_rsv[NUM_VCS];
  int adv_shared;
  int cap_rsv[NUM_VCS];
  int cap_shared;
  int pend_rsv[NUM_VCS];
  int pend_shared;
  longint pend_since;
  bit peer_waiting;
  bit peer_inited;
  int peer_seq = 0;
  longint peer_init_at;
  bit peer_hold[NUM_VCS];
  int peer_release_max = 40;
  bit peer_returns_on = 1'b1;
  int peer_dropped = 0;
  bit peer_auto_repeat = 1'b1;

  typedef struct {
    ctrl_t  c;
    longint at;
  } pipe_t;
  pipe_t to_dut[$];

  // init seen at the dut input
  longint init_deliver_at = -100;
  int init_deliver_seq;
  bit init_answered = 1'b1;
  bit model_cr_ready = 1'b0;
  int restarts_expected = 0;
  int restarts_seen = 0;
  int last_hint = 0;
  longint last_hint_at = 0;

  int init_sends = 0;
  task automatic peer_send_ctrl(input ctrl_t c);
    if (c.init) init_sends++;
    to_dut.push_back('{c: c, at: cyc + LINK_DELAY});
  endtask

  function automatic ctrl_t init_flit(input int seq);
    ctrl_t c;
    c = '0;
    c.init = 1'b1;
    c.init_seq = INIT_SEQ_W'(seq);
    c.hint = 8'($urandom);
    for (int v = 0; v < NUM_VCS; v++) begin
      c.ret_rsv[v] = CREDIT_W'(peer_rsv[v]);
    end
    c.ret_shared = CREDIT_W'(peer_shared);
    return c;
  endfunction

  // peer ingress sends an init; with start_over (sequence 0) its buffer is
  // emptied first, otherwise it advertises what is free now and returns the
  // rest as the flits leave
  task automatic peer_init_seq(input int seq, input bit start_over, input int rsv_req,
                               input int rsv_rsp, input int rsv_ack, input int shared);
    if (start_over) begin
      peer_buf.delete();
      peer_rsv[REQ] = rsv_req;
      peer_rsv[RSP] = rsv_rsp;
      peer_rsv[ACK] = rsv_ack;
      peer_shared = shared;
      cap_rsv = peer_rsv;
      cap_shared = shared;
    end
    for (int v = 0; v < NUM_VCS; v++) begin
      adv_rsv[v]  = peer_rsv[v];
      pend_rsv[v] = 0;
    end
    adv_shared = peer_shared;
    pend_shared = 0;
    peer_seq = seq;
    peer_waiting = 1'b1;
    peer_inited = 1'b1;
    peer_init_at = cyc;
    peer_send_ctrl(init_flit(seq));
    // every packet in flight may be cut here
    for (int v = 0; v < NUM_DATA_VCS; v++) begin
      if (in_pkt[v]) begin
        void'(exp_q[v].pop_front());
        lost_pkts++;
      end
      in_pkt[v] = 1'b0;
      resync[v] = 1'b1;
    end
    ack_resync = 1'b1;
  endtask

  task automatic peer_init(input int rsv_req, input int rsv_rsp, input int rsv_ack,
                           input int shared);
    peer_init_seq(0, 1'b1, rsv_req, rsv_rsp, rsv_ack, shared);
  endtask

  task automatic peer_init_full();
    peer_init(RSV_FULL, RSV_FULL, RSV_FULL, SHARED_FULL);
  endtask

  // the waiting init again, with the space free now
  task automatic peer_repeat_init();
    peer_init_at = cyc;
    peer_send_ctrl(init_flit(peer_seq));
  endtask

  // after the init ack: a control flit without init, with the held returns
  task automatic peer_send_returns();
    ctrl_t c;
    c = '0;
    for (int v = 0; v < NUM_VCS; v++) begin
      c.ret_rsv[v] = CREDIT_W'(pend_rsv[v]);
      pend_rsv[v]  = 0;
    end
    c.ret_shared = CREDIT_W'(pend_shared);
    pend_shared = 0;
    c.hint = 8'($urandom);
    peer_send_ctrl(c);
  endtask

  // returns, at most one control flit a cycle towards the dut
  always @(posedge clk) begin
    if (!rst_n) begin
      rx_valid <= 1'b0;
      rx_ctrl  <= '0;
    end else begin
      rx_valid <= 1'b0;
      if ((to_dut.size() != 0) && (to_dut[0].at <= cyc)) begin
        pipe_t e;
        e = to_dut.pop_front();
        if (link_up) begin
          rx_valid <= 1'b1;
          rx_ctrl  <= e.c;
        end
      end
    end
  end

  // what the dut receives, and the egress state it implies
  bit model_applied = 1'b0;
  int model_applied_seq = 0;
  longint confirm_at = 0;
  longint last_rx_at = 0;
  always @(posedge clk) begin
    if (rst_n && rx_valid && link_seen) begin
      last_hint = int'(rx_ctrl.hint);
      last_hint_at = cyc;
      last_rx_at = cyc;
      if (rx_ctrl.init) begin
        if (rx_ctrl.init_seq == 0) restarts_expected++;
        if (!(model_applied && !model_cr_ready && rx_ctrl.init_seq != 0 &&
              int'(rx_ctrl.init_seq) == model_applied_seq)) begin
          model_applied = 1'b1;
          model_applied_seq = int'(rx_ctrl.init_seq);
          model_cr_ready = 1'b0;
        end
        init_deliver_at = cyc;
        init_deliver_seq = int'(rx_ctrl.init_seq);
        init_answered = 1'b0;
      end else if (model_applied && !model_cr_ready) begin
        model_cr_ready = 1'b1;
        confirm_at = cyc;
      end
    end
    // a link down also voids the INIT_ACK owed
    if (!link_seen) begin
      model_applied  = 1'b0;
      model_cr_ready = 1'b0;
      init_answered  = 1'b1;
    end
    if (rst_n && peer_restart) restarts_seen++;
  end

  // release of buffered flits and return of their credits
  always @(posedge clk) begin
    if (rst_n && link_up && peer_returns_on) begin
      int k;
      k = 0;
      while (k < peer_buf.size()) begin
        if ((peer_buf[k].release_at <= cyc) && !peer_hold[peer_buf[k].vc]) begin
          if ((pend_shared == 0) && (pend_rsv[0] + pend_rsv[1] + pend_rsv[2] == 0)) begin
            pend_since = cyc;
          end
          if (peer_buf[k].pool == POOL_RESERVED) begin
            pend_rsv[peer_buf[k].vc]++;
            peer_rsv[peer_buf[k].vc]++;
          end else begin
            pend_shared++;
            peer_shared++;
          end
          peer_buf.delete(k);
        end else begin
          k++;
        end
      end
      // returns are held while the init is unanswered
      if (!peer_waiting && (pend_shared + pend_rsv[0] + pend_rsv[1] + pend_rsv[2] >= CREDIT_RETURN_PENDING) ||
          (!peer_waiting && (pend_shared + pend_rsv[0] + pend_rsv[1] + pend_rsv[2] != 0) &&
           (cyc - pend_since >= longint'(CREDIT_RETURN_CYCLES)))) begin
        peer_send_returns();
      end
    end
    // an init that is not answered is repeated under its number
    if (rst_n && link_up && peer_auto_repeat && peer_waiting && (cyc - peer_init_at > INIT_REPEAT)) begin
      peer_repeat_init();
    end
  end

  // ------------------------------------------------------------------
  // flits on the link
  longint last_data_at[NUM_DATA_VCS];
  int ctrl_flits = 0;
  int pool_log[$];
  bit log_pools = 1'b0;
  longint first_out_at = -1;
  int out_flits = 0;
  longint out_last_at = 0;
  int out_gaps = 0;

  function automatic int find_head(input int vc, input logic [FLIT_W-1:0] data);
    for (int k = 0; k < exp_q[vc].size(); k++) begin
      if (exp_q[vc][k].on_link[0] == data) return k;
    end
    return -1;
  endfunction

  // a packet with a flit on the link before the init ack was abandoned or
  // dropped by the peer; every other queued packet must still arrive whole
  task automatic purge_seen();
    for (int v = 0; v < NUM_DATA_VCS; v++) begin
      int k;
      k = 0;
      while (k < exp_q[v].size()) begin
        if (exp_q[v][k].seen) begin
          exp_q[v].delete(k);
          lost_pkts++;
        end else begin
          k++;
        end
      end
      resync[v] = 1'b0;
    end
    begin
      int k;
      k = 0;
      while (k < ack_exp_q.size()) begin
        if (ack_exp_q[k].seen) ack_exp_q.delete(k);
        else k++;
      end
    end
    ack_resync = 1'b0;
  endtask

  task automatic check_ctrl(input logic [FLIT_W-1:0] data, input side_t side);
    ctrl_t c;
    bit has_returns;
    c = data[255:0];
    ctrl_flits++;
    if (data[FLIT_W-1:256] != '0 || c.rsvd != '0)
      fail("control flit has bits set outside its fields");
    if (c.hint != '0) fail("control flit carries a hint");
    if (side.head || side.tail || side.vc != 0 || side.pool != 0) fail("control flit sideband");
    has_returns = c.init || (c.ret_shared != 0) || (c.ret_rsv != '0);
    if (has_returns) begin
      if (ctrl_exp_q.size() == 0) begin
        fail("control flit with returns that were never taken");
      end else begin
        ctrl_exp_t e;
        e = ctrl_exp_q.pop_front();
        if (c.init != e.cr.init || c.init_seq != (e.cr.init ? e.cr.init_seq : 4'd0) ||
            c.ret_shared != e.cr.ret_shared || c.ret_rsv != e.cr.ret_rsv) begin
          fail("control flit does not carry the returns taken");
        end
        // the first control flit formed after an init is handled must answer it
        if (!init_answered && (e.at >= init_deliver_at + 2) && !c.init_ack) begin
          fail("control flit after an init does not carry the init ack");
        end
      end
    end else if (!c.init_ack) begin
      fail("empty control flit");
    end
    if (c.init_ack) begin
      if (!init_answered && int'(c.init_ack_seq) == init_deliver_seq) init_answered = 1'b1;
      if (peer_waiting && int'(c.init_ack_seq) == peer_seq) begin
        peer_waiting = 1'b0;
        purge_seen();
        peer_send_returns();
      end
    end else if (c.init_ack_seq != 0) begin
      fail("init ack number without the flag");
    end
  endtask

  task automatic check_ack(input logic [FLIT_W-1:0] data, input side_t side);
    int k;
    if (side.head != 1'b1 || side.tail != 1'b1) fail("ack flit sideband");
    if (data[FLIT_W-1:288] != '0) fail("ack flit has bits set above the crc");
    if (data[287:256] != tb_crc(data[255:0])) fail("ack flit crc");
    k = -1;
    for (int i = 0; i < ack_exp_q.size(); i++) begin
      if (ack_exp_q[i].fields == data[255:0]) begin
        k = i;
        break;
      end
    end
    if (k < 0) begin
      fail("ack flit not expected");
      return;
    end
    for (int i = 0; i < k; i++) begin
      if (!ack_resync || !ack_exp_q[0].seen) fail("ack record lost");
      void'(ack_exp_q.pop_front());
    end
    void'(ack_exp_q.pop_front());
    ack_resync = 1'b0;
    delivered_acks++;
  endtask

  task automatic check_data(input logic [FLIT_W-1:0] data, input side_t side);
    int v;
    v = int'(side.vc);
    if (!in_pkt[v]) begin
      int k;
      if (!side.head) begin
        fail($sformatf("vc %0d body flit where a head was due", v));
        return;
      end
      k = find_head(v, data);
      if (k < 0) begin
        fail($sformatf("vc %0d head of an unknown or discarded packet", v));
        return;
      end
      for (int i = 0; i < k; i++) begin
        if (!resync[v] || !exp_q[v][0].seen) begin
          fail($sformatf("vc %0d packet %0d lost", v, exp_q[v][0].serial));
        end
        void'(exp_q[v].pop_front());
        lost_pkts++;
      end
      resync[v]  = 1'b0;
      in_pkt[v]  = 1'b1;
      cur_idx[v] = 0;
    end
    if (data != exp_q[v][0].on_link[cur_idx[v]]) begin
      fail($sformatf("vc %0d packet %0d flit %0d data", v, exp_q[v][0].serial, cur_idx[v]));
    end
    if (side.head != (cur_idx[v] == 0) || side.tail != (cur_idx[v] == exp_q[v][0].len - 1)) begin
      fail($sformatf(
           "vc %0d packet %0d flit %0d head or tail bit", v, exp_q[v][0].serial, cur_idx[v]));
    end
    if (side.head && data[287:256] != tb_crc(data[255:0])) fail("header crc");
    cur_idx[v]++;
    delivered_flits[v]++;
    if (cur_idx[v] == exp_q[v][0].len) begin
      void'(exp_q[v].pop_front());
      in_pkt[v] = 1'b0;
      delivered_pkts++;
    end
  endtask

  // flit dropped by the peer while its init is unanswered
  task automatic mark_seen(input logic [FLIT_W-1:0] data, input side_t side);
    if (int'(side.vc) == ACK) begin
      for (int i = 0; i < ack_exp_q.size(); i++) begin
        if (ack_exp_q[i].fields == data[255:0]) ack_exp_q[i].seen = 1'b1;
      end
    end else if (side.head) begin
      int k;
      k = find_head(int'(side.vc), data);
      if (k >= 0) exp_q[int'(side.vc)][k].seen = 1'b1;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && tx_valid && tx_ready && link_up && link_seen) begin
      if (tx_side.ctrl) begin
        check_ctrl(tx_data, tx_side);
      end else if (!peer_inited) begin
        fail("data flit before any init");
      end else if (peer_waiting) begin
        peer_dropped++;
        mark_seen(tx_data, tx_side);
      end else begin
        int v;
        v = int'(tx_side.vc);
        if (v >= NUM_VCS) begin
          fail("flit on an unknown vc");
        end else begin
          if (!model_cr_ready || cyc < confirm_at + 3)
            fail("data flit before the init was confirmed");
          // the peer stores the flit in the pool it was sent on
          if (tx_side.pool == POOL_RESERVED) begin
            if (peer_rsv[v] == 0) fail($sformatf("vc %0d reserved credit overrun", v));
            else peer_rsv[v]--;
          end else begin
            if (peer_shared == 0) fail("shared credit overrun");
            else peer_shared--;
          end
          peer_buf.push_back('{vc: v, pool: tx_side.pool,
                             release_at: cyc + longint'($urandom_range(peer_release_max, 1))});
          if (log_pools) pool_log.push_back(v * 2 + int'(tx_side.pool));
          if (first_out_at < 0) first_out_at = cyc;
          if (out_flits != 0 && cyc != out_last_at + 1) out_gaps++;
          out_flits++;
          out_last_at = cyc;
          if (v == ACK) check_ack(tx_data, tx_side);
          else check_data(tx_data, tx_side);
        end
      end
    end
  end

  // nothing is offered while the link is down, from the cycle in which it falls
  always @(posedge clk) begin
    if (rst_n && tx_valid && !(link_up && run)) begin
      fail($sformatf("flit offered while the link is down, taken %0d", tx_ready));
    end
  end

  // flits taken while a test watches
  bit watch_on = 1'b0;
  typedef struct {
    logic [FLIT_W-1:0] data;
    side_t side;
  } watch_t;
  watch_t watch_q[$];
  always @(posedge clk) begin
    if (rst_n && watch_on && tx_valid && tx_ready)
      watch_q.push_back('{data: tx_data, side: tx_side});
  end

  // a link down throws away everything queued in the dut
  int discards_expected = 0;
  int discards_seen = 0;
  always @(posedge clk) begin
    if (rst_n && cnt.discard) discards_seen++;
    if (rst_n && alloc_valid && !link_seen) discards_expected++;
    if (rst_n && !link_seen) begin
      discards_expected += exp_q[0].size() + exp_q[1].size();
      for (int v = 0; v < NUM_DATA_VCS; v++) begin
        exp_q[v].delete();
        in_pkt[v] = 1'b0;
        resync[v] = 1'b0;
      end
      ack_exp_q.delete();
      ctrl_exp_q.delete();
    end
  end

  // status checks
  longint link_change_at = 0;
  bit link_seen_d = 1'b0;
  always @(posedge clk) begin
    link_seen_d <= link_seen;
    if (link_seen != link_seen_d) link_change_at = cyc;
    if (!link_seen) last_hint = 0;
    if (rst_n && link_seen && (cyc > last_hint_at + 3) && (cyc > link_change_at + 3) &&
        (int'(hint) != last_hint)) begin
      fail($sformatf("hint %0d, last received %0d", hint, last_hint));
    end
    if (rst_n && (cr_ready != model_cr_ready) && (cyc > last_rx_at + 3) &&
        (cyc > link_change_at + 3)) begin
      fail("credits ready flag");
    end
  end

  // ------------------------------------------------------------------
  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  // idle for a few cycles in a row, so that a handshake in flight is counted
  task automatic wait_idle(input int limit);
    int n;
    int calm;
    n = 0;
    calm = 0;
    while (calm < 8 && n < limit) begin
      @(posedge clk);
      n++;
      if ((exp_q[0].size() + exp_q[1].size() + ack_exp_q.size()) != 0 || engine_busy ||
          tx_valid || ackrec_valid) begin
        calm = 0;
      end else begin
        calm++;
      end
    end
    if (n >= limit) fail("traffic did not drain");
  endtask

  task automatic wait_init_done();
    int n;
    n = 0;
    while ((peer_waiting || !cr_ready) && n < 4000) begin
      @(posedge clk);
      n++;
    end
    if (n >= 4000) fail("init handshake did not finish");
  endtask

  task automatic quiet_all();
    ack_pct = 0;
    cr_pct  = 0;
  endtask

  // ------------------------------------------------------------------
  // tests
  task automatic test_crc_self();
    logic [7:0] data[];
    data = new[9];
    for (int i = 0; i < 9; i++) data[i] = 8'h31 + 8'(i);
    if (crc_bytes(data, 9) != 32'h0376_E6E7) fail("testbench crc does not give the check value");
  endtask

  task automatic test_no_init();
    longint t;
    // queued data must wait for credits
    fork
      begin
        wait_cr_ready = 1'b0;
        send_pkt(REQ, 3, t);
        send_pkt(RSP, 2, t);
        wait_cr_ready = 1'b1;
      end
    join
    wait_cycles(60);
    if (cr_ready) fail("credits ready without an init");
    if (depth != 5) fail($sformatf("depth %0d with five flits queued", depth));
  endtask

  // reserved credits go first, then shared; counters are set by the init
  function automatic string pools_of(input int vc);
    string out;
    out = "";
    foreach (pool_log[i]) begin
      if (pool_log[i] / 2 == vc) out = {out, (pool_log[i] % 2 == 0) ? "R" : "S"};
    end
    return out;
  endfunction

  task automatic test_pool_order();
    longint t;
    for (int v = 0; v < NUM_VCS; v++) peer_hold[v] = 1'b1;
    log_pools = 1'b1;
    pool_log.delete();
    // the packets queued before the init go first
    peer_init(3, 2, 1, 2);
    wait_init_done();
    send_pkt(REQ, 6, t);
    wait_cycles(60);
    if (pools_of(REQ) != "RRRSS" || pools_of(RSP) != "RR") begin
      fail($sformatf("pool order %s %s", pools_of(REQ), pools_of(RSP)));
    end
    if (missing != 7) fail($sformatf("missing %0d after seven spent", missing));
    // one return of everything, reserved goes first again
    for (int v = 0; v < NUM_VCS; v++) peer_hold[v] = 1'b0;
    wait_idle(500);
    for (int v = 0; v < NUM_VCS; v++) peer_hold[v] = 1'b1;
    if (pools_of(REQ) != "RRRSSRRRS")
      fail($sformatf("pool order after a return %s", pools_of(REQ)));
    wait_cycles(100);
    send_pkt(RSP, 3, t);
    wait_cycles(60);
    if (pools_of(RSP) != "RRRRS") fail($sformatf("response pool order %s", pools_of(RSP)));
    for (int v = 0; v < NUM_VCS; v++) peer_hold[v] = 1'b0;
    wait_idle(500);
    log_pools = 1'b0;
  endtask

  task automatic test_latency();
    longint t;
    tx_ready_pct = 100;
    wait_idle(500);
    wait_cycles(40);
    first_out_at = -1;
    send_pkt(REQ, 1, t);
    wait_cycles(10);
    // sampled one edge after the cycle the flit is on the port
    if (first_out_at < 0 || first_out_at - t - 1 > LATENCY_LIMIT) begin
      fail($sformatf("head latency %0d cycles", first_out_at - t - 1));
    end
    $display("head flit latency %0d cycles", first_out_at - t - 1);
    wait_idle(200);
  endtask

  task automatic test_throughput();
    longint t;
    tx_ready_pct = 100;
    wait_idle(500);
    wait_cycles(40);
    out_flits = 0;
    out_gaps  = 0;
    send_pkt(RSP, 65, t);
    wait_idle(400);
    if (out_flits != 65 || out_gaps != 0) begin
      fail($sformatf("65-flit packet out in %0d flits with %0d gaps", out_flits, out_gaps));
    end
  endtask

  // an ack record overtakes queued data
  task automatic test_ack_first();
    longint t;
    int req_before;
    int acks_before;
    tx_ready_pct = 0;
    wait_idle(500);
    fork
      send_pkt(REQ, 40, t);
    join_none
    wait_cycles(30);
    req_before = delivered_flits[REQ];
    acks_before = delivered_acks;
    ack_pct = 100;
    wait_cycles(1);
    ack_pct = 0;
    wait_cycles(5);
    tx_ready_pct = 100;
    for (int n = 0; n < 500; n++) begin
      if (delivered_acks != acks_before || delivered_flits[REQ] - req_before >= 40) break;
      @(posedge clk);
    end
    if (delivered_acks == acks_before) fail("ack record not sent");
    if (delivered_flits[REQ] - req_before > int'(LATENCY_LIMIT)) begin
      fail($sformatf("%0d request flits went ahead of an ack", delivered_flits[REQ] - req_before));
    end
    wait_idle(500);
  endtask

  // responses go while requests have no credit
  task automatic test_rsp_passes_req();
    longint t;
    int rsp_before;
    tx_ready_pct = 100;
    wait_idle(500);
    wait_cycles(100);
    peer_hold[REQ] = 1'b1;
    peer_init(1, RSV_FULL, RSV_FULL, 0);
    wait_init_done();
    send_pkt(REQ, 64, t);
    send_pkt(REQ, 63, t);
    wait_cycles(20);
    if (room[REQ] > 1)
      fail($sformatf("request room %0d with requests holding their share", room[REQ]));
    if (room[RSP] < 8'(EGRESS_RSP_RESERVE)) fail($sformatf("response room %0d", room[RSP]));
    rsp_before = delivered_flits[RSP];
    send_pkt(RSP, 65, t);
    send_pkt(RSP, 20, t);
    wait_cycles(300);
    if (delivered_flits[RSP] - rsp_before != 85) begin
      fail($sformatf(
           "responses stuck behind requests: %0d of 85 flits", delivered_flits[RSP] - rsp_before));
    end
    peer_hold[REQ] = 1'b0;
    // a fresh init restores the request credits
    peer_init_full();
    wait_init_done();
    wait_idle(2000);
  endtask

  // the peer restarts mid-packet
  task automatic test_restart(input int runs);
    longint t;
    for (int r = 0; r < runs; r++) begin
      tx_ready_pct = 70;
      fork
        begin
          send_pkt(REQ, 65, t);
          send_pkt(RSP, 30, t);
          send_pkt(REQ, 5, t);
        end
        begin
          wait_cycles(20 + $urandom_range(60));
          peer_init_full();
        end
      join
      wait_init_done();
      wait_idle(3000);
    end
  endtask

  // the first init is lost on a link that is not yet up at this end
  task automatic test_init_repeat();
    longint t;
    int start_seq;
    link_up = 1'b0;
    wait_cycles(5);
    start_seq = init_sends;
    peer_auto_repeat = 1'b0;
    link_up = 1'b1;
    peer_init_full();
    wait_cycles(2);
    link_up = 1'b0;
    wait_cycles(int'(LINK_DELAY) + 10);
    link_up = 1'b1;
    peer_auto_repeat = 1'b1;
    wait_init_done();
    if (init_sends - start_seq < 2) fail("init was not repeated");
    send_pkt(RSP, 4, t);
    wait_idle(1000);
  endtask

  // a fresh init under a nonzero number, repeated with more space before its
  // ack is back: the repeat must change nothing
  task automatic test_fresh_init();
    longint t;
    int restarts_before;
    int space_before;
    tx_ready_pct = 100;
    peer_release_max = 150;
    wait_idle(2000);
    send_pkt(REQ, 40, t);
    send_pkt(RSP, 30, t);
    wait_cycles(10);
    restarts_before = restarts_seen;
    peer_init_seq(5, 1'b0, 0, 0, 0, 0);
    space_before = peer_shared + peer_rsv[0] + peer_rsv[1] + peer_rsv[2];
    for (int n = 0; n < 500; n++) begin
      if (peer_shared + peer_rsv[0] + peer_rsv[1] + peer_rsv[2] != space_before) break;
      @(posedge clk);
    end
    if (peer_shared + peer_rsv[0] + peer_rsv[1] + peer_rsv[2] == space_before) begin
      fail("no flit left the peer while its init waited");
    end
    peer_repeat_init();
    send_pkt(REQ, 20, t);
    wait_init_done();
    wait_idle(3000);
    if (restarts_seen != restarts_before) fail("a nonzero init signalled a peer restart");
    peer_release_max = 40;
  endtask

  // link down with everything busy
  task automatic test_link_down();
    longint t;
    int seen_before;
    int expected_before;
    seen_before = discards_seen;
    expected_before = discards_expected;
    tx_ready_pct = 50;
    ack_pct = 30;
    fork
      begin
        send_pkt(REQ, 30, t);
        send_pkt(RSP, 30, t);
        wait_cr_ready = 1'b0;
        gap_pct = 30;
        send_pkt(REQ, 65, t);
        gap_pct = 0;
        wait_cr_ready = 1'b1;
      end
      begin
        wait_cycles(70);
        link_up = 1'b0;
      end
    join
    ack_pct = 0;
    wait_cycles(5);
    if (cr_ready || depth != 0 || missing != 0) fail("state left after a link down");
    if (room[REQ] != 8'(EGRESS_FLITS - EGRESS_RSP_RESERVE) || room[RSP] != 8'(EGRESS_FLITS) ||
        rsp_spare != 8'(EGRESS_RSP_RESERVE)) begin
      fail("room not restored after a link down");
    end
    // a packet offered while the link is down is taken and dropped
    wait_cr_ready = 1'b0;
    send_pkt(RSP, 10, t);
    wait_cr_ready = 1'b1;
    wait_cycles(20);
    if (tx_valid) fail("flit offered while the link is down");
    // a packet whose tail was already formed may still count as sent
    if (discards_seen - seen_before > discards_expected - expected_before ||
        discards_seen - seen_before < discards_expected - expected_before - 3) begin
      fail($sformatf(
           "%0d discards counted, %0d expected",
           discards_seen - seen_before,
           discards_expected - expected_before
           ));
    end
    $display("link down discarded %0d packets", discards_seen - seen_before);
    // a packet allocated in the last flush cycle, as the link comes up, is
    // dropped and counted once
    seen_before = discards_seen;
    expected_before = discards_expected;
    wait_cr_ready = 1'b0;
    fork
      send_pkt(RSP, 3, t);
      begin
        @(posedge clk);
        link_up <= 1'b1;
      end
    join
    wait_cr_ready = 1'b1;
    wait_cycles(10);
    if (discards_expected - expected_before != 1 || discards_seen - seen_before != 1) begin
      fail($sformatf(
           "packet allocated as the link came up: %0d discards counted, %0d expected",
           discards_seen - seen_before,
           discards_expected - expected_before
           ));
    end
    if (depth != 0 || room[REQ] != 8'(EGRESS_FLITS - EGRESS_RSP_RESERVE) ||
        room[RSP] != 8'(EGRESS_FLITS) || rsp_spare != 8'(EGRESS_RSP_RESERVE)) begin
      fail("packet allocated as the link came up was kept");
    end
    wait_cycles(3);
    peer_init_full();
    wait_init_done();
    send_pkt(REQ, 2, t);
    wait_idle(1000);
  endtask

  // the link falls in the middle of a 65-flit packet taken at full rate
  task automatic test_link_fall();
    longint t;
    int start_flits;
    tx_ready_pct = 100;
    quiet_all();
    wait_idle(2000);
    start_flits = delivered_flits[RSP];
    watch_q.delete();
    fork
      send_pkt(RSP, 65, t);
      begin
        while (delivered_flits[RSP] - start_flits < 20) @(posedge clk);
        link_up  = 1'b0;
        watch_on = 1'b1;
        wait_cycles(40);
        watch_on = 1'b0;
      end
    join
    if (watch_q.size() != 0) fail($sformatf("%0d flits taken after the link fell", watch_q.size()));
    link_up = 1'b1;
    wait_cycles(3);
    peer_init_full();
    wait_init_done();
    send_pkt(REQ, 3, t);
    wait_idle(2000);
  endtask

  // A drop of one cycle in the middle of a packet, with an INIT of the peer
  // answered by a control flit in flight and returns due. Nothing from before
  // the drop follows it, and the first flit after it is the own INIT of
  // sequence 0.
  task automatic test_link_blip();
    longint t;
    ctrl_t  c;
    tx_ready_pct = 100;
    quiet_all();
    wait_idle(2000);
    watch_q.delete();
    fork
      send_pkt(RSP, 65, t);
      begin
        wait_cycles(15);
        peer_init_seq(9, 1'b0, 0, 0, 0, 0);
        forever begin
          @(posedge clk);
          if (rx_valid && rx_ctrl.init && rx_ctrl.init_seq == 4'd9) break;
        end
        c = '0;
        c.ret_shared = 9'd5;
        cr_offer = c;
        cr_offer_valid = 1'b1;
        wait_cycles(2);
        link_up = 1'b0;
        watch_on = 1'b1;
        cr_withdraw = 1'b1;
        @(posedge clk);
        link_up = 1'b1;
        wait_cycles(2);
        c = '0;
        c.init = 1'b1;
        cr_offer = c;
        cr_offer_valid = 1'b1;
        wait_cycles(30);
        watch_on = 1'b0;
      end
    join
    if (watch_q.size() == 0) begin
      fail("nothing sent after a drop of one cycle");
    end else begin
      c = watch_q[0].data[255:0];
      if (!watch_q[0].side.ctrl || !c.init || c.init_seq != 0 || c.init_ack) begin
        fail($sformatf(
             "first flit after a drop of one cycle: ctrl %0d init %0d seq %0d ack %0d",
             watch_q[0].side.ctrl,
             c.init,
             c.init_seq,
             c.init_ack
             ));
      end
      if (watch_q.size() != 1) begin
        fail($sformatf(
             "%0d flits sent after a drop of one cycle, the INIT alone expected", watch_q.size()));
      end
    end
    peer_init_full();
    wait_init_done();
    send_pkt(REQ, 3, t);
    wait_idle(2000);
  endtask

  // random traffic
  task automatic test_random(input int packets, input bit with_events);
    longint t;
    int done_pkts;
    ack_pct = 5;
    cr_pct = 3;
    tx_ready_pct = 68;
    peer_release_max = 60;
    done_pkts = 0;
    fork
      begin
        for (int i = 0; i < packets; i++) begin
          int len;
          int vc;
          vc = ($urandom_range(99) < 50) ? RSP : REQ;
          case ($urandom_range(
              3
          ))
            0: len = 1;
            1: len = 2;
            2: len = $urandom_range(16, 3);
            default: len = $urandom_range(65, 17);
          endcase
          gap_pct = ($urandom_range(3) == 0) ? 20 : 0;
          if ($urandom_range(7) == 0)
            send_pair(vc, (len < 65) ? len + 1 : len, 1 - vc, $urandom_range(12, 1));
          else send_pkt(vc, len, t);
          done_pkts++;
        end
        gap_pct = 0;
      end
      begin
        if (with_events) begin
          while (done_pkts < packets) begin
            wait_cycles($urandom_range(1500, 500));
            if (done_pkts >= packets) break;
            case ($urandom_range(
                2
            ))
              0: peer_init_full();
              1: tx_ready_pct = $urandom_range(100, 10);
              default: begin
                link_up = 1'b0;
                wait_cycles($urandom_range(20, 2));
                link_up = 1'b1;
                wait_cycles(3);
                peer_init_full();
              end
            endcase
          end
        end
      end
    join
    quiet_all();
    tx_ready_pct = 100;
    wait_init_done();
    wait_idle(5000);
  endtask

  // every pool must give back exactly what the init advertised
  task automatic test_conservation();
    longint t;
    int n;
    quiet_all();
    tx_ready_pct = 100;
    wait_idle(5000);
    n = 0;
    while ((peer_buf.size() != 0 || to_dut.size() != 0 || missing != 0) && n < 2000) begin
      @(posedge clk);
      n++;
    end
    wait_cycles(20);
    if (missing != 0) begin
      fail($sformatf("%0d credits missing at rest", missing));
      $display("peer_buf %0d to_dut %0d pend %p %0d peer_rsv %p shared %0d adv %p %0d waiting %0d",
               peer_buf.size(), to_dut.size(), pend_rsv, pend_shared, peer_rsv, peer_shared,
               adv_rsv, adv_shared, peer_waiting);
      foreach (peer_buf[i])
      $display(
          "held vc %0d pool %0d at %0d hold %p",
          peer_buf[i].vc,
          peer_buf[i].pool,
          peer_buf[i].release_at,
          peer_hold
      );
    end
    if (depth != 0) fail($sformatf("depth %0d at rest", depth));
    for (int v = 0; v < NUM_VCS; v++) begin
      if (peer_rsv[v] != cap_rsv[v]) fail($sformatf("peer vc %0d reserve not returned", v));
    end
    if (peer_shared != cap_shared) fail("peer shared space not returned");
    // spend everything with returns held
    for (int v = 0; v < NUM_VCS; v++) peer_hold[v] = 1'b1;
    for (int i = 0; i < 4; i++) send_pkt(REQ, 65, t);
    send_pkt(RSP, 40, t);
    ack_pct = 100;
    wait_cycles(60);
    ack_pct = 0;
    wait_cycles(400);
    for (int v = 0; v < NUM_VCS; v++) begin
      if (peer_rsv[v] != 0)
        fail($sformatf("vc %0d reserved credits left unused: %0d", v, peer_rsv[v]));
    end
    if (peer_shared != 0) fail($sformatf("shared credits left unused: %0d", peer_shared));
    if (int'(missing) != adv_shared + adv_rsv[0] + adv_rsv[1] + adv_rsv[2]) begin
      fail($sformatf("missing %0d with every credit spent", missing));
    end
    for (int v = 0; v < NUM_VCS; v++) peer_hold[v] = 1'b0;
    wait_idle(5000);
  endtask

  // reset in mid-traffic, and an access in the first cycle after it
  task automatic test_reset();
    longint t;
    tx_ready_pct = 70;
    ack_pct = 10;
    fork
      send_pkt(RSP, 50, t);
    join_none
    wait_cycles(30);
    rst_n = 1'b0;
    run = 1'b0;
    link_up = 1'b0;
    engine_abort = 1'b1;
    ack_pct = 0;
    wait_cycles(5);
    alloc_valid <= 1'b0;
    wr_valid <= 1'b0;
    wait (!engine_busy);
    engine_abort = 1'b0;
    to_dut.delete();
    peer_buf.delete();
    drv_q.delete();
    peer_inited  = 1'b0;
    peer_waiting = 1'b0;
    for (int v = 0; v < NUM_DATA_VCS; v++) begin
      exp_q[v].delete();
      in_pkt[v] = 1'b0;
    end
    ack_exp_q.delete();
    ctrl_exp_q.delete();
    // out of reset with i_run low and an ack record offered from the first cycle
    @(negedge clk);
    rst_n   = 1'b1;
    link_up = 1'b1;
    ack_pct = 100;
    for (int i = 0; i < 20; i++) begin
      @(negedge clk);
      if (ackrec_ready !== 1'b0 || tx_valid !== 1'b0 || cr_ready !== 1'b0 || depth !== 8'd0 ||
          cr_sent !== 1'b0) begin
        fail("state while i_run is low after reset");
      end
    end
    ack_pct = 0;
    run = 1'b1;
    wait_cycles(3);
    if (ack_exp_q.size() != 1) fail("ack record offered before i_run not taken once");
    wait_cycles(4);
    peer_init_full();
    wait_init_done();
    send_pkt(REQ, 3, t);
    wait_idle(1000);
  endtask

  string test_name;

  initial begin
    cfg = '0;
    cfg.local_nid = LOCAL_NID;
    run = 1'b0;
    link_up = 1'b0;
    alloc_valid = 1'b0;
    alloc_vc = '0;
    alloc_flits = '0;
    wr_valid = 1'b0;
    wr_data = '0;
    wr_side = '0;
    peer_waiting = 1'b0;
    peer_inited = 1'b0;
    for (int v = 0; v < NUM_VCS; v++) peer_hold[v] = 1'b0;
    for (int v = 0; v < NUM_DATA_VCS; v++) begin
      in_pkt[v] = 1'b0;
      resync[v] = 1'b0;
      delivered_flits[v] = 0;
    end
    ack_resync = 1'b0;
    repeat (8) @(posedge clk);
    rst_n = 1'b1;
    repeat (20) @(posedge clk);
    run = 1'b1;
    link_up = 1'b1;
    repeat (4) @(posedge clk);

    if (!$value$plusargs("test=%s", test_name)) test_name = "egress";
    if (test_name == "link_fall" || test_name == "link_blip") begin
      peer_init_full();
      wait_init_done();
      if (test_name == "link_fall") test_link_fall();
      else test_link_blip();
      if (errors == 0 && delivered_pkts > 0) $display("TEST PASSED");
      else $display("FAIL %0d errors, %0d packets delivered", errors, delivered_pkts);
      $finish;
    end

    test_crc_self();
    $display("test no_init at %0d", cyc);
    test_no_init();
    $display("test pool_order at %0d", cyc);
    test_pool_order();
    $display("test latency at %0d", cyc);
    peer_init_full();
    wait_init_done();
    test_latency();
    $display("test throughput at %0d", cyc);
    test_throughput();
    $display("test ack_first at %0d", cyc);
    test_ack_first();
    $display("test rsp_passes_req at %0d", cyc);
    test_rsp_passes_req();
    $display("test restart at %0d", cyc);
    test_restart(6);
    $display("test init_repeat at %0d", cyc);
    test_init_repeat();
    $display("test fresh_init at %0d", cyc);
    test_fresh_init();
    test_conservation();
    $display("test link_down at %0d", cyc);
    test_link_down();
    $display("test link_fall at %0d", cyc);
    test_link_fall();
    $display("test link_blip at %0d", cyc);
    test_link_blip();
    $display("test random at %0d", cyc);
    test_random(2000, 1'b0);
    test_random(3000, 1'b1);
    $display("test conservation at %0d", cyc);
    test_conservation();
    $display("test reset at %0d", cyc);
    test_reset();
    test_random(100, 1'b0);
    test_conservation();

    wait (adapt_done);
    if (restarts_seen != restarts_expected) begin
      fail($sformatf("%0d peer restarts signalled, %0d expected", restarts_seen, restarts_expected
           ));
    end
    $display(
        "packets delivered %0d, lost at restarts %0d, acks %0d, control flits %0d, dropped by peer %0d",
        delivered_pkts, lost_pkts, delivered_acks, ctrl_flits, peer_dropped);
    if (delivered_pkts < 500) fail("too few packets delivered");
    errors += adapt_errors;
    $display("cycles %0d", cyc);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("FAIL %0d errors", errors);
    end
    $finish;
  end

  // watchdog
  always @(posedge clk) begin
    if (cyc > MAX_CYCLES) begin
      $display("FAIL timeout after %0d cycles", cyc);
      $finish;
    end
  end

endmodule
