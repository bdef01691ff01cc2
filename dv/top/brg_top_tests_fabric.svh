  // faults of the fabric toward the ingress, credits the fabric gives, and matching at the
  // edges of the context range
  localparam int FB_CTX = 110;
  localparam int FB_CTXS = 8;

  function brg_pkt fb_data(int src, int stream, int cls, int len, int kind = FAULT_NONE,
                           int keep = 1);
    brg_pkt p;
    p = env.send(src, stream, 1 - src, cls, 0, len);
    fb_mark(p, kind, keep);
    return p;
  endfunction

  function brg_pkt fb_msg(int src, int stream, int cls, int ctx, bit [23:0] rank,
                          bit [31:0] tag, int len, int kind = FAULT_NONE, int keep = 1);
    send_t c;
    brg_pkt p;
    c = env.cmd_of(1 - src, cls, 0, len, OPC_MSG, 16'(ctx), rank, tag);
    p = env.send_cmd(src, stream, c);
    fb_mark(p, kind, keep);
    return p;
  endfunction

  function void fb_mark(brg_pkt p, int kind, int keep);
    if (kind == FAULT_NONE) return;
    env.fab.fault_kind[p.serial] = kind;
    env.fab.fault_keep[p.serial] = keep;
  endfunction

  // wait until the fabric has applied n more faults of a kind
  task fb_wait_fault(int kind, int n, int limit = 20000);
    int target;
    int waited;
    target = env.fab.faults_applied[kind] + n;
    waited = 0;
    while (env.fab.faults_applied[kind] < target && waited < limit) begin
      env.wait_cycles(10);
      waited += 10;
    end
    need(env.fab.faults_applied[kind] >= target, $sformatf(
         "fault %0d applied %0d times, %0d expected", kind, env.fab.faults_applied[kind], target));
  endtask

  task fb_wait_delivered(brg_pkt p, int limit = 40000);
    int waited;
    waited = 0;
    while (!p.delivered && waited < limit) begin
      env.wait_cycles(10);
      waited += 10;
    end
    need(p.delivered, $sformatf("%s not delivered in %0d cycles", p.describe(), limit));
  endtask

  // wait until a cut packet is left open on a VC of a link, and when given, until it is p
  task fb_wait_cut(brg_fab_link l, int vc, brg_pkt p = null);
    int waited;
    waited = 0;
    while (!(l.open_cut[vc] && fb_cut_on(l, p)) && waited < 20000) begin
      env.wait_cycles(5);
      waited += 5;
    end
    need(l.open_cut[vc], $sformatf("%s: no cut packet open on VC %0d", l.name(), vc));
    if (p != null) need(fb_cut_on(l, p), $sformatf("%s was not cut on %s", p.describe(), l.name()));
  endtask

  function bit fb_cut_on(brg_fab_link l, brg_pkt p);
    if (p == null) return 1;
    foreach (l.cut_pkts[i]) if (l.cut_pkts[i] == p) return 1;
    return 0;
  endfunction

  // every port counter of both instances against what the fabric sent and took
  task fb_check_counters();
    bit [31:0] data;
    bit [15:0] offsets[9] = '{PC_RX_PKT, PC_RX_ACK, PC_CRC_ERR, PC_NID_ERR, PC_FRAMING,
                              PC_OVERRUN, PC_TX_PKT, PC_TX_ACK, PC_TX_CTRL};
    string names[9] = '{"RX_PKT", "RX_ACK", "CRC_ERR", "NID_ERR", "FRAMING", "OVERRUN",
                        "TX_PKT", "TX_ACK", "TX_CTRL"};
    env.wait_cycles(3000);
    for (int i = 0; i < 2; i++) begin
      for (int p = 0; p < M_PORTS; p++) begin
        brg_fab_link l;
        longint want[9];
        l = env.fab.link[i][p];
        want = '{l.sent_heads, l.sent_acks, l.sent_crc, l.sent_nid, l.sent_framing, 0,
                 l.heads_from_dut, l.acks_from_dut, l.ctrl_from_dut};
        for (int k = 0; k < 9; k++) begin
          env.read_ok(i, port_reg(p, int'(offsets[k])), data);
          need(longint'(data) == want[k], $sformatf(
               "inst %0d port %0d: %s reads %0d, the fabric counted %0d", i, p, names[k], data,
               want[k]));
        end
      end
    end
  endtask

  // a message must have been delivered with this status and, when not zero, this handle
  function void fb_expect(brg_pkt p, bit [2:0] status, bit [31:0] handle, string what);
    need(p.delivered && p.seen_status == status && (handle == 0 || p.seen_handle == handle),
         $sformatf(
         "%s: delivered %0d status %0d handle %h, expected status %0d handle %h",
         what,
         p.delivered,
         p.seen_status,
         p.seen_handle,
         status,
         handle
         ));
  endfunction

  // packets that the tests cut or left without a head must have reached the host so
  function void fb_expect_framed(brg_pkt p, string what);
    need(p.delivered && p.framing && p.outcome == OUT_TIMEOUT, $sformatf(
         "%s: delivered %0d framing %0d outcome %0d, expected a framing delivery and a TIMEOUT",
         what, p.delivered, p.framing, p.outcome));
  endfunction

  function void fb_expect_lost(brg_pkt p, string what);
    need(!p.delivered && p.outcome == OUT_TIMEOUT, $sformatf(
         "%s: delivered %0d outcome %0d, expected no delivery and a TIMEOUT", what, p.delivered,
         p.outcome));
  endfunction

  task fb_settle_commands(int i);
    int waited;
    waited = 0;
    while (waited < 50000 && (env.cmd[i].queue.size() > 0 || env.cmd[i].valid)) begin
      env.wait_cycles(10);
      waited += 10;
    end
    need(waited < 50000, "receive commands not taken");
    env.wait_cycles(400);
  endtask

  // free space the fabric gives in an INIT: every VC gets at least ten credits
  function void fb_draw_caps(brg_fab_link l);
    int rsv_choices[5] = '{0, 1, 2, 5, 16};
    int sh_choices[5] = '{0, 9, 17, 64, 208};
    l.cap_sh = sh_choices[$urandom_range(4)];
    for (int v = 0; v < M_VCS; v++)
      do l.cap_rsv[v] = rsv_choices[$urandom_range(4)]; while (l.cap_rsv[v] + l.cap_sh < 10);
  endfunction

  function void fb_default_caps(brg_fab_link l);
    for (int v = 0; v < M_VCS; v++) l.cap_rsv[v] = M_RSV_CREDITS;
    l.cap_sh = M_SHARED_CREDITS;
  endfunction

  function string fb_caps(brg_fab_link l);
    return $sformatf("%s gives reserved %0d/%0d/%0d shared %0d", l.name(), l.cap_rsv[0],
                     l.cap_rsv[1], l.cap_rsv[2], l.cap_sh);
  endfunction

  // a fresh INIT on every link of an instance, and the handshakes finished
  task fb_reinit_all(int i);
    int waited;
    bit done;
    for (int p = 0; p < M_PORTS; p++) env.fab.link[i][p].reinit();
    waited = 0;
    done = 0;
    while (!done && waited < 20000) begin
      env.wait_cycles(10);
      waited += 10;
      done = 1;
      for (int p = 0; p < M_PORTS; p++)
        if (env.fab.link[i][p].in_wait_ack || !env.fab.link[i][p].in_confirmed) done = 0;
    end
    need(done, $sformatf("inst %0d: the fresh INITs were not through their handshakes", i));
    env.wait_cycles(100);
  endtask

  // header CRC and destination faults on request, response and ack flits in both directions
  task rx_hdr_err();
    brg_pkt bad[$];
    brg_pkt good[$];
    brg_pkt m[$];
    bit [31:0] data;
    int lens[4] = '{0, 64, 700, 4096};
    int errors_raised;
    env.timeout_ticks = 8;
    env.bringup();
    sb.allow_timeout = 1;
    sb.check_detail = 1;
    env.ej[0].ready_pct = 70;
    env.ej[1].ready_pct = 70;

    // faulted heads on each data VC, back to back with good packets of both VCs
    for (int src = 0; src < 2; src++) begin
      for (int k = 0; k < 8; k++) begin
        int kind;
        int cls;
        kind = (k % 2 == 0) ? FAULT_CRC : FAULT_NID;
        cls = (k < 4) ? $urandom_range(3) : $urandom_range(7, 4);
        good.push_back(fb_data(src, 0, cls, random_len()));
        bad.push_back(fb_data(src, k % 2, cls, lens[k/2], kind));
        good.push_back(fb_data(src, 0, cls, random_len()));
        good.push_back(fb_data(src, 1, 7 - cls, random_len()));
      end
    end
    env.drain(60000);

    // messages with a header fault never reach matching, so the posts wait for good ones
    enable_ctx(1, FB_CTX);
    env.post_cmd(1, RC_POST, 16'(FB_CTX), 24'h31, 32'h77, 32'hE100_0001);
    env.post_cmd(1, RC_POST, 16'(FB_CTX), 24'h0, 32'h88, 32'hE100_0002, 1);
    env.post_cmd(1, RC_POST, 16'(FB_CTX), 24'h32, 32'h0, 32'hE100_0003, 0, 1);
    fb_settle_commands(1);
    bad.push_back(fb_msg(0, 0, 1, FB_CTX, 24'h31, 32'h77, 64, FAULT_CRC));
    bad.push_back(fb_msg(0, 1, 2, FB_CTX, 24'h31, 32'h77, 0, FAULT_NID));
    bad.push_back(fb_msg(0, 0, 0, FB_CTX, 24'h45, 32'h88, 256, FAULT_CRC));
    bad.push_back(fb_msg(0, 1, 3, FB_CTX, 24'h32, 32'h1234, 0, FAULT_NID));
    env.drain(60000);
    m.push_back(fb_msg(0, 0, 1, FB_CTX, 24'h31, 32'h77, 64));
    m.push_back(fb_msg(0, 1, 0, FB_CTX, 24'h46, 32'h88, 0));
    m.push_back(fb_msg(0, 0, 3, FB_CTX, 24'h32, 32'h5678, 128));
    env.drain(60000);
    fb_expect(m[0], ST_MATCHED, 32'hE100_0001, "exact post after two faulted messages");
    fb_expect(m[1], ST_MATCHED, 32'hE100_0002, "ANY_SOURCE post after a faulted message");
    fb_expect(m[2], ST_MATCHED, 32'hE100_0003, "ANY_TAG post after a faulted message");

    // ack flits with a header fault toward each instance: the packets they name time out
    for (int i = 0; i < 2; i++) begin
      env.fab.ack_faults[i].push_back(FAULT_CRC);
      env.fab.ack_faults[i].push_back(FAULT_NID);
    end
    for (int n = 0; n < 40; n++) void'(fb_data(n % 2, (n / 2) % 2, $urandom_range(7),
                                              $urandom_range(512)));
    env.drain(80000);
    need(env.fab.ack_faults[0].size() == 0 && env.fab.ack_faults[1].size() == 0,
         "not every ack flit fault was applied");
    need(sb.acks_lost >= 4, $sformatf("%0d ack pairs lost with the faulted ack flits",
                                      sb.acks_lost));
    need(env.fab.faults_skipped == 0, "a marked fault was not applied");
    foreach (bad[i]) fb_expect_lost(bad[i], $sformatf("faulted %s", bad[i].describe()));
    foreach (good[i])
      need(good[i].delivered && good[i].outcome == OUT_ACK, $sformatf(
           "%s beside the faulted packets not delivered and acked", good[i].describe()));

    fb_check_counters();
    for (int i = 0; i < 2; i++) begin
      errors_raised = 0;
      for (int c = 1; c < 16; c++) errors_raised += sb.err_count[i][c];
      env.read_ok(i, R_ERR_COUNT, data);
      need(int'(data) == errors_raised, $sformatf(
           "inst %0d: ERR_COUNT %0d, %0d ERROR events taken", i, data, errors_raised));
    end
    need(sb.err_count[0][ERR_HDR_CRC] == 5 && sb.err_count[0][ERR_DST_NID] == 5,
         $sformatf("A raised %0d HDR_CRC and %0d DST_NID, expected 5 and 5",
                   sb.err_count[0][ERR_HDR_CRC], sb.err_count[0][ERR_DST_NID]));
    need(sb.err_count[1][ERR_HDR_CRC] == 7 && sb.err_count[1][ERR_DST_NID] == 7,
         $sformatf("B raised %0d HDR_CRC and %0d DST_NID, expected 7 and 7",
                   sb.err_count[1][ERR_HDR_CRC], sb.err_count[1][ERR_DST_NID]));
    finish();
  endtask

  // packets cut before their tail, body flits without a head, ack flits without head or
  // tail, and a restart of the fabric end in mid-packet
  task rx_framing();
    brg_pkt cut[$];
    brg_pkt orphan[$];
    brg_pkt m[$];
    brg_pkt p;
    int keeps[3] = '{1, 2, 40};
    int port;
    bit restarted;
    env.timeout_ticks = 8;
    env.bringup();
    sb.allow_timeout = 1;
    sb.check_detail = 1;
    sb.track_lost = 1;
    sb.discard_possible = '{1, 1};

    // a cut packet stays open until the next head of its VC on that port closes it
    for (int src = 0; src < 2; src++) begin
      for (int k = 0; k < 6; k++) begin
        int cls;
        int len;
        cls = (k < 3) ? 1 + src : 5 + src;
        len = (k % 3 == 2) ? 4096 : 64 * (k % 3 + 1) + 10;
        port = (k + 2 * src) % M_PORTS;
        env.fab.force_port[1-src] = port;
        cut.push_back(fb_data(src, k % 2, cls, len, FAULT_CUT, keeps[k%3]));
        fb_wait_cut(env.fab.link[1-src][port], cls < 4 ? VC_REQ : VC_RSP);
        env.wait_cycles($urandom_range(200));
        p = fb_data(src, 1 - k % 2, cls, random_len());
        void'(fb_data(src, k % 2, 7 - cls, random_len()));
        fb_wait_delivered(p);
        fb_wait_delivered(cut[cut.size()-1]);
      end
    end

    // body flits whose head never arrives, then a good packet of the same VC
    for (int src = 0; src < 2; src++) begin
      for (int k = 0; k < 4; k++) begin
        int cls;
        cls = (k < 2) ? 3 : 4;
        port = (k + src) % M_PORTS;
        env.fab.force_port[1-src] = port;
        orphan.push_back(fb_data(src, k % 2, cls, (k % 2 == 0) ? 65 : 4096, FAULT_ORPHAN));
        fb_wait_fault(FAULT_ORPHAN, 1);
        p = fb_data(src, k % 2, cls, random_len());
        fb_wait_delivered(p);
      end
    end
    env.drain(80000);

    // messages: a cut one keeps its match result
    enable_ctx(1, FB_CTX + 1);
    env.post_cmd(1, RC_POST, 16'(FB_CTX + 1), 24'h41, 32'h10, 32'hE200_0001);
    fb_settle_commands(1);
    env.fab.force_port[1] = 2;
    m.push_back(fb_msg(0, 0, 1, FB_CTX + 1, 24'h41, 32'h10, 300, FAULT_CUT, 1));
    fb_wait_cut(env.fab.link[1][2], VC_REQ);
    m.push_back(fb_msg(0, 0, 1, FB_CTX + 1, 24'h41, 32'h10, 64));
    env.drain(60000);
    m.push_back(fb_msg(0, 1, 2, FB_CTX + 1, 24'h41, 32'h11, 640, FAULT_CUT, 3));
    fb_wait_cut(env.fab.link[1][2], VC_REQ);
    void'(fb_data(0, 0, 2, 64));
    env.drain(60000);
    m.push_back(fb_msg(0, 1, 0, FB_CTX + 1, 24'h41, 32'h12, 200, FAULT_ORPHAN));
    fb_wait_fault(FAULT_ORPHAN, 1);
    void'(fb_data(0, 0, 0, 64));
    env.drain(60000);
    env.post_cmd(1, RC_POST, 16'(FB_CTX + 1), 24'h41, 32'h11, 32'hE200_0002);
    env.post_cmd(1, RC_POST, 16'(FB_CTX + 1), 24'h41, 32'h12, 32'hE200_0003);
    fb_settle_commands(1);
    m.push_back(fb_msg(0, 0, 1, FB_CTX + 1, 24'h41, 32'h12, 0));
    env.drain(60000);
    fb_expect(m[0], ST_MATCHED, 32'hE200_0001, "cut message with a post waiting");
    fb_expect(m[1], ST_UNEXPECTED, 0, "message after the cut one took the post");
    fb_expect(m[2], ST_UNEXPECTED, 0, "cut message with no post");
    fb_expect(m[4], ST_MATCHED, 32'hE200_0003, "message after a message without its head");
    need(event_count(1, EV_MATCH, FB_CTX + 1) == 1, $sformatf(
         "%0d MATCH events in context %0d, expected 1 for the cut message stored",
         event_count(1, EV_MATCH, FB_CTX + 1), FB_CTX + 1));
    env.fab.force_port = '{-1, -1};

    // ack flits without head or without tail toward each instance
    for (int i = 0; i < 2; i++) begin
      env.fab.ack_faults[i].push_back(FAULT_ACK_NO_HEAD);
      env.fab.ack_faults[i].push_back(FAULT_ACK_NO_TAIL);
    end
    for (int n = 0; n < 40; n++) void'(fb_data(n % 2, (n / 2) % 2, $urandom_range(7),
                                              $urandom_range(512)));
    env.drain(80000);
    need(env.fab.ack_faults[0].size() == 0 && env.fab.ack_faults[1].size() == 0,
         "not every ack flit fault was applied");

    // the fabric end facing B restarts while a long packet to B is on its link
    port = $urandom_range(M_PORTS - 1);
    env.fab.force_port[1] = port;
    p = fb_data(0, 0, 6, 4096);
    void'(fb_data(1, 0, 0, 4096));
    void'(fb_data(1, 1, 5, 4096));
    restarted = 0;
    for (int n = 0; n < 20000 && !restarted; n++) begin
      env.wait_cycles(1);
      if (env.fab.link[1][port].idx[VC_RSP] > 6) begin
        env.fab.link[1][port].restart_tracked(env.cycle);
        restarted = 1;
      end
    end
    need(restarted == 1, "the long packet never reached the middle of its link");
    env.fab.force_port[1] = -1;
    env.wait_ports(1, 4'hF);
    for (int n = 0; n < 20; n++) void'(fb_data(n % 2, n % 2, $urandom_range(7), random_len()));
    env.drain(80000);

    need(env.fab.faults_skipped == 0, "a marked fault was not applied");
    foreach (cut[i]) fb_expect_framed(cut[i], $sformatf("cut %s", cut[i].describe()));
    fb_expect_framed(p, "packet cut by the restart");
    foreach (orphan[i]) fb_expect_lost(orphan[i], $sformatf("headless %s", orphan[i].describe()));
    fb_check_counters();
    $display("rx_framing: %0d cut, %0d without head, %0d ack pairs lost, %0d lost at the restart",
             env.fab.faults_applied[FAULT_CUT], env.fab.faults_applied[FAULT_ORPHAN],
             sb.acks_lost, sb.lost_in_fabric);
    finish();
  endtask

  // A's links give 16 reserved credits per data VC, one ack credit and no shared credit,
  // and the returns of one VC are held on all of them: only that VC of A may stall
  task credit_hold(int vc);
    brg_pkt req[$];
    brg_pkt rsp[$];
    brg_pkt back[$];
    int req_left;
    int rsp_done;
    int back_acked;
    for (int p = 0; p < M_PORTS; p++) env.fab.link[0][p].hold_vc[vc] = 1;
    for (int n = 0; n < 40; n++) req.push_back(fb_data(0, 0, n % 4, $urandom_range(1024, 256)));
    for (int n = 0; n < 30; n++)
      rsp.push_back(fb_data(0, 1, 4 + n % 4, vc == VC_RSP ? $urandom_range(2048, 1024) :
                            $urandom_range(320)));
    // B's packets arrive apart, so that A acks each in an ack flit of its own
    for (int n = 0; n < 40; n++) begin
      back.push_back(fb_data(1, n % 2, $urandom_range(7), $urandom_range(256)));
      env.wait_cycles(80);
    end
    env.wait_cycles(1500);
    req_left = 0;
    rsp_done = 0;
    back_acked = 0;
    foreach (req[i]) if (!req[i].delivered) req_left++;
    foreach (rsp[i]) if (rsp[i].delivered) rsp_done++;
    foreach (back[i]) if (back[i].outcome == OUT_ACK) back_acked++;
    $display(
        "credit_vc: VC %0d held at A for 4,700 cycles: %0d of 40 requests waiting, %0d of 30 responses delivered, %0d of 40 packets of B acked",
        vc, req_left, rsp_done, back_acked);
    case (vc)
      VC_REQ: begin
        need(req_left > 0, "request VC held, yet every request was delivered");
        need(rsp_done == 30, "responses of A stalled behind the held request VC");
        need(back_acked == 40, "acks of A stalled behind the held request VC");
      end
      VC_RSP: begin
        need(rsp_done < 30, "response VC held, yet every response was delivered");
        need(req_left == 0, "requests of A stalled behind the held response VC");
        need(back_acked == 40, "acks of A stalled behind the held response VC");
      end
      default: begin
        need(back_acked < 40, "ack VC held, yet every packet of B was acked");
        need(req_left == 0 && rsp_done == 30, "data of A stalled behind the held ack VC");
      end
    endcase
    for (int p = 0; p < M_PORTS; p++) env.fab.link[0][p].hold_vc[vc] = 0;
    env.drain(100000);
  endtask

  // the egress spends only the credits the INIT gave, sets them again at a fresh INIT,
  // and a VC without returns holds only itself
  task credit_vc();
    int applied;
    env.timeout_ticks = 24;
    for (int i = 0; i < 2; i++)
      for (int p = 0; p < M_PORTS; p++) fb_draw_caps(env.fab.link[i][p]);
    // one port of A with no reserved credit at all, one with no shared credit
    for (int v = 0; v < M_VCS; v++) env.fab.link[0][0].cap_rsv[v] = 0;
    env.fab.link[0][0].cap_sh = 24;
    for (int v = 0; v < M_VCS; v++) env.fab.link[0][1].cap_rsv[v] = 10 + 3 * v;
    env.fab.link[0][1].cap_sh = 0;
    for (int i = 0; i < 2; i++)
      for (int p = 0; p < M_PORTS; p++) $display("credit_vc: %s", fb_caps(env.fab.link[i][p]));
    env.bringup();

    for (int n = 0; n < 300; n++) begin
      void'(fb_data(n % 2, $urandom_range(1), $urandom_range(7), random_len()));
      if (n % 30 == 29) env.wait_cycles($urandom_range(300));
    end
    env.drain(200000);
    need(sb.delivered == longint'(sb.all.size()) && sb.acked == longint'(sb.all.size()),
         "not every packet delivered and acked under the INIT values");

    // fresh INITs with other values in the middle of traffic
    sb.allow_timeout = 1;
    sb.track_lost = 1;
    sb.discard_possible = '{1, 1};
    applied = 0;
    for (int n = 0; n < 300; n++) begin
      void'(fb_data(n % 2, $urandom_range(1), $urandom_range(7), random_len()));
      if (n % 25 == 24) begin
        brg_fab_link l;
        env.wait_cycles($urandom_range(400, 100));
        l = env.fab.link[$urandom_range(1)][$urandom_range(M_PORTS - 1)];
        fb_draw_caps(l);
        $display("credit_vc: fresh INIT at cycle %0d, %s", env.cycle, fb_caps(l));
        l.reinit();
        applied++;
      end
    end
    env.drain(200000);
    need(applied == 12, "fewer fresh INITs than planned");
    $display("credit_vc: %0d packets lost in the fabric at fresh INITs", sb.lost_in_fabric);

    // full credits at B, few at A with a short round trip, then each VC of A held in turn
    for (int p = 0; p < M_PORTS; p++) begin
      brg_fab_link l;
      fb_default_caps(env.fab.link[1][p]);
      l = env.fab.link[0][p];
      l.cap_rsv = '{M_RSV_CREDITS, M_RSV_CREDITS, 1};
      l.cap_sh = 0;
      l.rtt = 100;
    end
    fb_reinit_all(0);
    fb_reinit_all(1);
    credit_hold(VC_REQ);
    credit_hold(VC_RSP);
    credit_hold(VC_ACK);
    fb_check_counters();
    finish();
  endtask

  // contexts at and beyond the end of the range, and messages on the response VC
  task match_ctx_range();
    brg_pkt m[$];
    bit [31:0] value[CC_COUNT];
    bit [31:0] state;
    bit [31:0] next_seq;
    bit [15:0] beyond[4] = '{16'd263, 16'h8007, 16'h01FF, 16'hFFFF};
    env.bringup();
    enable_ctx(1, 7, 32'd500);
    enable_ctx(1, 255, 32'hFFFF_FFF0);
    fb_settle_commands(1);
    env.post_cmd(1, RC_POST, 16'd7, 24'h1, 32'h50, 32'hE300_0007);
    env.post_cmd(1, RC_POST, 16'd255, 24'h1, 32'h50, 32'hE300_00FF);
    env.post_cmd(1, RC_POST, 16'd7, 24'h2, 32'h60, 32'hE300_0107);
    fb_settle_commands(1);

    // out-of-range contexts whose low bits name the enabled ones
    foreach (beyond[k]) begin
      env.post_cmd(1, RC_POST, beyond[k], 24'h1, 32'h50, 32'hE300_1000 + 32'(k));
      env.post_cmd(1, RC_CANCEL, beyond[k], 24'h1, 32'h50, 32'hE300_0007);
      env.post_cmd(1, RC_CTX_ENABLE, beyond[k], 0, 0, 32'd0);
      env.post_cmd(1, RC_CTX_DISABLE, beyond[k]);
      env.post_cmd(1, RC_RESUME_CTX, beyond[k]);
    end
    fb_settle_commands(1);
    foreach (beyond[k]) m.push_back(fb_msg(0, k % 2, k % 4, int'(beyond[k]), 24'h1, 32'h50, 64));
    env.drain(40000);
    foreach (beyond[k])
      fb_expect(m[k], ST_NOT_MATCHED, 0, $sformatf("message to context %0d", beyond[k]));
    need(sb.ev_count[1][EV_POST_REJECTED] == 4 && sb.ev_count[1][EV_CANCEL_MISS] == 4 &&
         sb.err_count[1][ERR_CTX_STATE] == 12, $sformatf(
         "%0d POST_REJECTED, %0d CANCEL_MISS and %0d CTX_STATE for the contexts out of range",
         sb.ev_count[1][EV_POST_REJECTED], sb.ev_count[1][EV_CANCEL_MISS],
         sb.err_count[1][ERR_CTX_STATE]));

    // a MSG on the response VC has no result and takes no post
    m.push_back(fb_msg(0, 0, 5, 7, 24'h2, 32'h60, 0));
    env.drain(20000);
    fb_expect(m[4], ST_NONE, 0, "MSG of a response class");

    // with CLASS_VC inverted, class 1 is a response class and class 6 a request class
    for (int i = 0; i < 2; i++) begin
      env.write_ok(i, R_CLASS_VC, 32'h0F);
    end
    m.push_back(fb_msg(0, 1, 1, 7, 24'h2, 32'h60, 128));
    env.drain(20000);
    m.push_back(fb_msg(0, 0, 6, 7, 24'h2, 32'h60, 64));
    env.drain(20000);
    for (int i = 0; i < 2; i++) begin
      env.write_ok(i, R_CLASS_VC, 32'hF0);
    end
    fb_expect(m[5], ST_NONE, 0, "MSG of class 1 with CLASS_VC 0x0F");
    fb_expect(m[6], ST_MATCHED, 32'hE300_0107, "MSG of class 6 with CLASS_VC 0x0F");

    // the enabled contexts still match, and their counters saw none of the above
    m.push_back(fb_msg(0, 1, 2, 7, 24'h1, 32'h50, 0));
    m.push_back(fb_msg(0, 0, 3, 255, 24'h1, 32'h50, 0));
    env.drain(20000);
    fb_expect(m[7], ST_MATCHED, 32'hE300_0007, "message to context 7");
    fb_expect(m[8], ST_MATCHED, 32'hE300_00FF, "message to context 255");
    foreach (beyond[k]) begin
      int low;
      low = int'(beyond[k][7:0]);
      read_ctx(1, low, value, state, next_seq);
      for (int c = 0; c < CC_COUNT; c++)
        need(value[c] == sb.matcher[1].ctx_count[low][c], $sformatf(
             "context %0d counter %0d reads %0d, the model gives %0d", low, c, value[c],
             sb.matcher[1].ctx_count[low][c]));
      need(state == ctx_state_code(1, low), $sformatf("context %0d state %0d", low, state));
      need(next_seq == sb.matcher[1].ref_model.seq_next[low], $sformatf(
           "context %0d next post sequence %h, the model gives %h", low, next_seq,
           sb.matcher[1].ref_model.seq_next[low]));
    end
    finish();
  endtask

  // a head on every VC left open by a cut, so that each cut packet is closed
  task fb_close_cuts();
    for (int s = 0; s < 2; s++) begin
      for (int p = 0; p < M_PORTS; p++) begin
        for (int v = 0; v < VC_ACK; v++) begin
          brg_fab_link l;
          int waited;
          l = env.fab.link[s][p];
          if (!l.open_cut[v]) continue;
          env.fab.force_port[s] = p;
          void'(fb_data(1 - s, 0, v == VC_REQ ? 0 : 4, 64));
          waited = 0;
          while (l.open_cut[v] && waited < 20000) begin
            env.wait_cycles(10);
            waited += 10;
          end
          need(!l.open_cut[v], $sformatf("%s: VC %0d never closed", l.name(), v));
          env.fab.force_port[s] = -1;
        end
      end
    end
  endtask

  // random faults of the fabric, INIT values, per-VC holds and restarts, under data traffic
  // and messages whose keys each name one message, so that no two operations of a context race
  task fabric_random();
    typedef struct {
      brg_pkt p;
      int ctx;
      bit [23:0] rank;
      bit [31:0] tag;
      int kind;
      bit [31:0] cookie;
    } fb_plan_t;
    fb_plan_t plans[$];
    fb_plan_t stored[$];
    fb_plan_t waiting[$];
    int rounds;
    int uid;
    int kinds[5];
    int statuses[5];
    int events[3];
    bit [31:0] cookie;
    rounds = 12;
    uid = 0;
    cookie = 32'hF000_0000;
    kinds = '{0, 0, 0, 0, 0};
    events = '{0, 0, 0};
    env.timeout_ticks = 16;
    for (int i = 0; i < 2; i++)
      for (int p = 0; p < M_PORTS; p++) begin
        fb_draw_caps(env.fab.link[i][p]);
        $display("fabric_random: %s", fb_caps(env.fab.link[i][p]));
      end
    env.bringup();
    sb.allow_timeout = 1;
    sb.check_detail = 1;
    sb.track_lost = 1;
    sb.discard_possible = '{1, 1};
    for (int i = 0; i < 2; i++) begin
      env.ej[i].mode[0] = 0;
      env.ej[i].mode[1] = 0;
      env.ej[i].ready_pct = 70;
      env.inj[i].gap_pct = 10;
    end
    for (int c = 0; c < FB_CTXS; c++) enable_ctx(1, FB_CTX + 2 + c, $urandom);
    fb_settle_commands(1);

    for (int r = 0; r < rounds; r++) begin
      // posts for the headers stored last round, and cancels of posts whose message was lost
      foreach (stored[k]) begin
        cookie++;
        stored[k].cookie = cookie;
        if ($urandom_range(1) == 1)
          env.post_cmd(1, RC_POST, 16'(stored[k].ctx), stored[k].rank, stored[k].tag, cookie);
        else env.post_cmd(1, RC_POST, 16'(stored[k].ctx), stored[k].rank, 32'h0, cookie, 0, 1);
      end
      stored.delete();
      foreach (waiting[k]) begin
        if (waiting[k].p.delivered) continue;
        case (waiting[k].kind)
          0: env.post_cmd(1, RC_CANCEL, 16'(waiting[k].ctx), waiting[k].rank, waiting[k].tag,
                          waiting[k].cookie);
          1: env.post_cmd(1, RC_CANCEL, 16'(waiting[k].ctx), 24'h0, waiting[k].tag,
                          waiting[k].cookie, 1);
          2: env.post_cmd(1, RC_CANCEL, 16'(waiting[k].ctx), waiting[k].rank, 32'h0,
                          waiting[k].cookie, 0, 1);
          default: env.post_cmd(1, RC_CANCEL, 16'(waiting[k].ctx), waiting[k].rank,
                                waiting[k].tag, waiting[k].cookie, 0, 0, 0, 32'hF0);
        endcase
      end
      waiting.delete();
      // a cancel that names nothing
      env.post_cmd(1, RC_CANCEL, 16'(FB_CTX + 2 + r % FB_CTXS), 24'hFFFFFF, 32'(r), 32'hDEAD_0000);

      // this round's messages, most with a post placed first
      plans.delete();
      for (int n = 0; n < 30; n++) begin
        fb_plan_t q;
        uid++;
        q.ctx = FB_CTX + 2 + $urandom_range(FB_CTXS - 1);
        q.rank = 24'h10_0000 + 24'(uid);
        q.tag = 32'h5000_0000 + 32'(uid << 8);
        q.kind = $urandom_range(4);
        cookie++;
        q.cookie = cookie;
        case (q.kind)
          0: env.post_cmd(1, RC_POST, 16'(q.ctx), q.rank, q.tag, cookie);
          1: env.post_cmd(1, RC_POST, 16'(q.ctx), 24'h0, q.tag, cookie, 1);
          2: env.post_cmd(1, RC_POST, 16'(q.ctx), q.rank, 32'h0, cookie, 0, 1);
          3: env.post_cmd(1, RC_POST, 16'(q.ctx), q.rank, q.tag ^ 32'h50, cookie, 0, 0, 0,
                          32'hF0);
          default: ;
        endcase
        plans.push_back(q);
      end
      fb_settle_commands(1);

      // traffic with faults drawn by the fabric, one fault of each kind in turn on a packet
      // and an ack flit toward each instance, and one link event per round
      env.fab.rand_fault_pct = '{4, 6};
      for (int i = 0; i < 2; i++) begin
        int ack_kinds[4] = '{FAULT_CRC, FAULT_NID, FAULT_ACK_NO_HEAD, FAULT_ACK_NO_TAIL};
        env.fab.ack_faults[i].push_back(ack_kinds[(r+2*i)%4]);
        void'(fb_data(1 - i, $urandom_range(1), $urandom_range(7), $urandom_range(2048, 128),
                      FAULT_CRC + (r + i) % 4, $urandom_range(3, 1)));
      end
      for (int n = 0; n < 70; n++) begin
        if (n % 7 < 3) begin
          fb_plan_t q;
          q = plans[n/7*3+n%7];
          q.p = fb_msg(0, $urandom_range(1), $urandom_range(3), q.ctx, q.rank, q.tag,
                       $urandom_range(1024));
          plans[n/7*3+n%7] = q;
        end else begin
          void'(fb_data($urandom_range(1), $urandom_range(1), $urandom_range(7), random_len()));
        end
        if (n == 35) begin
          int s;
          int p;
          brg_fab_link l;
          s = $urandom_range(1);
          p = $urandom_range(M_PORTS - 1);
          l = env.fab.link[s][p];
          case ((r + $urandom_range(1)) % 3)
            0: begin
              int v;
              v = $urandom_range(VC_ACK);
              $display("fabric_random: round %0d, returns of VC %0d held on %s", r, v, l.name());
              l.hold_vc[v] = 1;
              env.wait_cycles($urandom_range(2000, 500));
              l.hold_vc[v] = 0;
              events[0]++;
            end
            1: begin
              fb_draw_caps(l);
              $display("fabric_random: round %0d, fresh INIT, %s", r, fb_caps(l));
              l.reinit();
              events[1]++;
            end
            default: begin
              $display("fabric_random: round %0d, restart of %s", r, l.name());
              l.restart_tracked(env.cycle);
              events[2]++;
            end
          endcase
        end
        if (n % 10 == 9) env.wait_cycles($urandom_range(150));
      end
      env.fab.rand_fault_pct = '{0, 0};
      fb_close_cuts();

      // every message of the round delivered, or known lost
      begin
        int open;
        int waited;
        waited = 0;
        do begin
          env.wait_cycles(100);
          waited += 100;
          open = 0;
          foreach (plans[k])
            if (!(plans[k].p.delivered || plans[k].p.corrupt || plans[k].p.outcome != OUT_NONE))
              open++;
        end while (open > 0 && waited < 100000);
        need(open == 0, $sformatf("round %0d: %0d messages neither delivered nor lost", r, open));
      end

      foreach (plans[k]) begin
        if (plans[k].p.delivered && plans[k].p.seen_status == ST_UNEXPECTED)
          stored.push_back(plans[k]);
        else if (!plans[k].p.delivered && plans[k].kind < 4) waiting.push_back(plans[k]);
        kinds[plans[k].kind]++;
      end
      $display("fabric_random: round %0d done at cycle %0d, %0d headers stored, %0d posts left",
               r, env.cycle, stored.size(), waiting.size());
    end

    // the last stored headers are taken by posts
    foreach (stored[k]) begin
      cookie++;
      env.post_cmd(1, RC_POST, 16'(stored[k].ctx), stored[k].rank, stored[k].tag, cookie);
    end
    fb_settle_commands(1);
    env.drain(100000);

    statuses = '{0, 0, 0, 0, 0};
    foreach (sb.all[k])
      if (sb.all[k].cmd.opcode == OPC_MSG && sb.all[k].delivered)
        statuses[sb.all[k].seen_status]++;
    $display(
        "fabric_random: faults applied: %0d CRC, %0d DST_NID, %0d cut, %0d without head, %0d ack without head, %0d ack without tail",
        env.fab.faults_applied[FAULT_CRC], env.fab.faults_applied[FAULT_NID],
        env.fab.faults_applied[FAULT_CUT], env.fab.faults_applied[FAULT_ORPHAN],
        env.fab.faults_applied[FAULT_ACK_NO_HEAD], env.fab.faults_applied[FAULT_ACK_NO_TAIL]);
    $display(
        "fabric_random: %0d holds, %0d fresh INITs, %0d restarts; %0d packets lost in the fabric, %0d ack pairs lost",
        events[0], events[1], events[2], sb.lost_in_fabric, sb.acks_lost);
    $display("fabric_random: messages delivered %0d MATCHED, %0d UNEXPECTED, %0d MATCH events",
             statuses[ST_MATCHED], statuses[ST_UNEXPECTED], sb.ev_count[1][EV_MATCH]);
    for (int k = FAULT_CRC; k <= FAULT_ACK_NO_TAIL; k++)
      need(env.fab.faults_applied[k] >= 2, $sformatf("fault %0d applied %0d times", k,
                                                   env.fab.faults_applied[k]));
    need(statuses[ST_MATCHED] >= 100 && statuses[ST_UNEXPECTED] >= 20 &&
         sb.ev_count[1][EV_MATCH] >= 20, "too few matched or stored messages");
    need(sb.ev_count[1][EV_CANCEL_DONE] >= 1 && sb.ev_count[1][EV_CANCEL_MISS] >= rounds,
         "too few cancels done or missed");
    fb_check_counters();
    finish();
  endtask

  // nine packets cut on one port while their stream is held: the ninth close finds no
  // free synthetic tail, so the heads behind it are dropped until an ejection frees one
  task rx_close_limit();
    brg_pkt cut[$];
    brg_pkt lost[$];
    brg_pkt p;
    brg_fab_link l;
    int cls;
    int port;
    env.timeout_ticks = 8;
    env.bringup();
    sb.allow_timeout = 1;
    sb.check_detail = 1;
    cls = -1;
    for (int c = 3; c >= 0; c--) if (stream_hash(sb.nid[0], 3'(c)) == 0) cls = c;
    need(cls >= 0, "no request class of A lands on stream 0 of B");
    if (cls < 0) cls = 0;
    port = $urandom_range(M_PORTS - 1);
    l = env.fab.link[1][port];
    env.fab.force_port[1] = port;
    env.fab.cut_limit = 9;
    env.ej[1].mode[0] = 1;

    // each cut packet keeps ten flits, more than the prefetch of the held stream takes.
    // The fabric reorders unordered packets, so each one is seen cut on the link before
    // the next is sent.
    for (int n = 0; n < 9; n++) begin
      cut.push_back(fb_data(0, n % 2, cls, 4096, FAULT_CUT, 10));
      fb_wait_cut(l, VC_REQ, cut[n]);
      env.wait_cycles(50);
    end

    // the head that needs the ninth close, and one more, are dropped as framing
    for (int n = 0; n < 2; n++) begin
      int sent;
      p = fb_data(0, n % 2, cls, 128);
      p.corrupt = 1;
      lost.push_back(p);
      sb.expect_rx_error(1, ERR_FRAMING, port, VC_REQ);
      sent = int'(l.sent_heads);
      for (int w = 0; w < 20000 && (l.q[VC_REQ].size() > 0 || l.idx[VC_REQ] > 0 ||
                                    int'(l.sent_heads) == sent); w += 5)
        env.wait_cycles(5);
      need(l.q[VC_REQ].size() == 0 && l.idx[VC_REQ] == 0 && int'(l.sent_heads) == sent + 1,
           $sformatf("%s did not leave the fabric", p.describe()));
      l.sent_heads--;
      l.sent_framing++;
      env.wait_cycles(100);
    end
    need(!cut[0].delivered, "the first cut packet left a held stream");
    need(env.fab.faults_skipped == 0, "a marked fault was not applied");

    // an ejection frees a synthetic tail, the pending close is made, and the VC works again
    env.ej[1].mode[0] = 2;
    fb_wait_delivered(cut[0]);
    env.wait_cycles(200);
    p = fb_data(0, 0, cls, 700);
    fb_wait_delivered(p);
    env.fab.force_port[1] = -1;
    env.drain(60000);
    foreach (cut[i]) fb_expect_framed(cut[i], $sformatf("cut %s", cut[i].describe()));
    foreach (lost[i]) fb_expect_lost(lost[i], $sformatf("%s behind the pending close",
                                                         lost[i].describe()));
    need(p.outcome == OUT_ACK && !p.framing, "the packet after the pending close was not acked");
    fb_check_counters();
    finish();
  endtask
