  // soak traffic mix
  int soak_peer_pct = 40;
  int soak_msg_pct = 20;
  int soak_ord_pct = 30;
  int soak_err_pct = 2;
  bit soak_flows[longint];
  longint soak_resumed[longint];
  int soak_resumes;
  brg_pkt soak_probe_pkts[$];
  bit soak_resend;
  int soak_copies[int];
  bit soak_is_copy[int];
  longint soak_outcomes_seen;

  function int soak_len();
    int pick;
    pick = $urandom_range(99);
    if (pick < 35) return $urandom_range(64);
    if (pick < 60) return $urandom_range(960, 65);
    if (pick < 85) return $urandom_range(4095, 961);
    return 4096;
  endfunction

  // one packet of the mix, to any destination when dst is zero
  function brg_pkt soak_packet(int src, int stream, bit [19:0] dst, int cls, bit may_order = 1,
                               bit may_err = 1);
    send_t c;
    brg_pkt p;
    int pick;
    int nbeats;
    int beats;
    if (dst == 0) begin
      pick = $urandom_range(99);
      if (pick < soak_peer_pct) dst = sb.nid[1-src];
      else if (pick < soak_peer_pct + 10) dst = sb.nid[2];
      else dst = env.fab.node[$urandom_range(FAB_NODES - 1, 1)].nid;
    end
    if (cls < 0) cls = $urandom_range(M_CLASSES - 1);
    c = env.cmd_of(0, cls, may_order && $urandom_range(99) < soak_ord_pct, soak_len(),
                   ($urandom_range(99) < soak_msg_pct) ? OPC_MSG : OPC_DATA);
    c.dst_nid = dst;
    c.tag = 32'(sb.serial_next);
    c.rank = 24'($urandom);
    c.ctx = 16'($urandom);
    nbeats = -1;
    beats = stream_beats(c.len);

    // tlast late, tlast early, or a bad opcode
    if (may_err && $urandom_range(99) < soak_err_pct) begin
      case ($urandom_range(2))
        0: nbeats = beats + $urandom_range(2, 1);
        1: if (beats > 1) nbeats = $urandom_range(beats - 1, 1);
        default: c.opcode = 3'($urandom_range(7, 2));
      endcase
    end
    if (c.ordered) soak_flows[(longint'(src) << 32) | (longint'(dst) << 3) | longint'(cls)] = 1;
    p = sb.make_pkt(src, stream, c, nbeats);
    env.inj[src].queue[stream].push_back(p);
    return p;
  endfunction

  function void soak_feed(int depth);
    for (int i = 0; i < 2; i++)
    for (int s = 0; s < M_STREAMS; s++)
    while (env.inj[i].queue[s].size() < depth) void'(soak_packet(i, s, 0, -1));
  endfunction

  // resume frozen flows without re-pin
  function void soak_resume(int gap);
    foreach (soak_flows[k]) begin
      int src;
      bit [19:0] dst;
      bit [2:0] cls;
      longint e;
      src = int'(k >> 32);
      dst = 20'(k >> 3);
      cls = 3'(k);
      e = (longint'(sb.epoch[src]) << 40) | (longint'(src) << 32) | longint'(flow_hash(dst, cls));
      if (!sb.frozen_at.exists(e)) continue;
      if (soak_resumed.exists(e) && env.cycle - soak_resumed[e] < longint'(gap)) continue;
      soak_resumed[e] = env.cycle;
      env.post_cmd(src, RC_RESUME_FLOW, 0, 24'(dst), 32'(cls));
      soak_resumes++;
    end
  endfunction

  // send timed-out and dropped packets again
  function void soak_resend_lost();
    longint outcomes;
    outcomes = sb.timeouts + sb.drops;
    if (!soak_resend || outcomes == soak_outcomes_seen) return;
    soak_outcomes_seen = outcomes;
    foreach (sb.all[k]) begin
      brg_pkt p;
      brg_pkt copy;
      p = sb.all[k];
      if (p.bad() || (p.delivered && !p.framing) || soak_copies.exists(p.serial)) continue;
      if (p.outcome != OUT_TIMEOUT && p.outcome != OUT_DROP) continue;
      copy = sb.make_pkt(p.src, p.stream, p.cmd, p.beats.size());
      copy.beats = p.beats;
      soak_copies[p.serial] = copy.serial;
      soak_is_copy[copy.serial] = 1;
      env.inj[p.src].queue[p.stream].push_back(copy);
    end
  endfunction

  task soak_run(int cycles, int depth = 4);
    longint t_end;
    t_end = env.cycle + longint'(cycles);
    while (env.cycle < t_end) begin
      soak_feed(depth);
      soak_resume(2000);
      soak_resend_lost();
      env.wait_cycles(10);
    end
  endtask

  task soak_hosts_empty(int limit);
    int n;
    n = 0;
    while (env.hosts_busy() > 0 && n < limit) begin
      env.wait_cycles(10);
      n += 10;
    end
    need(env.hosts_busy() == 0, $sformatf(
         "host queues not empty %0d cycles after the offer stopped", limit));
  endtask

  // full credit returns, hosts always ready, no congestion hint
  function void soak_calm();
    for (int s = 0; s < 2; s++)
    for (int p = 0; p < M_PORTS; p++) begin
      env.fab.link[s][p].quarter = 0;
      env.fab.link[s][p].rtt = 345;
      env.fab.link[s][p].hint = 0;
    end
    env.fab.hint_pct = 0;
    for (int i = 0; i < 2; i++) begin
      env.ej[i].mode[0] = 2;
      env.ej[i].mode[1] = 2;
    end
  endfunction

  // full-rate probe to the remote nodes. The flits sent are counted with their headers, as in
  // the adaptive injection figure, because a stream loses about one cycle per packet
  real soak_base[2];

  task soak_rate(string what, int side, int port);
    longint beats0[2];
    longint flits0[2][M_PORTS];
    longint t_start;
    longint t_end;
    bit started;
    soak_hosts_empty(20000);
    for (int s = 0; s < 2; s++) for (int p = 0; p < M_PORTS; p++) env.fab.link[s][p].hint = 0;
    t_start = env.cycle + 1000;
    t_end = t_start + 3000;
    started = 0;
    while (env.cycle < t_end) begin
      for (int i = 0; i < 2; i++)
      for (int s = 0; s < M_STREAMS; s++)
      while (env.inj[i].queue[s].size() < 4)
        soak_probe_pkts.push_back(send_node(
            i, s, $urandom_range(FAB_NODES - 1), $urandom_range(M_CLASSES - 1), 0, soak_len()));
      if (!started && env.cycle >= t_start) begin
        started = 1;
        for (int i = 0; i < 2; i++) begin
          beats0[i] = env.inj[i].beats_accepted[0] + env.inj[i].beats_accepted[1];
          for (int p = 0; p < M_PORTS; p++) flits0[i][p] = soak_data_flits(i, p);
        end
      end
      env.wait_cycles(2);
    end
    for (int i = 0; i < 2; i++) begin
      real taken;
      real carried;
      longint total;
      string shares;
      taken = real'(env.inj[i].beats_accepted[0] + env.inj[i].beats_accepted[1] - beats0[i]) /
          real'(2 * (t_end - t_start));
      total = 0;
      for (int p = 0; p < M_PORTS; p++) total += soak_data_flits(i, p) - flits0[i][p];
      carried = real'(total) / real'(2 * (t_end - t_start));
      shares = "";
      for (int p = 0; p < M_PORTS; p++)
        shares = {shares, $sformatf(" %0.1f%%", total == 0 ? 0.0 :
                                    100.0 * real'(soak_data_flits(i, p) - flits0[i][p]) /
                                    real'(total))};
      if (side < 0) soak_base[i] = taken;
      $display("%s: %s, inst %0d sends %0.3f and takes %0.3f of the offered beats (first probe %0.3f), port shares%s",
               name, what, i, carried, taken, soak_base[i], shares);
      need(carried >= 0.95, $sformatf("%s: inst %0d sent %0.3f of the offered beats", what, i, carried));
      need(taken >= soak_base[i] - 0.02, $sformatf(
           "%s: inst %0d took %0.3f of the offered beats, %0.3f in the first probe", what, i, taken,
           soak_base[i]));
      if (i == side && total > 0)
        need(real'(soak_data_flits(i, port) - flits0[i][port]) >= 0.12 * real'(total),
             $sformatf("%s: port %0d of inst %0d carried under 12%% of the flits", what, port, i));
    end
  endtask

  function longint soak_data_flits(int i, int p);
    return env.fab.link[i][p].vc_flits_from_dut[VC_REQ] + env.fab.link[i][p].vc_flits_from_dut[VC_RSP];
  endfunction

  // with every credit return held, each egress port must send exactly its initial credits
  // of the request VC (16 reserved and 208 shared) and then stop
  task soak_credit_check();
    longint sent0[2][M_PORTS];
    longint last_total;
    int quiet;
    int n;
    for (int s = 0; s < 2; s++)
    for (int p = 0; p < M_PORTS; p++) begin
      brg_fab_link l;
      l = env.fab.link[s][p];
      need(l.in_used_rsv[0] == 0 && l.in_used_rsv[1] == 0 && l.in_used_rsv[2] == 0 &&
           l.in_used_sh == 0 && l.ret_time.size() == 0,
           $sformatf("%s holds credits before the credit check", l.name()));
      l.hold_returns = 1;
      sent0[s][p] = l.vc_flits_from_dut[VC_REQ];
    end
    for (int i = 0; i < 2; i++)
    for (int s = 0; s < M_STREAMS; s++)
    for (int n = 0; n < 1100; n++)
    void'(send_node(i, s, $urandom_range(FAB_NODES - 1), $urandom_range(3), 0, 0));
    quiet = 0;
    last_total = 0;
    n = 0;
    while (quiet < 300 && n < 20000) begin
      longint total;
      env.wait_cycles(10);
      n += 10;
      total = 0;
      for (int s = 0; s < 2; s++) for (int p = 0; p < M_PORTS; p++) total += env.fab.link[s][p].flits_from_dut;
      quiet = (total == last_total) ? quiet + 10 : 0;
      last_total = total;
    end
    need(quiet >= 300, "the egress ports never stopped with credit returns held");
    for (int s = 0; s < 2; s++)
    for (int p = 0; p < M_PORTS; p++) begin
      longint sent;
      sent = env.fab.link[s][p].vc_flits_from_dut[VC_REQ] - sent0[s][p];
      need(sent == longint'(M_RSV_CREDITS) + longint'(M_SHARED_CREDITS), $sformatf(
           "%s: egress sent %0d request flits on its initial credits, expected %0d",
           env.fab.link[s][p].name(),
           sent,
           M_RSV_CREDITS + M_SHARED_CREDITS
           ));
      env.fab.link[s][p].hold_returns = 0;
    end
  endtask

  // drain check
  task soak_rest(int limit);
    longint t0;
    longint flits0[2];
    bit [31:0] data;
    int busy;
    soak_calm();
    t0 = env.cycle;
    env.drain(limit);
    $display("%s: drained %0d cycles after the offer stopped (limit %0d)", name, env.cycle - t0,
             limit);
    env.wait_cycles(1000);
    for (int i = 0; i < 2; i++) begin
      env.read_ok(i, R_ID_STATUS, data);
      need(data == 32'h1000, $sformatf("inst %0d ID_STATUS %h at rest, expected 1000", i, data));
      env.read_ok(i, R_STORE_STATUS, data);
      need(data == 32'h2000_2000, $sformatf(
           "inst %0d STORE_STATUS %h at rest, expected 20002000", i, data));
    end
    soak_credit_check();
    env.drain(limit);
    env.wait_cycles(1000);
    for (int i = 0; i < 2; i++) begin
      env.read_ok(i, R_ID_STATUS, data);
      need(data == 32'h1000, $sformatf(
           "inst %0d ID_STATUS %h after the credit check, expected 1000", i, data));
    end
    for (int i = 0; i < 2; i++) begin
      flits0[i] = 0;
      for (int p = 0; p < M_PORTS; p++) flits0[i] += env.fab.link[i][p].flits_from_dut;
    end
    busy = 0;
    for (int n = 0; n < 1000; n++) begin
      env.wait_cycles(1);
      for (int i = 0; i < 2; i++) if (env.vif[i].ej_tvalid != 0 || env.vif[i].inj_tvalid != 0) busy++;
    end
    for (int i = 0; i < 2; i++) begin
      longint flits;
      flits = 0;
      for (int p = 0; p < M_PORTS; p++) flits += env.fab.link[i][p].flits_from_dut;
      need(flits == flits0[i], $sformatf("inst %0d sent %0d data flits at rest", i, flits - flits0[i]));
    end
    need(busy == 0, $sformatf("%0d host beats offered or ejected at rest", busy));
  endtask

  // port counters against the scoreboard
  task soak_counters();
    bit [31:0] data;
    for (int i = 0; i < 2; i++) begin
      longint tx;
      longint rx;
      longint want_tx;
      longint want_rx;
      tx = 0;
      rx = 0;
      for (int p = 0; p < M_PORTS; p++) begin
        env.read_ok(i, port_reg(p, int'(PC_TX_PKT)), data);
        tx += longint'(data);
        env.read_ok(i, port_reg(p, int'(PC_RX_PKT)), data);
        rx += longint'(data);
      end
      want_tx = 0;
      want_rx = 0;
      foreach (sb.all[k]) begin
        if (sb.all[k].src == i && sb.all[k].sent) want_tx++;
        if (sb.all[k].cmd.dst_nid == sb.nid[i] && sb.all[k].delivered) want_rx++;
      end
      $display("%s: inst %0d TX_PKT %0d RX_PKT %0d, scoreboard %0d sent and %0d delivered", name,
               i, tx, rx, want_tx, want_rx);
      need(tx == want_tx && rx == want_rx, $sformatf(
           "inst %0d packet counters TX %0d RX %0d, expected %0d and %0d", i, tx, rx, want_tx,
           want_rx));
    end
  endtask

  // receive error counters against the ERROR events taken, with no event lost
  task soak_error_counters();
    bit [31:0] data;
    for (int i = 0; i < 2; i++) begin
      longint sum[4];
      bit [15:0] offsets[4] = '{PC_CRC_ERR, PC_NID_ERR, PC_FRAMING, PC_EVT_LOST};
      bit [7:0] codes[3] = '{ERR_HDR_CRC, ERR_DST_NID, ERR_FRAMING};
      sum = '{0, 0, 0, 0};
      for (int p = 0; p < M_PORTS; p++)
      for (int c = 0; c < 4; c++) begin
        env.read_ok(i, port_reg(p, int'(offsets[c])), data);
        sum[c] += longint'(data);
      end
      $display("%s: inst %0d CRC_ERR %0d NID_ERR %0d FRAMING %0d EVT_LOST %0d", name, i, sum[0],
               sum[1], sum[2], sum[3]);
      need(sum[3] == 0, $sformatf("inst %0d lost %0d ERROR events", i, sum[3]));
      for (int c = 0; c < 3; c++)
        need(sum[c] == longint'(sb.err_count[i][codes[c]]), $sformatf(
             "inst %0d counter %h sums to %0d for %0d ERROR events", i, offsets[c], sum[c],
             sb.err_count[i][codes[c]]));
    end
  endtask

  // claims of the mix
  function void soak_mix_claims();
    int seen[2][M_CLASSES][2];
    int msgs;
    int stream_ok[2][M_STREAMS];
    foreach (sb.all[k]) begin
      brg_pkt p;
      int d;
      p = sb.all[k];
      d = sb.side_of(p.cmd.dst_nid);
      if (!p.delivered || d < 0 || d > 1) continue;
      seen[d][p.cmd.cls][p.cmd.ordered]++;
      if (p.cmd.opcode == OPC_MSG && p.seen_status == ST_NOT_MATCHED) msgs++;
      stream_ok[d][stream_hash(p.src_nid, p.cmd.cls)]++;
    end
    for (int i = 0; i < 2; i++)
    for (int c = 0; c < M_CLASSES; c++)
    for (int o = 0; o < 2; o++)
    need(seen[i][c][o] > 0, $sformatf(
         "no %s packet of class %0d delivered at inst %0d", o == 1 ? "ordered" : "unordered", c, i));
    for (int i = 0; i < 2; i++)
    for (int s = 0; s < M_STREAMS; s++)
    need(stream_ok[i][s] > 0, $sformatf("nothing delivered on stream %0d of inst %0d", s, i));
    need(msgs > 0, "no message delivered NOT_MATCHED");
    need(sb.err_count[0][ERR_LEN_MISMATCH] + sb.err_count[1][ERR_LEN_MISMATCH] > 0,
         "no LEN_MISMATCH in the mix");
    need(sb.err_count[0][ERR_BAD_OPCODE] + sb.err_count[1][ERR_BAD_OPCODE] > 0,
         "no BAD_OPCODE in the mix");
  endfunction

  function int soak_good();
    int n;
    n = 0;
    foreach (sb.all[k]) if (!sb.all[k].bad()) n++;
    return n;
  endfunction

  // random ejection ready and credit returns
  function void soak_shuffle();
    for (int i = 0; i < 2; i++) begin
      env.ej[i].ready_pct = $urandom_range(100, 30);
      for (int s = 0; s < M_STREAMS; s++) env.ej[i].mode[s] = ($urandom_range(9) == 0) ? 1 : 0;
    end
    for (int s = 0; s < 2; s++)
    for (int p = 0; p < M_PORTS; p++) begin
      env.fab.link[s][p].quarter = ($urandom_range(3) == 0);
      env.fab.link[s][p].rtt = $urandom_range(700, 100);
    end
  endfunction

  // all classes, VCs and flow kinds from both streams of both instances at full host rate,
  // random ejection back-pressure and credit returns, for 120,000 cycles
  task soak_mixed();
    localparam int SOAK_CYCLES = 120000;
    longint t_end;
    longint beats0[2][M_STREAMS];
    longint waits0[2][M_STREAMS];
    int good;
    env.bringup();
    for (int i = 0; i < 2; i++) env.inj[i].gap_pct = 0;
    env.fab.hint_pct = 2;
    for (int i = 0; i < 2; i++)
    for (int s = 0; s < M_STREAMS; s++) begin
      beats0[i][s] = env.inj[i].beats_accepted[s];
      waits0[i][s] = env.inj[i].room_waits[s];
    end
    t_end = env.cycle + longint'(SOAK_CYCLES);
    while (env.cycle < t_end) begin
      soak_shuffle();
      soak_run(1000);
    end
    $display("%s: %0d packets offered in %0d cycles", name, sb.all.size(), SOAK_CYCLES);
    for (int i = 0; i < 2; i++)
    for (int s = 0; s < M_STREAMS; s++) begin
      real rate;
      rate = real'(env.inj[i].beats_accepted[s] - beats0[i][s]) / real'(SOAK_CYCLES);
      $display("%s: inst %0d stream %0d took %0.3f beats per cycle, %0d cycles waiting for room",
               name, i, s, rate, env.inj[i].room_waits[s] - waits0[i][s]);
      need(rate >= 0.5, $sformatf("inst %0d stream %0d took %0.3f beats per cycle", i, s, rate));
    end
    soak_rest(20000);
    good = soak_good();
    need(sb.delivered == longint'(good) && sb.acked == longint'(good), $sformatf(
         "%0d of %0d valid packets delivered and %0d acked", sb.delivered, good, sb.acked));
    soak_mix_claims();
    soak_counters();
    finish();
  endtask

  // every link through its handshakes
  task soak_up(int limit, output longint took);
    longint t0;
    bit [31:0] data;
    bit ready;
    t0 = env.cycle;
    ready = 0;
    while (!ready && env.cycle - t0 < longint'(limit)) begin
      soak_feed(4);
      env.wait_cycles(8);
      ready = 1;
      for (int s = 0; s < 2; s++)
      for (int p = 0; p < M_PORTS; p++) begin
        brg_fab_link l;
        l = env.fab.link[s][p];
        if (!l.up || !l.eg_confirmed || !l.in_confirmed) ready = 0;
      end
    end
    took = env.cycle - t0;
    need(ready, $sformatf("links not through their handshakes %0d cycles after the event", limit));

    // the egress takes a few cycles to count the confirming control flit
    for (int i = 0; i < 2; i++) begin
      for (int n = 0; n < 1000; n += 16) begin
        env.read_ok(i, R_PORT_STATUS, data);
        if (data[7:0] == 8'hFF) break;
        env.wait_cycles(16);
      end
      need(data[7:0] == 8'hFF, $sformatf("inst %0d PORT_STATUS %h after the event", i, data));
    end
  endtask

  // link down in mid-packet
  task soak_link_down(int side, int down, output int port);
    int first;
    port  = -1;
    first = $urandom_range(M_PORTS - 1);
    for (int n = 0; n < 3000 && port < 0; n++) begin
      env.wait_cycles(1);
      if (n % 10 == 0) soak_feed(4);
      for (int k = 0; k < M_PORTS; k++) begin
        brg_fab_link l;
        l = env.fab.link[side][(first+k)%M_PORTS];
        if (port < 0 && (l.idx[VC_REQ] > 2 || l.idx[VC_RSP] > 2 || l.open[VC_REQ] != null ||
                         l.open[VC_RSP] != null))
          port = (first + k) % M_PORTS;
      end
    end
    if (port < 0) port = $urandom_range(M_PORTS - 1);
    env.fab.set_link(side, port, 0, env.cycle);
    soak_run(down);
    env.fab.set_link(side, port, 1, env.cycle);
  endtask

  // link events under mixed traffic: every packet delivered once or reported lost, and the
  // full host rate back after each event
  task soak_link();
    string what;
    int side;
    int port;
    longint took;
    longint t_event;
    longint repeats_before;
    int first_clean;
    int counts[5];
    brg_fab_link l;
    env.timeout_ticks = 8;
    env.bringup();
    sb.allow_timeout = 1;
    sb.allow_loss = 1;
    sb.allow_drop = 1;
    sb.allow_rx_err[ERR_FRAMING] = 1;
    soak_resend = 1;
    for (int i = 0; i < 2; i++) begin
      env.inj[i].gap_pct = 0;
      env.ej[i].mode[0] = 0;
      env.ej[i].mode[1] = 0;
      env.ej[i].ready_pct = 80;
    end

    soak_run(1500);
    soak_rate("before any event", -1, 0);
    for (int ev = 0; ev < 7; ev++) begin
      soak_run(1500);
      t_event = env.cycle;
      side = ev % 2;
      port = $urandom_range(M_PORTS - 1);
      l = env.fab.link[side][port];
      case (ev)
        0, 1: begin
          soak_link_down(side, $urandom_range(2000, 300), port);
          what = $sformatf("link %0d/%0d down in mid-packet", side, port);
        end
        2, 5: begin
          l.restart(env.cycle);
          soak_run(300);
          what = $sformatf("peer restart on link %0d/%0d", side, port);
        end
        3: begin
          // the INIT_ACK of Bergamo's fresh INIT comes 2,600 cycles late: two repeats
          repeats_before = l.dut_repeats;
          l.hold_ack = 2600;
          l.restart(env.cycle);
          soak_run(3500);
          need(l.dut_repeats - repeats_before == 2, $sformatf(
               "link %0d/%0d: %0d INIT repeats in 2,600 cycles without INIT_ACK, expected 2",
               side,
               port,
               l.dut_repeats - repeats_before
               ));
          need(l.dut_repeat_gap_max <= 1100, $sformatf(
               "link %0d/%0d: INIT repeated after %0d cycles", side, port, l.dut_repeat_gap_max));
          what = $sformatf("INIT repeats of Bergamo on link %0d/%0d, gap %0d to %0d cycles", side,
                           port, l.dut_repeat_gap_min, l.dut_repeat_gap_max);
        end
        4: begin
          // Bergamo's INIT_ACK after link-up is lost, so the fabric repeats its INIT
          repeats_before = l.fabric_repeats;
          l.lose_init_ack = 1;
          env.fab.set_link(side, port, 0, env.cycle);
          soak_run($urandom_range(400, 100));
          env.fab.set_link(side, port, 1, env.cycle);
          soak_run(2000);
          l.lose_init_ack = 0;
          need(l.fabric_repeats > repeats_before, $sformatf(
               "link %0d/%0d: the fabric never repeated its INIT", side, port));
          what = $sformatf("INIT repeat of the fabric on link %0d/%0d", side, port);
        end
        default: begin
          // header CRC and destination faults toward both instances, and a link flap
          // that drops again right after the fabric's INIT_ACK
          env.fab.corrupt_crc[0] = 1;
          env.fab.corrupt_crc[1] = 2;
          env.fab.corrupt_nid[0] = 1;
          env.fab.corrupt_nid[1] = 1;
          soak_run(1500);
          env.fab.set_link(side, port, 0, env.cycle);
          soak_run(200);
          l.drop_on_init_ack = 1;
          env.fab.set_link(side, port, 1, env.cycle);
          for (int n = 0; n < 3000 && l.up; n += 10) soak_run(10);
          need(!l.up, $sformatf("link %0d/%0d did not drop inside its handshake", side, port));
          l.drop_on_init_ack = 0;
          soak_run(200);
          env.fab.set_link(side, port, 1, env.cycle);
          what = $sformatf("header faults and a flap of link %0d/%0d", side, port);
        end
      endcase
      soak_up(20000, took);
      $display("%s: event %0d at cycle %0d, %s, every link through its handshakes %0d cycles later",
               name, ev, t_event, what, env.cycle - t_event);
      soak_run(1000);
      soak_rate(what, side, port);
    end
    need(env.fab.corrupt_crc[0] == 0 && env.fab.corrupt_crc[1] == 0 &&
         env.fab.corrupt_nid[0] == 0 && env.fab.corrupt_nid[1] == 0,
         "not every header fault was injected");

    // every lost packet times out, the frozen flows resume, then nothing may be lost
    env.drain(60000);
    soak_resume(0);
    env.wait_cycles(500);
    first_clean = sb.all.size();
    soak_run(6000);
    soak_rest(20000);

    counts = '{0, 0, 0, 0, 0};
    foreach (sb.all[k]) begin
      brg_pkt p;
      p = sb.all[k];
      if (p.bad()) continue;
      if (p.outcome == OUT_ACK) counts[0]++;
      else if (p.outcome == OUT_TIMEOUT && p.delivered && !p.framing) counts[1]++;
      else if (p.outcome == OUT_TIMEOUT && p.delivered) counts[2]++;
      else if (p.outcome == OUT_TIMEOUT) counts[3]++;
      else if (p.outcome == OUT_DROP) counts[4]++;
      if (k >= first_clean)
        need(p.outcome == OUT_ACK && p.delivered && !p.framing, $sformatf(
             "%s offered after the last event was not delivered and acked", p.describe()));
    end
    // every payload reached its destination, if need be through copies sent again
    foreach (sb.all[k]) begin
      brg_pkt p;
      p = sb.all[k];
      if (p.bad() || soak_is_copy.exists(p.serial)) continue;
      while (!(p.delivered && !p.framing) && soak_copies.exists(p.serial) &&
             sb.by_serial.exists(soak_copies[p.serial]))
        p = sb.by_serial[soak_copies[p.serial]];
      need(p.delivered && !p.framing, $sformatf(
           "%s never delivered whole, nor any copy sent again", sb.all[k].describe()));
    end
    foreach (soak_probe_pkts[k])
      need(soak_probe_pkts[k].delivered && !soak_probe_pkts[k].framing, $sformatf(
           "%s of a rate probe not delivered", soak_probe_pkts[k].describe()));
    $display(
        "%s: %0d acked, %0d delivered with the ack lost, %0d delivered with a framing error, %0d lost and timed out, %0d dropped FROZEN or PIN_DOWN, %0d flow resumes, %0d packets sent again",
        name, counts[0], counts[1], counts[2], counts[3], counts[4], soak_resumes,
        soak_copies.size());
    need(counts[3] > 0, "the events lost no packet");
    soak_error_counters();
    for (int s = 0; s < 2; s++)
    for (int p = 0; p < M_PORTS; p++) begin
      need(sb.port_down[s][p] == env.fab.link[s][p].falls && sb.port_up[s][p] == env.fab.link[s][p].rises,
           $sformatf("inst %0d port %0d: %0d PORT_DOWN and %0d PORT_UP for %0d falls and %0d rises",
                     s, p, sb.port_down[s][p], sb.port_up[s][p], env.fab.link[s][p].falls,
                     env.fab.link[s][p].rises));
    end
    finish();
  endtask

  // a response class of A whose packets land on the given stream of B
  function int soak_rsp_class(int stream);
    int c;
    do c = $urandom_range(M_CLASSES - 1, 4); while (stream_hash(sb.nid[0], 3'(c)) != stream);
    return c;
  endfunction

  // A sends mostly to B, and no response for the held stream of B; B sends its own mix
  function void soak_bp_feed(int held);
    for (int s = 0; s < M_STREAMS; s++) begin
      while (env.inj[0].queue[s].size() < 4) begin
        int cls;
        if ($urandom_range(99) < 30) begin
          void'(soak_packet(0, s, env.fab.node[$urandom_range(FAB_NODES - 1)].nid, -1));
          continue;
        end
        cls = $urandom_range(M_CLASSES - 1);
        if (held >= 0 && cls >= 4) cls = soak_rsp_class(1 - held);
        void'(soak_packet(0, s, sb.nid[1], cls));
      end
      while (env.inj[1].queue[s].size() < 4) void'(soak_packet(1, s, 0, -1));
    end
  endfunction

  function bit soak_is_rsp_for(brg_pkt p, int stream);
    return p.src == 0 && p.cmd.dst_nid == sb.nid[1] && !p.bad() && p.cmd.cls >= 4 &&
        stream_hash(sb.nid[0], p.cmd.cls) == stream;
  endfunction

  task soak_bp_run(int cycles, int held);
    longint t_end;
    t_end = env.cycle + longint'(cycles);
    while (env.cycle < t_end) begin
      soak_bp_feed(held);
      env.wait_cycles(10);
    end
  endtask

  // B's stream 0 and 1 held low in turn for 8,000 cycles while the other runs: responses
  // for the running stream and acks in both directions keep flowing, and the held
  // requests are delivered once the stream resumes
  task soak_backpressure();
    localparam int STALL = 8000;
    localparam longint RSP_BOUND = 2000;
    localparam longint ACK_BOUND = 3000;
    longint t0[$];
    longint t1[$];
    int held[$];
    int left;
    int n;
    env.bringup();
    for (int i = 0; i < 2; i++) begin
      env.inj[i].gap_pct = 50;
      env.ej[i].mode[0] = 0;
      env.ej[i].mode[1] = 0;
      env.ej[i].ready_pct = 90;
    end

    for (int k = 0; k < 4; k++) begin
      int s;
      int min_shared;
      s = k % 2;
      soak_bp_run(2000, -1);

      // responses for the stream to be held are delivered first, so that it holds requests only
      n = 0;
      do begin
        soak_bp_run(100, s);
        n += 100;
        left = 0;
        foreach (sb.all[j]) if (soak_is_rsp_for(sb.all[j], s) && !sb.all[j].delivered) left++;
        for (int q = 0; q < M_STREAMS; q++) begin
          foreach (env.inj[0].queue[q][j]) if (soak_is_rsp_for(env.inj[0].queue[q][j], s)) left++;
          if (env.inj[0].current[q] != null && soak_is_rsp_for(env.inj[0].current[q], s)) left++;
        end
      end while (left > 0 && n < 20000);
      need(left == 0, $sformatf("responses for stream %0d of B still undelivered before the stall", s));

      t0.push_back(env.cycle);
      held.push_back(s);
      env.ej[1].mode[s] = 1;
      min_shared = M_SHARED_CREDITS;
      for (int c = 0; c < STALL; c += 10) begin
        soak_bp_run(10, s);
        for (int p = 0; p < M_PORTS; p++)
          if (env.fab.link[1][p].cr_sh < min_shared) min_shared = env.fab.link[1][p].cr_sh;
      end
      env.ej[1].mode[s] = 0;
      t1.push_back(env.cycle);
      $display("%s: stream %0d of B held from cycle %0d to %0d, fewest shared credits %0d", name, s,
               t0[k], t1[k], min_shared);
      need(min_shared == 0, $sformatf(
           "held requests of stream %0d never took the shared pool of a port of B", s));
    end
    soak_bp_run(2000, -1);
    soak_rest(20000);

    // checks of each stall
    foreach (t0[k]) begin
      int s;
      int t;
      int rsp;
      int worst_rsp;
      int own;
      int worst_own;
      int peer;
      int worst_peer;
      int waited;
      s = held[k];
      t = 1 - s;
      rsp = 0;
      own = 0;
      peer = 0;
      waited = 0;
      worst_rsp = 0;
      worst_own = 0;
      worst_peer = 0;
      foreach (sb.all[j]) begin
        brg_pkt p;
        p = sb.all[j];
        if (!p.sent || p.bad()) continue;

        // responses for the running stream of B
        if (soak_is_rsp_for(p, t) && p.t_tx >= t0[k] && p.t_tx + RSP_BOUND <= t1[k]) begin
          rsp++;
          if (!p.delivered || p.t_eject - p.t_tx > RSP_BOUND)
            sb.fail($sformatf("%s: response for stream %0d of B sent at cycle %0d during the stall of stream %0d, delivered %0d at %0d",
                              p.describe(), t, p.t_tx, s, p.delivered, p.t_eject));
          else if (int'(p.t_eject - p.t_tx) > worst_rsp) worst_rsp = int'(p.t_eject - p.t_tx);
          sb.checks++;
        end

        // B's own packets are acked
        if (p.src == 1 && p.t_tx >= t0[k] && p.t_tx + ACK_BOUND <= t1[k]) begin
          own++;
          if (p.outcome != OUT_ACK || p.t_outcome - p.t_tx > ACK_BOUND)
            sb.fail($sformatf("%s: sent by B at cycle %0d during the stall, acked at %0d",
                              p.describe(), p.t_tx, p.t_outcome));
          else if (int'(p.t_outcome - p.t_tx) > worst_own) worst_own = int'(p.t_outcome - p.t_tx);
          sb.checks++;
        end

        // packets of A that B delivered are acked to A
        if (p.src == 0 && p.cmd.dst_nid == sb.nid[1] && p.delivered && p.t_eject >= t0[k] &&
            p.t_eject + ACK_BOUND <= t1[k]) begin
          peer++;
          if (p.outcome != OUT_ACK || p.t_outcome - p.t_eject > ACK_BOUND)
            sb.fail($sformatf("%s: delivered at B at cycle %0d during the stall, acked at %0d",
                              p.describe(), p.t_eject, p.t_outcome));
          else if (int'(p.t_outcome - p.t_eject) > worst_peer)
            worst_peer = int'(p.t_outcome - p.t_eject);
          sb.checks++;
        end

        // the held stream gets no response during its stall
        if (soak_is_rsp_for(p, s) && p.t_accept >= t0[k] && p.t_accept <= t1[k])
          sb.fail($sformatf("%s: response for held stream %0d offered during its stall",
                            p.describe(), s));

        // requests held by the stall and delivered after it
        if (p.src == 0 && p.cmd.dst_nid == sb.nid[1] && p.t_tx < t1[k] && p.t_tx >= t0[k] &&
            stream_hash(sb.nid[0], p.cmd.cls) == s && p.delivered && p.t_eject > t1[k])
          waited++;
      end
      $display(
          "%s: stall %0d of stream %0d: %0d responses for stream %0d (worst %0d cycles), %0d packets of B acked (worst %0d), %0d of A acked after delivery (worst %0d), %0d requests delivered after the release",
          name, k, s, rsp, t, worst_rsp, own, worst_own, peer, worst_peer, waited);
      need(rsp >= 10 && own >= 10 && peer >= 10 && waited >= 10, $sformatf(
           "stall %0d: too few packets to judge (%0d responses, %0d and %0d acks, %0d held)",
           k, rsp, own, peer, waited));
    end
    need(sb.delivered == longint'(soak_good()) && sb.acked == longint'(soak_good()),
         "not every packet delivered and acked");
    soak_counters();
    finish();
  endtask

  // a class of A whose packets land on the given stream of B, from first to last
  function int soak_class_for(int stream, int first, int last);
    for (int c = first; c <= last; c++) if (stream_hash(sb.nid[0], 3'(c)) == stream) return c;
    return -1;
  endfunction

  // stream 0 of B held while its requests take the shared pool of port 0: a 4 KiB response
  // for stream 1 must pass, first alone and then behind a short response for stream 0
  task soak_rsp_behind();
    int req0;
    int rsp0;
    int rsp1;
    int n;
    brg_fab_link l;
    brg_pkt alone;
    brg_pkt held;
    brg_pkt behind;
    env.bringup();
    req0 = soak_class_for(0, 0, 3);
    rsp0 = soak_class_for(0, 4, 7);
    rsp1 = soak_class_for(1, 4, 7);
    need(req0 >= 0 && rsp0 >= 0 && rsp1 >= 0, "no class for each stream");
    env.fab.force_port[1] = 0;
    l = env.fab.link[1][0];
    env.ej[1].mode[0] = 1;
    for (int k = 0; k < 8; k++) void'(env.send(0, k % 2, 1, req0, 0, 4096));
    for (n = 0; n < 20000 && !(l.cr_sh == 0 && l.cr_rsv[VC_REQ] == 0); n += 10) env.wait_cycles(10);
    need(l.cr_sh == 0 && l.cr_rsv[VC_REQ] == 0, "the held requests never took the shared pool");

    alone = env.send(0, 1, 1, rsp1, 0, 4096);
    env.wait_cycles(3000);
    need(alone.delivered, "a 4 KiB response for stream 1 waited with no response for stream 0");

    held = env.send(0, 0, 1, rsp0, 0, 64);
    env.wait_cycles(500);
    behind = env.send(0, 1, 1, rsp1, 0, 4096);
    env.wait_cycles(3000);
    $display("%s: response for stream 1 alone delivered %0d, behind a held response %0d", name,
             alone.delivered, behind.delivered);
    need(behind.delivered, "a 4 KiB response for stream 1 waited behind the held stream 0");
    env.ej[1].mode[0] = 2;
    env.fab.force_port[1] = -1;
    env.drain(60000);
    finish();
  endtask
