  task enable_ctx(int i, int ctx, bit [31:0] first_seq = 0);
    env.post_cmd(i, RC_CTX_ENABLE, 16'(ctx), 0, 0, first_seq);
  endtask

  // a message from A to B on one class, ordered so that B takes them in sending order
  function brg_pkt message(int cls, int ctx, bit [23:0] rank, bit [31:0] tag, int len = 64,
                           bit ordered = 1);
    send_t c;
    c = env.cmd_of(1, cls, ordered, len, OPC_MSG, 16'(ctx), rank, tag);
    return env.send_cmd(0, 0, c);
  endfunction

  function int count_status(brg_pkt msgs[$], bit [2:0] status);
    int n;
    n = 0;
    foreach (msgs[i]) if (msgs[i].delivered && msgs[i].seen_status == status) n++;
    return n;
  endfunction

  // cycle of the first event of a kind and context taken at an instance, or -1
  function longint event_cycle(int i, bit [3:0] kind, int ctx);
    foreach (sb.ev_log[i][k])
    if (sb.ev_log[i][k][127:124] == kind && int'(sb.ev_log[i][k][15:0]) == ctx)
      return sb.ev_cycle[i][k];
    return -1;
  endfunction

  function int event_count(int i, bit [3:0] kind, int ctx);
    int n;
    n = 0;
    foreach (sb.ev_log[i][k])
    if (sb.ev_log[i][k][127:124] == kind && int'(sb.ev_log[i][k][15:0]) == ctx) n++;
    return n;
  endfunction

  // a purge may take a few thousand cycles, and the model applies it at once
  task wait_event(int i, bit [3:0] kind, int ctx, int count, int limit);
    for (int n = 0; n < limit && event_count(i, kind, ctx) < count; n += 50) env.wait_cycles(50);
  endtask

  // posts of all four kinds across the post sequence wrap, each eligible for the messages
  task seq_wrap();
    brg_pkt msgs[$];
    bit [31:0] first[2] = '{32'hFFFF_FFF9, 32'h7FFF_FFF9};
    env.bringup();
    for (int k = 0; k < 2; k++) enable_ctx(1, 30 + k, first[k]);
    env.wait_cycles(100);
    for (int k = 0; k < 2; k++)
      for (int n = 0; n < 12; n++) begin
        bit any_src;
        bit any_tag;
        any_src = (n % 4 == 1) || (n % 4 == 3);
        any_tag = (n % 4 == 2) || (n % 4 == 3);
        env.post_cmd(1, RC_POST, 16'(30 + k), 24'h77, 32'h3000, 32'hE000_0000 + 32'(16 * k + n),
                     any_src, any_tag);
      end
    env.wait_cycles(400);
    for (int k = 0; k < 2; k++) begin
      bit [31:0] next_seq;
      env.write_ok(1, R_CTX_SELECT, 32'(30 + k));
      env.read_ok(1, R_CTX_NEXT_SEQ, next_seq);
      need(next_seq == sb.matcher[1].ref_model.seq_next[30+k], $sformatf(
           "context %0d CTX_NEXT_SEQ %h after twelve posts from %h", 30 + k, next_seq, first[k]));
    end

    // the heads of the four indexes straddle the wrap once four posts are gone
    for (int k = 0; k < 2; k++)
      for (int n = 0; n < 12; n++) begin
        if (n == 5) msgs.push_back(message(0, 30 + k, 24'h78, 32'h3000));
        else msgs.push_back(message(0, 30 + k, 24'h77, 32'h3000));
      end
    env.drain(60000);
    need(count_status(msgs, ST_MATCHED) == 24, $sformatf(
         "%0d of 24 messages matched", count_status(msgs, ST_MATCHED)));
    need(sb.delivered == 24 && sb.acked == 24, "not every message delivered and acked");
    finish();
  endtask

  // a wildcard post older than an exact post of the same key is taken first
  task wild_older();
    brg_pkt msgs[$];
    env.bringup();
    enable_ctx(1, 32);
    env.wait_cycles(100);

    // ANY_SOURCE, ANY_TAG and both wildcards ahead of an exact post, and one behind it
    env.post_cmd(1, RC_POST, 16'd32, 24'h0, 32'h500, 32'hA000_0001, 1, 0);
    env.post_cmd(1, RC_POST, 16'd32, 24'h51, 32'h500, 32'hA000_0002);
    env.post_cmd(1, RC_POST, 16'd32, 24'h52, 32'h0, 32'hA000_0003, 0, 1);
    env.post_cmd(1, RC_POST, 16'd32, 24'h52, 32'h501, 32'hA000_0004);
    env.post_cmd(1, RC_POST, 16'd32, 24'h0, 32'h0, 32'hA000_0005, 1, 1);
    env.post_cmd(1, RC_POST, 16'd32, 24'h53, 32'h502, 32'hA000_0006);
    env.post_cmd(1, RC_POST, 16'd32, 24'h54, 32'h503, 32'hA000_0007);
    env.post_cmd(1, RC_POST, 16'd32, 24'h0, 32'h503, 32'hA000_0008, 1, 0);
    env.wait_cycles(400);
    msgs.push_back(message(1, 32, 24'h51, 32'h500));
    msgs.push_back(message(1, 32, 24'h51, 32'h500));
    msgs.push_back(message(1, 32, 24'h52, 32'h501));
    msgs.push_back(message(1, 32, 24'h52, 32'h501));
    msgs.push_back(message(1, 32, 24'h53, 32'h502));
    msgs.push_back(message(1, 32, 24'h53, 32'h502));
    msgs.push_back(message(1, 32, 24'h54, 32'h503));
    msgs.push_back(message(1, 32, 24'h54, 32'h503));
    env.drain(40000);
    need(count_status(msgs, ST_MATCHED) == 8, $sformatf(
         "%0d of 8 messages matched", count_status(msgs, ST_MATCHED)));

    // a wildcard post takes the oldest eligible stored header
    msgs.delete();
    msgs.push_back(message(1, 32, 24'h61, 32'h600));
    msgs.push_back(message(1, 32, 24'h62, 32'h600));
    msgs.push_back(message(1, 32, 24'h61, 32'h601));
    env.drain(40000);
    need(count_status(msgs, ST_UNEXPECTED) == 3, "three stored headers expected");
    env.post_cmd(1, RC_POST, 16'd32, 24'h0, 32'h600, 32'hA000_0010, 1, 0);
    env.post_cmd(1, RC_POST, 16'd32, 24'h61, 32'h0, 32'hA000_0011, 0, 1);
    env.post_cmd(1, RC_POST, 16'd32, 24'h0, 32'h0, 32'hA000_0012, 1, 1);
    env.wait_cycles(400);
    need(sb.ev_count[1][EV_MATCH] == 3, $sformatf(
         "%0d MATCH events for three wildcard posts", sb.ev_count[1][EV_MATCH]));
    finish();
  endtask

  // the unexpected chain reaches its limit while earlier results wait for the host
  task handoff_inflight();
    brg_pkt msgs[$];
    int cls;
    int stream;
    int early;
    longint t_done;
    longint t_last;
    env.bringup();
    cls = 1;
    stream = stream_hash(sb.nid[0], 3'(cls));
    enable_ctx(1, 40);
    env.wait_cycles(100);
    for (int n = 0; n < 5; n++)
      env.post_cmd(1, RC_POST, 16'd40, 24'h10 + 24'(n), 32'h4100, 32'hB000_0000 + 32'(n));
    env.wait_cycles(300);

    // sixteen stored and four matched, the seventeenth header of the key cuts, six after it
    env.ej[1].mode[stream] = 1;
    for (int n = 0; n < 20; n++) begin
      if (n % 5 == 4) msgs.push_back(message(cls, 40, 24'h10 + 24'(n / 5), 32'h4100, 0));
      else msgs.push_back(message(cls, 40, 24'h66, 32'h4000, 64));
    end
    msgs.push_back(message(cls, 40, 24'h66, 32'h4000, 0));
    for (int n = 0; n < 6; n++)
      msgs.push_back(message(cls, 40, (n == 0) ? 24'h14 : 24'h67, (n == 0) ? 32'h4100 : 32'h4000));
    for (int n = 0; n < 400 && (env.fab.busy() > 0 || env.hosts_busy() > 0); n++) env.wait_cycles(50);
    env.wait_cycles(500);
    $display("handoff_inflight: %0d HANDOFF events while stream %0d of B was held",
             event_count(1, EV_HANDOFF, 40), stream);
    env.ej[1].mode[stream] = 2;
    env.drain(60000);
    env.wait_cycles(500);

    need(count_status(msgs, ST_UNEXPECTED) == 16, $sformatf(
         "%0d UNEXPECTED, expected 16", count_status(msgs, ST_UNEXPECTED)));
    need(count_status(msgs, ST_MATCHED) == 4, $sformatf(
         "%0d MATCHED, expected 4", count_status(msgs, ST_MATCHED)));
    need(count_status(msgs, ST_HANDED_OFF) == 7, $sformatf(
         "%0d HANDED_OFF, expected 7", count_status(msgs, ST_HANDED_OFF)));
    need(event_count(1, EV_HANDOFF, 40) == 1, "one HANDOFF event expected");
    t_done = event_cycle(1, EV_HANDOFF_DONE, 40);
    need(t_done >= 0, "no HANDOFF_DONE event");
    early = 0;
    t_last = 0;
    foreach (msgs[i])
    if (msgs[i].seen_status inside {ST_MATCHED, ST_UNEXPECTED}) begin
      early++;
      if (msgs[i].t_eject > t_last) t_last = msgs[i].t_eject;
    end
    $display("handoff_inflight: last result before the cut delivered at cycle %0d, HANDOFF_DONE at %0d",
             t_last, t_done);
    need(early == 20 && t_done > t_last,
         "HANDOFF_DONE taken before every result produced ahead of the cut was delivered");

    // a context cut by its last message, with nothing after it
    enable_ctx(1, 41);
    env.wait_cycles(100);
    for (int n = 0; n < 17; n++) void'(message(cls, 41, 24'h68, 32'h4200, 0));
    env.drain(40000);
    for (int n = 0; n < 50 && event_count(1, EV_HANDOFF_DONE, 41) == 0; n++) env.wait_cycles(100);
    need(event_count(1, EV_HANDOFF, 41) == 1, "context 41 was not handed off");
    need(event_count(1, EV_HANDOFF_DONE, 41) == 1,
         "no HANDOFF_DONE for context 41 within 5,000 cycles of its last delivery");
    finish();
  endtask

  // flows (B, 0) and (C, 0) share an entry of A's flow table; C acks after the timeout
  task alias_timeout();
    brg_pkt to_c[$];
    brg_pkt late[$];
    brg_pkt fresh[$];
    brg_pkt mixed[$];
    bit [31:0] stale;
    int port;
    int acked;
    env.timeout_ticks = 4;
    env.bringup();
    need(flow_hash(sb.nid[1], 0) == flow_hash(sb.nid[2], 0), "flows (B,0) and (C,0) do not alias");

    // both flows interleaved, every packet acked
    for (int n = 0; n < 16; n++) mixed.push_back(env.send(0, n % 2, (n % 3 == 0) ? 2 : 1, 0, 1, 128));
    env.drain(60000);
    acked = 0;
    foreach (mixed[i]) if (mixed[i].outcome == OUT_ACK) acked++;
    need(acked == 16, $sformatf("%0d of 16 aliased packets acked", acked));

    // C acks too late: its packets time out and freeze the shared entry
    sb.allow_timeout = 1;
    sb.allow_drop = 1;
    env.fab.node_ack_delay = 14000;
    for (int n = 0; n < 3; n++) begin
      to_c.push_back(env.send(0, n % 2, 2, 0, 1, 256));
      to_c[n].expect_timeout = 1;
    end
    for (int n = 0; n < 40 && sb.timeouts == 0; n++) env.wait_cycles(500);
    need(sb.timeouts > 0, "no TIMEOUT for the packets to C");
    env.wait_cycles(5000);
    for (int n = 0; n < 3; n++) late.push_back(env.send(0, n % 2, 1, 0, 1, 64));
    env.wait_cycles(3000);
    foreach (to_c[i]) need(to_c[i].outcome == OUT_TIMEOUT, $sformatf("packet %0d to C not timed out", i));
    foreach (late[i])
      need(late[i].outcome == OUT_DROP && late[i].drop_code == ERR_FROZEN_DROP, $sformatf(
           "packet %0d to B after the alias froze not dropped FROZEN_DROP", i));
    port = to_c[0].tx_port;

    // the late acks of C are stale and raise nothing
    env.wait_cycles(14000);
    env.read_ok(0, R_STALE_ACK, stale);
    need(stale == 3, $sformatf("STALE_ACK of A is %0d after three late acks from C", stale));

    // resuming one flow of the entry releases both, on the kept pin
    env.fab.node_ack_delay = 345;
    env.post_cmd(0, RC_RESUME_FLOW, 0, 24'(sb.nid[2]), 32'd0);
    env.wait_cycles(200);
    for (int n = 0; n < 6; n++) fresh.push_back(env.send(0, n % 2, (n % 2 == 0) ? 1 : 2, 0, 1, 256));
    env.drain(60000);
    foreach (fresh[i]) begin
      need(fresh[i].outcome == OUT_ACK, $sformatf("packet %0d after resume not acked", i));
      need(fresh[i].tx_port == port, $sformatf("packet %0d after resume left the kept pin", i));
    end
    finish();
  endtask

  // every channel is presented in the first cycle after B's reset ends, under traffic
  task reset_channels();
    brg_axil_req first;
    brg_pkt probe;
    hdr_t h;
    side_t sd;
    int pre;
    int delivered_to[2];
    longint t_end;
    env.timeout_ticks = 8;
    env.bringup();
    sb.allow_timeout = 1;
    sb.allow_loss = 1;
    sb.allow_drop = 1;
    sb.allow_rx_err[ERR_FRAMING] = 1;
    for (int n = 0; n < 300; n++) begin
      int src;
      src = n % 2;
      void'(env.send(
          src, $urandom_range(1), 1 - src, $urandom_range(7), $urandom_range(3) == 0, random_len()
      ));
    end
    env.wait_cycles(3000);

    // a register read, a first beat, a receive command and a data flit, all held or ignored;
    // reset ends at the edge after t_end, so a handshake seen at t_end + 2 was in the first
    // cycle out of reset
    first = env.make_req(0, R_ID_STATUS);
    probe = sb.make_pkt(1, 0, env.cmd_of(0, 2, 0, 200));
    env.inj[1].obey_room[0] = 0;
    env.inj_after_reset[1].push_back(probe);
    env.cmd_after_reset[1].push_back(rcmd_pack('{repin: 0, any_src: 0, any_tag: 0, ctx: 16'd5,
                                                 rank: 24'h0, tag: 32'h0, cookie: 32'hCAFE_0005,
                                                 op: RC_CANCEL, mask: 32'h0}));
    h = '{dst_nid: sb.nid[1], src_nid: sb.nid[0], cls: 3'd0, ordered: 1'b0, opcode: OPC_DATA,
          ctx: 16'd0, rank: 24'h0, tag: 32'hDEAD, len: 13'd0, pkt_id: 12'hFFF, gen: 4'hF};
    sd = '{ctrl: 0, vc: 2'(VC_REQ), head: 1, tail: 1, pool: 0};
    env.raw_flit[1] = with_crc(hdr_pack(h));
    env.raw_side[1] = side_pack(sd);
    env.raw_port[1] = 2;
    pre = sb.all.size();
    for (int p = 0; p < M_PORTS; p++) env.fab.link[0][p].restart(env.cycle);
    env.reset_inst(1, 20, first);
    t_end = env.t_reset_end[1];
    env.wait_req(1, first, 6000);
    need(env.raw_port[1] < 0, "the data flit was not presented after the reset");
    need(first.done, "register read presented at reset end did not complete");
    need(first.data == 32'h1000, $sformatf(
         "ID_STATUS read presented at reset end gave %h, not the swept 00001000", first.data));
    need(first.t_addr >= t_end + 3, $sformatf(
         "register read taken %0d cycles after reset end", first.t_addr - t_end));
    $display("reset_channels: register read taken %0d cycles after reset end", first.t_addr - t_end);
    env.configure(1);
    env.wait_ports(1, 4'hF);
    env.wait_cycles(2000);
    env.inj[1].obey_room[0] = 1;
    need(probe.t_accept >= t_end + 3, $sformatf(
         "first beat taken %0d cycles after reset end", probe.t_accept - t_end));
    need(sb.t_cmd[1] >= t_end + 3, $sformatf(
         "receive command taken %0d cycles after reset end", sb.t_cmd[1] - t_end));
    need(event_count(1, EV_CANCEL_MISS, 5) == 1, "the receive command raised no CANCEL_MISS");
    $display("reset_channels: first beat taken %0d and receive command %0d cycles after reset end",
             probe.t_accept - t_end, sb.t_cmd[1] - t_end);

    env.wait_cycles(env.timeout_ticks * M_TICK_CYCLES + 5000);
    for (int c = 0; c < M_CLASSES; c++)
      env.post_cmd(0, RC_RESUME_FLOW, 0, 24'(sb.nid[1]), 32'(c), 0, 0, 0, 1);
    env.wait_cycles(500);
    for (int n = 0; n < 200; n++) begin
      int src;
      src = n % 2;
      void'(env.send(
          src, $urandom_range(1), 1 - src, $urandom_range(7), $urandom_range(3) == 0, random_len()
      ));
    end
    env.drain(200000);
    delivered_to = '{0, 0};
    for (int i = pre; i < sb.all.size(); i++)
      if (sb.all[i].delivered && sb.all[i] != probe) delivered_to[1-sb.all[i].src]++;
    need(delivered_to[0] == 100 && delivered_to[1] == 100, $sformatf(
         "after reset %0d/100 delivered to A, %0d/100 to B", delivered_to[0], delivered_to[1]));
    need(probe.delivered && probe.outcome == OUT_ACK,
         "the packet offered at reset end was not delivered and acked");
    finish();
  endtask

  // counters, state and next post sequence of one context, through the window
  task read_ctx(int i, int ctx, output bit [31:0] value[CC_COUNT], output bit [31:0] state,
                output bit [31:0] next_seq);
    env.write_ok(i, R_CTX_SELECT, 32'(ctx));
    for (int k = 0; k < CC_COUNT; k++) timed_read(i, R_CTX_CNT + 16'(4 * k), 4, 4, value[k]);
    timed_read(i, R_CTX_STATE, 1, 10, state);
    timed_read(i, R_CTX_NEXT_SEQ, 1, 10, next_seq);
  endtask

  // a read whose data must follow its address handshake by low to high cycles
  function automatic bit [31:0] timed_read_check(brg_axil_req rd, int low, int high);
    int lag;
    lag = int'(rd.t_done - rd.t_addr);
    if (rd.resp != 0 || lag < low || lag > high)
      sb.fail($sformatf(
              "read of %h: resp %0d, data %0d cycles after the address handshake, expected %0d to %0d",
              rd.addr,
              rd.resp,
              lag,
              low,
              high
              ));
    sb.checks++;
    return rd.data;
  endfunction

  task automatic timed_read(int i, bit [15:0] addr, int low, int high, output bit [31:0] data);
    brg_axil_req rd;
    rd = env.make_req(0, addr);
    env.axil[i].queue.push_back(rd);
    env.wait_req(i, rd);
    data = timed_read_check(rd, low, high);
  endtask

  function bit [31:0] ctx_state_code(int i, int ctx);
    case (sb.matcher[i].ref_model.state_of(ctx))
      match_model::CTX_ON: return CTX_ACTIVE;
      match_model::CTX_HANDED_OFF: return CTX_SOFTWARE;
      match_model::CTX_RESUMING: return CTX_PURGING;
      default: return CTX_DISABLED;
    endcase
  endfunction

  // mixed matching traffic over four contexts, then every counter against the model
  task ctx_counters();
    string names[CC_COUNT] = '{"posts", "messages", "matched", "post matched", "stored",
                               "not matched", "hand-offs", "cancels", "rejected"};
    bit [31:0] value[CC_COUNT];
    bit [31:0] state;
    bit [31:0] next_seq;
    bit [31:0] prior;
    brg_axil_req rd;
    int total;
    int stream;
    int same;
    bit [1:0] resp;
    env.bringup();
    timed_read(1, R_ID, 2, 2, prior);
    enable_ctx(1, 50, 32'h100);
    enable_ctx(1, 51, 32'hFFFF_FFFE);
    enable_ctx(1, 52, 32'h0);
    env.wait_cycles(100);

    // posts, and posts to a disabled context
    for (int n = 0; n < 6; n++)
      env.post_cmd(1, RC_POST, 16'd50, 24'(1 + n % 3), 32'h10, 32'hF050_0000 + 32'(n));
    for (int n = 0; n < 2; n++) env.post_cmd(1, RC_POST, 16'd50, 24'h0, 32'h11, 32'hF050_0100 + 32'(n), 1, 0);
    for (int n = 0; n < 3; n++) env.post_cmd(1, RC_POST, 16'd51, 24'h5, 32'h0, 32'hF051_0000 + 32'(n), 0, 1);
    for (int n = 0; n < 2; n++) env.post_cmd(1, RC_POST, 16'd53, 24'h5, 32'h1, 32'hF053_0000 + 32'(n));
    env.wait_cycles(400);

    // matched, stored and not matched messages
    void'(message(0, 50, 24'h1, 32'h10));
    void'(message(0, 50, 24'h2, 32'h10));
    void'(message(0, 50, 24'h9, 32'h11));
    for (int n = 0; n < 3; n++) void'(message(0, 50, 24'h7, 32'h99));
    for (int n = 0; n < 2; n++) void'(message(0, 51, 24'h5, 32'(n)));
    for (int n = 0; n < 2; n++) void'(message(0, 51, 24'h6, 32'h1));
    for (int n = 0; n < 2; n++) void'(message(0, 53, 24'h6, 32'h1));
    void'(message(0, 300, 24'h6, 32'h1));
    env.drain(40000);

    // posts that take stored headers, and cancels that hit and miss
    for (int n = 0; n < 2; n++) env.post_cmd(1, RC_POST, 16'd50, 24'h7, 32'h99, 32'hF050_0200 + 32'(n));
    env.post_cmd(1, RC_POST, 16'd51, 24'h0, 32'h0, 32'hF051_0200, 1, 1);
    env.post_cmd(1, RC_CANCEL, 16'd50, 24'h3, 32'h10, 32'hF050_0002);
    env.post_cmd(1, RC_CANCEL, 16'd50, 24'h3, 32'h10, 32'hF050_0077);
    env.post_cmd(1, RC_CANCEL, 16'd51, 24'h5, 32'h0, 32'hF051_0002, 0, 1);
    env.post_cmd(1, RC_CANCEL, 16'd53, 24'h5, 32'h1, 32'hF053_0000);
    env.wait_cycles(400);

    // a hand-off at the posted chain limit, its resume, and commands in the wrong state
    for (int n = 0; n < 17; n++) env.post_cmd(1, RC_POST, 16'd52, 24'h44, 32'h52, 32'hF052_0000 + 32'(n));
    env.wait_cycles(400);
    void'(message(0, 52, 24'h44, 32'h52));
    env.drain(40000);
    env.post_cmd(1, RC_POST, 16'd52, 24'h44, 32'h53, 32'hF052_0100);
    wait_event(1, EV_HANDOFF_DONE, 52, 1, 5000);
    need(event_count(1, EV_HANDOFF_DONE, 52) == 1, "no HANDOFF_DONE for context 52");
    env.post_cmd(1, RC_RESUME_CTX, 16'd52);
    wait_event(1, EV_RESUME_DONE, 52, 1, 12000);
    need(event_count(1, EV_RESUME_DONE, 52) == 1, "no RESUME_DONE for context 52");
    env.post_cmd(1, RC_POST, 16'd52, 24'h44, 32'h54, 32'hF052_0200);
    env.post_cmd(1, RC_CTX_ENABLE, 16'd51, 0, 0, 32'h0);
    env.post_cmd(1, RC_RESUME_CTX, 16'd50);
    env.post_cmd(1, RC_CTX_DISABLE, 16'd51);
    wait_event(1, EV_DISABLE_DONE, 51, 1, 12000);
    need(event_count(1, EV_DISABLE_DONE, 51) == 1, "no DISABLE_DONE for context 51");
    void'(message(0, 51, 24'h5, 32'h1));
    env.drain(40000);
    env.post_cmd(1, RC_POST, 16'd51, 24'h5, 32'h1, 32'hF051_0300);
    env.wait_cycles(400);

    // every counter of the contexts used
    for (int ctx = 50; ctx <= 53; ctx++) begin
      read_ctx(1, ctx, value, state, next_seq);
      total = 0;
      for (int k = 0; k < CC_COUNT; k++) begin
        total += int'(sb.matcher[1].ctx_count[ctx][k]);
        if (value[k] != sb.matcher[1].ctx_count[ctx][k])
          sb.fail($sformatf(
                  "context %0d counter %s reads %0d, model %0d",
                  ctx,
                  names[k],
                  value[k],
                  sb.matcher[1].ctx_count[ctx][k]
                  ));
        sb.checks++;
      end
      $display("ctx_counters: context %0d counters %p", ctx, value);
      need(total > 0, $sformatf("context %0d counted nothing in the model", ctx));
      if (state != ctx_state_code(1, ctx))
        sb.fail($sformatf("context %0d state %0d, model %0d", ctx, state, ctx_state_code(1, ctx)));
      if (ctx_state_code(1, ctx) != CTX_DISABLED &&
          next_seq != sb.matcher[1].ref_model.seq_next[ctx])
        sb.fail($sformatf(
                "context %0d next post sequence %h, model %h",
                ctx,
                next_seq,
                sb.matcher[1].ref_model.seq_next[ctx]
                ));
      sb.checks += 2;
    end

    // NOT_MATCHED is counted in the cycle after the host takes the last beat; window
    // reads are presented from four cycles before the release of the beat to four after
    stream = stream_hash(sb.nid[0], 3'd2);
    env.write_ok(1, R_CTX_SELECT, 32'd53);
    env.ej[1].mode[stream] = 1;
    same = 0;
    for (int d = -4; d <= 4; d++) begin
      brg_pkt p;
      longint t_count;
      bit [31:0] want;
      env.read_ok(1, R_CTX_CNT + 16'(4 * CC_NOT_MATCHED), prior);
      p = message(2, 53, 24'h9, 32'(d), 0, 0);
      for (int n = 0; n < 2000 && !env.vif[1].ej_tvalid[stream]; n++) env.wait_cycles(1);
      env.wait_cycles(3);
      rd = env.make_req(0, R_CTX_CNT + 16'(4 * CC_NOT_MATCHED));
      if (d < 0) begin
        env.axil[1].queue.push_back(rd);
        env.wait_cycles(-d);
        env.ej[1].mode[stream] = 2;
      end else begin
        env.ej[1].mode[stream] = 2;
        env.wait_cycles(d);
        env.axil[1].queue.push_back(rd);
      end
      env.wait_req(1, rd);
      for (int n = 0; n < 100 && !p.delivered; n++) env.wait_cycles(1);
      env.ej[1].mode[stream] = 1;
      need(p.delivered && p.seen_status == ST_NOT_MATCHED, "message to context 53 not delivered NOT_MATCHED");
      t_count = p.t_eject + 1;
      want = prior + ((rd.t_addr > t_count) ? 32'd1 : 32'd0);
      if (rd.t_addr == t_count) same++;
      $display("ctx_counters: NOT_MATCHED counted in cycle %0d, read taken in cycle %0d, read %0d (%0d before)",
               t_count, rd.t_addr, rd.data, prior);
      if (rd.data != want)
        sb.fail($sformatf(
                "window read taken in cycle %0d with NOT_MATCHED counted in cycle %0d gave %0d, expected %0d",
                rd.t_addr,
                t_count,
                rd.data,
                want
                ));
      sb.checks++;
      env.wait_cycles(20);
    end
    env.ej[1].mode[stream] = 2;
    need(same > 0, "no window read was taken in the counting cycle of NOT_MATCHED");
    env.drain(20000);

    // both streams deliver NOT_MATCHED of one context in the same cycles, with posts beside
    begin
      int cls_of[2];
      int n_back;
      cls_of = '{-1, -1};
      for (int c = 3; c >= 0; c--) cls_of[stream_hash(sb.nid[0], 3'(c))] = c;
      need(cls_of[0] >= 0 && cls_of[1] >= 0, "no request class of A for each stream of B");
      env.ej[1].mode[0] = 1;
      env.ej[1].mode[1] = 1;
      for (int n = 0; n < 24; n++) void'(message(cls_of[n%2], 53, 24'h9, 32'(n), 0, 0));
      for (int n = 0; n < 400 && (env.fab.busy() > 0 || env.hosts_busy() > 0); n++)
        env.wait_cycles(50);
      env.wait_cycles(200);
      for (int n = 0; n < 6; n++) env.post_cmd(1, RC_POST, 16'd53, 24'h9, 32'(n), 32'hF053_0100);
      env.ej[1].mode[0] = 2;
      env.ej[1].mode[1] = 2;
      env.drain(20000);
      n_back = 0;
      foreach (sb.all[i])
      if (sb.all[i].delivered && sb.all[i].cmd.ctx == 16'd53 && sb.all[i].rx_port >= 0 &&
          sb.all[i].t_eject > 0)
        foreach (sb.all[k])
        if (k != i && sb.all[k].delivered && sb.all[k].cmd.ctx == 16'd53 &&
            sb.all[k].t_eject == sb.all[i].t_eject)
          n_back++;
      $display("ctx_counters: %0d pairs of NOT_MATCHED deliveries of context 53 in one cycle",
               n_back / 2);
      begin
        longint t_first;
        longint t_final;
        t_first = 0;
        t_final = 0;
        for (int i = sb.all.size() - 24; i < sb.all.size(); i++) begin
          if (t_first == 0 || sb.all[i].t_eject < t_first) t_first = sb.all[i].t_eject;
          if (sb.all[i].t_eject > t_final) t_final = sb.all[i].t_eject;
        end
        $display("ctx_counters: the 24 held one-beat packets left in cycles %0d to %0d",
                 t_first, t_final);
      end
      need(n_back > 0, "no two NOT_MATCHED deliveries of one context in one cycle");
      read_ctx(1, 53, value, state, next_seq);
      for (int k = 0; k < CC_COUNT; k++)
        need(value[k] == sb.matcher[1].ctx_count[53][k], $sformatf(
             "context 53 counter %s reads %0d after simultaneous deliveries, model %0d",
             names[k],
             value[k],
             sb.matcher[1].ctx_count[53][k]
             ));
    end

    // a CLEAR written around the counting cycle of a NOT_MATCHED delivery keeps it only
    // when it is counted in the cycle of the write handshake or later
    stream = stream_hash(sb.nid[0], 3'd2);
    env.ej[1].mode[stream] = 1;
    same = 0;
    for (int d = -4; d <= 4; d++) begin
      brg_pkt p;
      brg_axil_req wr;
      longint t_count;
      longint t_write;
      bit [31:0] want;
      p = message(2, 53, 24'h9, 32'(100 + d), 0, 0);
      for (int n = 0; n < 2000 && !env.vif[1].ej_tvalid[stream]; n++) env.wait_cycles(1);
      env.wait_cycles(3);
      wr = env.make_req(1, R_CTX_SELECT, CTX_SELECT_CLEAR | 32'd53);
      if (d < 0) begin
        env.axil[1].queue.push_back(wr);
        env.wait_cycles(-d);
        env.ej[1].mode[stream] = 2;
      end else begin
        env.ej[1].mode[stream] = 2;
        env.wait_cycles(d);
        env.axil[1].queue.push_back(wr);
      end
      env.wait_req(1, wr);
      for (int n = 0; n < 100 && !p.delivered; n++) env.wait_cycles(1);
      env.ej[1].mode[stream] = 1;
      env.wait_cycles(20);
      need(p.delivered && p.seen_status == ST_NOT_MATCHED,
           "message to context 53 not delivered NOT_MATCHED");
      t_count = p.t_eject + 1;
      t_write = (wr.t_addr > wr.t_data) ? wr.t_addr : wr.t_data;
      want = (t_count >= t_write) ? 32'd1 : 32'd0;
      if (t_count == t_write) same++;
      timed_read(1, R_CTX_CNT + 16'(4 * CC_NOT_MATCHED), 4, 4, value[0]);
      $display("ctx_counters: NOT_MATCHED counted in cycle %0d, CLEAR written in cycle %0d, read %0d",
               t_count, t_write, value[0]);
      if (value[0] != want)
        sb.fail($sformatf(
                "CLEAR written in cycle %0d with NOT_MATCHED counted in cycle %0d left %0d, expected %0d",
                t_write,
                t_count,
                value[0],
                want
                ));
      sb.checks++;
    end
    env.ej[1].mode[stream] = 2;
    need(same > 0, "no CLEAR was written in the counting cycle of NOT_MATCHED");
    env.drain(20000);

    // CLEAR needs byte 3, and a write and a read in one cycle select first
    env.write_ok(1, R_CTX_SELECT, 32'd51);
    env.write_reg(1, R_CTX_SELECT, CTX_SELECT_CLEAR | 32'd50, resp, 4'b0111);
    timed_read(1, R_CTX_CNT + 16'(4 * CC_POSTS), 4, 4, value[0]);
    need(value[0] == sb.matcher[1].ctx_count[50][CC_POSTS], $sformatf(
         "context 50 posts %0d after a CLEAR without byte 3, model %0d",
         value[0],
         sb.matcher[1].ctx_count[50][CC_POSTS]
         ));
    begin
      brg_axil_req wr;
      brg_axil_req rd2;
      int want_ctx;
      env.write_ok(1, R_CTX_SELECT, 32'd50);
      wr  = env.make_req(1, R_CTX_SELECT, 32'd52);
      rd2 = env.make_req(0, R_CTX_CNT + 16'(4 * CC_POSTS));
      wr.partner = rd2;
      env.axil[1].queue.push_back(wr);
      env.wait_req(1, wr);
      env.wait_req(1, rd2);
      $display("ctx_counters: CTX_SELECT write taken in cycles %0d and %0d, window read in %0d",
               wr.t_addr, wr.t_data, rd2.t_addr);
      // the read sees the selection in force in the cycle of its address handshake
      want_ctx = (rd2.t_addr >= ((wr.t_addr > wr.t_data) ? wr.t_addr : wr.t_data)) ? 52 : 50;
      need(rd2.data == sb.matcher[1].ctx_count[want_ctx][CC_POSTS], $sformatf(
           "window read beside the selection of context 52 gave %0d, posts of context %0d are %0d",
           rd2.data,
           want_ctx,
           sb.matcher[1].ctx_count[want_ctx][CC_POSTS]
           ));
    end

    // CLEAR zeroes the counters of one context, which then count from zero
    env.write_ok(1, R_CTX_SELECT, CTX_SELECT_CLEAR | 32'd50);
    for (int k = 0; k < CC_COUNT; k++) sb.matcher[1].ctx_count[50][k] = '0;
    env.post_cmd(1, RC_POST, 16'd50, 24'h71, 32'h1, 32'hF050_0400);
    env.wait_cycles(200);
    read_ctx(1, 50, value, state, next_seq);
    for (int k = 0; k < CC_COUNT; k++)
      need(value[k] == sb.matcher[1].ctx_count[50][k], $sformatf(
           "context 50 counter %s reads %0d after CLEAR and one post, model %0d",
           names[k],
           value[k],
           sb.matcher[1].ctx_count[50][k]
           ));
    finish();
  endtask

  // header CRC errors back to back on one port of B while its event stream is stalled
  task evt_lost();
    int port;
    int caused;
    int seen;
    int left;
    bit [31:0] lost;
    bit [31:0] crc;
    bit [31:0] cause;
    bit [31:0] other;
    env.timeout_ticks = 8;
    env.bringup();
    sb.allow_timeout = 1;
    port = 1;
    caused = 48;
    env.write_ok(1, R_IRQ_ENABLE, 32'(1) << IRQ_EVT_LOST);
    env.evt[1].ready_pct = 0;
    env.fab.force_port[1] = port;
    env.fab.corrupt_crc[1] = caused;
    for (int n = 0; n < caused; n++) void'(env.send(0, n % 2, 1, n % 4, 0, 0));
    for (int n = 0; n < 400 && (env.fab.corrupt_crc[1] > 0 || env.fab.busy() > 0); n++)
      env.wait_cycles(50);
    env.wait_cycles(500);
    need(env.fab.corrupt_crc[1] == 0, "not every corrupted header was sent");
    env.read_ok(1, R_IRQ_CAUSE, cause);
    need(cause[IRQ_EVT_LOST], $sformatf("IRQ_CAUSE %h without the lost-event bit", cause));
    need(env.vif[1].irq, "o_irq low with the lost-event cause enabled");
    env.evt[1].ready_pct = 100;
    env.wait_cycles(2000);
    env.fab.force_port[1] = -1;

    seen = sb.err_count[1][ERR_HDR_CRC];
    env.read_ok(1, port_reg(port, int'(PC_EVT_LOST)), lost);
    env.read_ok(1, port_reg(port, int'(PC_CRC_ERR)), crc);
    $display("evt_lost: %0d errors caused on port %0d, %0d ERROR events, EVT_LOST %0d, CRC_ERR %0d",
             caused, port, seen, lost, crc);
    need(crc == 32'(caused), $sformatf("CRC_ERR %0d for %0d corrupted headers", crc, caused));
    env.read_ok(1, R_ERR_COUNT, other);
    need(other == 32'(seen), $sformatf("ERR_COUNT %0d with %0d ERROR events raised", other, seen));
    need(lost > 0, "no event was lost");
    need(32'(seen) + lost == 32'(caused), $sformatf(
         "%0d ERROR events and EVT_LOST %0d for %0d errors", seen, lost, caused));
    for (int p = 0; p < M_PORTS; p++) begin
      if (p == port) continue;
      env.read_ok(1, port_reg(p, int'(PC_EVT_LOST)), other);
      need(other == 0, $sformatf("EVT_LOST of port %0d is %0d", p, other));
    end

    // the lost errors leave their expectations unmet
    left = 0;
    for (int i = sb.rx_expect.size() - 1; i >= 0; i--)
    if (sb.rx_expect[i].inst == 1 && sb.rx_expect[i].code == ERR_HDR_CRC) begin
      sb.rx_expect.delete(i);
      left++;
    end
    need(32'(left) == lost, $sformatf("%0d expected errors unseen, EVT_LOST %0d", left, lost));
    env.write_ok(1, R_IRQ_CAUSE, 32'(1) << IRQ_EVT_LOST);
    env.read_ok(1, R_IRQ_CAUSE, cause);
    need(!cause[IRQ_EVT_LOST], "the lost-event bit did not clear");
    env.drain(60000);
    finish();
  endtask

