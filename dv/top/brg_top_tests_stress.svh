  // packets sent by one instance in the current epoch, keyed by header cycle and port
  function void sent_by_time(int src, output brg_pkt by_time[longint]);
    by_time.delete();
    foreach (sb.all[i])
    if (sb.all[i].src == src && sb.all[i].sent && sb.all[i].epoch == sb.epoch[src])
      by_time[sb.all[i].t_tx*M_PORTS+longint'(sb.all[i].tx_port)] = sb.all[i];
  endfunction

  function int sent_count(int src);
    int n;
    n = 0;
    foreach (sb.all[i]) if (sb.all[i].src == src && sb.all[i].sent) n++;
    return n;
  endfunction

  // consecutive uses of one ID: the generation advances by one, and the earlier packet
  // was delivered before the later one left
  function int check_id_reuse(int src);
    brg_pkt by_time[longint];
    brg_pkt last[int];
    brg_pkt p;
    brg_pkt q;
    int reuses;
    reuses = 0;
    sent_by_time(src, by_time);
    foreach (by_time[k]) begin
      p = by_time[k];
      if (last.exists(int'(p.pkt_id))) begin
        q = last[int'(p.pkt_id)];
        reuses++;
        sb.checks++;
        if (p.gen != 4'(q.gen + 4'd1))
          sb.fail($sformatf(
                  "%s took ID %0d gen %0d, its previous use %s had gen %0d",
                  p.describe(),
                  p.pkt_id,
                  p.gen,
                  q.describe(),
                  q.gen
                  ));
        if (q.outcome != OUT_TIMEOUT && (!q.delivered || q.t_eject >= p.t_tx))
          sb.fail($sformatf(
                  "%s took ID %0d at cycle %0d while %s still held it (delivered %0d at %0d)",
                  p.describe(),
                  p.pkt_id,
                  p.t_tx,
                  q.describe(),
                  q.delivered,
                  q.t_eject
                  ));
      end
      last[int'(p.pkt_id)] = p;
    end
    return reuses;
  endfunction

  function int mixed_len();
    int pick;
    pick = $urandom_range(4);
    case (pick)
      0: return $urandom_range(64);
      1: return $urandom_range(960, 65);
      2: return $urandom_range(4096, 961);
      3: return 64 * $urandom_range(64, 1);
      default: return 4096;
    endcase
  endfunction

  // every packet of A through one port whose credits come back slowly, so that its
  // egress buffer stays at its room limit while both streams dispatch to it
  task egress_room_edge();
    int port;
    int pick;
    int dst;
    int cls;
    bit is_ordered;
    int n;
    int off_port;
    brg_fab_link l;
    env.bringup();
    port = $urandom_range(M_PORTS - 1);
    env.write_ok(0, R_PORT_ENABLE, 32'(1 << port));
    env.wait_cycles(50);
    l = env.fab.link[0][port];
    env.inj[0].gap_pct = 0;
    env.evt[0].ready_pct = 100;
    $display("egress_room_edge: A sends on port %0d only", port);
    n = 0;
    for (int phase = 0; phase < 4; phase++) begin
      l.quarter = (phase != 2);
      for (int k = 0; k < 160; k++) begin
        while (env.inj[0].queue[0].size() > 3 && env.inj[0].queue[1].size() > 3) env.wait_cycles(1);
        pick = $urandom_range(9);
        dst = (pick < 5) ? 1 : (pick < 7) ? 2 : -1 - $urandom_range(FAB_NODES - 2);
        cls = $urandom_range(7);
        is_ordered = $urandom_range(9) < 3;
        if (dst < 0) void'(send_node(0, n % 2, -dst, cls, is_ordered, mixed_len()));
        else void'(env.send(0, n % 2, dst, cls, is_ordered, mixed_len()));
        n++;
      end
    end
    env.drain(380000);
    off_port = 0;
    foreach (sb.all[i])
      if (sb.all[i].src == 0 && sb.all[i].sent && sb.all[i].tx_port != port) off_port++;
    need(off_port == 0, $sformatf("%0d packets of A left on a disabled port", off_port));
    $display(
        "egress_room_edge: %0d packets, port %0d idle for lack of credit %0d cycles, room waits %0d and %0d",
        n, port, l.idle_without_credit, env.inj[0].room_waits[0], env.inj[0].room_waits[1]);
    need(l.idle_without_credit > 1000, "the port never ran out of credits");
    need(env.inj[0].room_waits[0] > 100 && env.inj[0].room_waits[1] > 100,
         "a host stream never waited for room");
    need(sb.delivered == longint'(n) && sb.acked == longint'(n),
         "not every packet delivered and acked");
    finish();
  endtask

  // a DATA packet of A to remote node k of the fabric (k >= 1; node 0 is C)
  function brg_pkt send_node(int src, int stream, int k, int cls, bit is_ordered, int len);
    send_t  c;
    brg_pkt p;
    c = env.cmd_of(0, cls, is_ordered, len);
    c.dst_nid = env.fab.node[k].nid;
    c.tag = 32'(sb.serial_next);
    c.rank = 24'($urandom);
    c.ctx = 16'($urandom);
    p = sb.make_pkt(src, stream, c);
    env.inj[src].queue[stream].push_back(p);
    return p;
  endfunction

  // ack flits toward A are held in the fabric while churn_hold is set
  localparam longint HOLD_CYCLE = 64'h7FFF_FFFF_FFFF;
  localparam longint FREE_CYCLE = 1;
  bit churn_hold;
  longint churn_released;

  function void churn_sweep();
    foreach (env.fab.delay_q[i]) begin
      brg_fab_pkt a;
      a = env.fab.delay_q[i];
      if (!a.is_ack || a.to_side != 0 || a.t_ready == HOLD_CYCLE || a.t_ready == FREE_CYCLE)
        continue;
      if (churn_hold) a.t_ready = HOLD_CYCLE;
    end
  endfunction

  // release up to n held ack flits, returning the pairs they carry
  function int churn_release(int n);
    int   pairs;
    ack_t rec;
    pairs = 0;
    foreach (env.fab.delay_q[i]) begin
      if (n == 0) break;
      if (env.fab.delay_q[i].is_ack && env.fab.delay_q[i].t_ready == HOLD_CYCLE) begin
        rec = ack_unpack(env.fab.delay_q[i].flits[0][255:0]);
        pairs += int'(rec.count);
        env.fab.delay_q[i].t_ready = FREE_CYCLE;
        n--;
      end
    end
    churn_released += longint'(pairs);
    return pairs;
  endfunction

  function int churn_held();
    int n;
    n = 0;
    foreach (env.fab.delay_q[i]) if (env.fab.delay_q[i].t_ready == HOLD_CYCLE) n++;
    return n;
  endfunction

  function void churn_fill(int depth);
    for (int s = 0; s < M_STREAMS; s++)
    while (env.inj[0].queue[s].size() < depth) begin
      int k;
      int len;
      k   = $urandom_range(FAB_NODES);
      // mostly one-beat packets, so that IDs are taken in every cycle
      len = ($urandom_range(4) == 0) ? $urandom_range(192) : $urandom_range(64);
      if (k == FAB_NODES) void'(env.send(0, s, 1, $urandom_range(7), $urandom_range(9) == 0, len));
      else void'(send_node(0, s, k, $urandom_range(7), $urandom_range(9) == 0, len));
    end
  endfunction

  // every packet ID in flight with its acks held, then the acks let go in bursts
  task id_churn();
    bit [31:0] data;
    int sent;
    int stable;
    int last_sent;
    int pairs;
    int queued;
    int sent_before;
    int target;
    int limit;
    int waited;
    int progress;
    int reuses;
    int dry_rounds;
    longint in_flight;
    env.bringup();
    for (int p = 0; p < M_PORTS; p++) env.fab.link[0][p].duty = 2944;
    foreach (env.fab.node[k]) env.fab.node[k].duty = 2944;
    env.fab.min_delay = 100;
    env.fab.max_delay = 200;
    env.inj[0].gap_pct = 0;
    env.evt[0].ready_pct = 100;
    env.read_ok(0, R_ID_STATUS, data);
    need(data == 32'h1000, $sformatf("ID_STATUS %h before traffic, expected 1000", data));
    churn_hold = 1;
    churn_released = 0;
    fork
      forever begin
        env.wait_cycles(1);
        churn_sweep();
      end
    join_none

    dry_rounds = 0;
    for (int round = 0; round < 3; round++) begin
      // fill until no ID is left and dispatch stops
      churn_hold = 1;
      stable = 0;
      last_sent = -1;
      for (int n = 0; n < 40000 && stable < 6; n += 100) begin
        churn_fill(64);
        env.wait_cycles(100);
        sent = sent_count(0);
        stable = (sent == last_sent) ? stable + 1 : 0;
        last_sent = sent;
      end
      env.read_ok(0, R_ID_STATUS, data);
      in_flight = longint'(sent_count(0)) - churn_released;
      $display(
          "id_churn: round %0d, %0d sent, %0d acks released, ID_STATUS %0d, %0d ack flits held",
          round, sent_count(0), churn_released, data[12:0], churn_held());
      if (data[12:0] == 0) dry_rounds++;
      need(data[12:0] == 0, $sformatf(
           "round %0d: ID_STATUS %0d with every ack held", round, data[12:0]));
      need(in_flight == 4096, $sformatf(
           "round %0d: %0d packets in flight with their acks held, expected 4096", round, in_flight
           ));

      // let the acks go in four bursts; the freed IDs must be taken again at once
      for (int burst = 0; burst < 4; burst++) begin
        int held;
        held = churn_held();
        churn_fill(2048);
        queued = env.hosts_busy();
        sent_before = sent_count(0);
        pairs = churn_release(burst == 3 ? held : (held + 3) / 4);
        target = (pairs < queued) ? pairs : queued;
        limit = 3 * target + 2000;
        waited = 0;
        progress = 0;
        while (waited < limit && progress < target) begin
          env.wait_cycles(100);
          waited += 100;
          progress = sent_count(0) - sent_before;
        end
        $display("id_churn: round %0d burst %0d, %0d IDs released, %0d sent in %0d cycles", round,
                 burst, pairs, progress, waited);
        need(progress >= target, $sformatf(
             "round %0d burst %0d: %0d IDs released with %0d packets queued, only %0d sent in %0d cycles",
             round,
             burst,
             pairs,
             queued,
             progress,
             limit
             ));
      end
    end

    // let everything go
    churn_hold = 0;
    void'(churn_release(churn_held()));
    env.drain(200000);
    void'(churn_release(churn_held()));
    env.drain(50000);
    env.read_ok(0, R_ID_STATUS, data);
    need(data == 32'h1000, $sformatf("ID_STATUS %h at rest, expected 1000", data));
    reuses = check_id_reuse(0);
    $display("id_churn: %0d packets, %0d ID reuses checked, pool dry in %0d rounds", sb.all.size(),
             reuses, dry_rounds);
    need(reuses > 8192, "fewer than two reuses per ID");
    need(sb.delivered == longint'(sb.all.size()) && sb.acked == longint'(sb.all.size()),
         "not every packet delivered and acked");
    finish();
  endtask

  // cycle from which the ack of each packet of A could reach it, by ID and generation
  longint ack_ready_at[longint];

  function void ack_watch();
    ack_t rec;
    foreach (env.fab.delay_q[i]) begin
      brg_fab_pkt a;
      a = env.fab.delay_q[i];
      if (!a.is_ack || a.to_side != 0 || a.from_port < 0) continue;
      rec = ack_unpack(a.flits[0][255:0]);
      for (int j = 0; j < int'(rec.count) && j < 8; j++)
      ack_ready_at[sb.id_key(0, rec.pkt_id[j], rec.gen[j])] = a.t_ready;
      // marks the flit as recorded; the port an ack flit came from is not used after routing
      a.from_port = -1;
    end
  endfunction

  // an ordered flow entry takes a new port only after the acks of all its earlier packets
  // can have reached A, which is stricter than the scoreboard's delivery rule
  function int check_pin_release();
    brg_pkt by_time[longint];
    brg_pkt earlier[longint][$];
    int port_of[longint];
    int checked;
    longint e;
    longint key;
    brg_pkt p;
    checked = 0;
    sent_by_time(0, by_time);
    foreach (by_time[k]) begin
      p = by_time[k];
      if (!p.cmd.ordered) continue;
      e = sb.entry_key(p);
      if (port_of.exists(e) && port_of[e] != p.tx_port) begin
        foreach (earlier[e][j]) begin
          key = sb.id_key(0, earlier[e][j].pkt_id, earlier[e][j].gen);
          if (!ack_ready_at.exists(key) || ack_ready_at[key] >= p.t_tx)
            sb.fail($sformatf(
                    "%s moved from port %0d to %0d at cycle %0d before the ack of %s could arrive",
                    p.describe(),
                    port_of[e],
                    p.tx_port,
                    p.t_tx,
                    earlier[e][j].describe()
                    ));
        end
        earlier[e].delete();
        checked++;
        sb.checks++;
      end
      earlier[e].push_back(p);
      port_of[e] = p.tx_port;
    end
    return checked;
  endfunction

  // ordered flows of A, first beats of one flow on both streams back to back, with the
  // port weights changed and a port slowed while they run
  task ordered_burst();
    int flow_dst[5] = '{1, 2, 1, -4, 1};
    int flow_cls[5] = '{0, 0, 5, 2, 3};
    bit [31:0] weights[4] = '{32'h201, 32'h000, 32'h0F3, 32'h310};
    int f;
    int dst;
    int cls;
    int size;
    int both;
    int moves;
    brg_pkt first[string];
    env.bringup();
    need(flow_hash(sb.nid[1], 0) == flow_hash(sb.nid[2], 0), "flows (B,0) and (C,0) do not alias");
    env.inj[0].gap_pct = 0;
    env.evt[0].ready_pct = 100;
    env.fab.node_ack_delay = 100;
    fork
      forever begin
        env.wait_cycles(1);
        ack_watch();
      end
    join_none
    for (int phase = 0; phase < 4; phase++) begin
      env.write_ok(0, R_ADAPT_WEIGHT, weights[phase]);
      for (int p = 0; p < M_PORTS; p++) env.fab.link[0][p].quarter = (p == phase);
      $display("ordered_burst: phase %0d, ADAPT_WEIGHT %h, port %0d slow", phase, weights[phase],
               phase);
      for (int burst = 0; burst < 40; burst++) begin
        f = $urandom_range(4);
        size = $urandom_range(24, 4);
        for (int k = 0; k < size; k++) begin
          for (int s = 0; s < M_STREAMS; s++) begin
            if (flow_dst[f] < 0)
              void'(send_node(0, s, -flow_dst[f], flow_cls[f], 1, $urandom_range(64)));
            else void'(env.send(0, s, flow_dst[f], flow_cls[f], 1, $urandom_range(64)));
            if ($urandom_range(9) == 0) begin
              dst = 1 + $urandom_range(1);
              cls = $urandom_range(7);
              void'(env.send(0, s, dst, cls, 0, $urandom_range(512)));
            end
          end
        end
        while (env.inj[0].queue[0].size() > 8 || env.inj[0].queue[1].size() > 8) env.wait_cycles(1);
        if ($urandom_range(3) == 0) env.wait_cycles($urandom_range(1500, 200));
      end
    end
    env.drain(300000);

    // first beats of one flow accepted on both streams in one cycle
    both = 0;
    foreach (sb.all[i]) begin
      string k;
      if (sb.all[i].src != 0 || !sb.all[i].cmd.ordered) continue;
      k = $sformatf("%0d %0d", sb.entry_key(sb.all[i]), sb.all[i].t_accept);
      if (first.exists(k) && first[k].stream != sb.all[i].stream) both++;
      else first[k] = sb.all[i];
    end
    moves = check_pin_release();
    $display(
        "ordered_burst: %0d same-cycle first beats of one flow, %0d port changes of idle flows",
        both, moves);
    need(both >= 20, "too few first beats of one flow on both streams in one cycle");
    need(moves >= 4, "ordered flows never took a new port");
    need(sb.delivered == longint'(sb.all.size()) && sb.acked == longint'(sb.all.size()),
         "not every packet delivered and acked");
    finish();
  endtask

  // host stream space of A: 16 flits per class, 65 for the response classes, 62 shared
  localparam int ROOM_NEED = 65;
  localparam int ROOM_WINDOW = 6;
  typedef struct {
    int cls;
    int flits;
    longint t_accept;
  } room_pkt_t;
  bit room_on;
  int room_cr[M_STREAMS][M_CLASSES];
  int room_rp[M_STREAMS];
  int room_sh[M_STREAMS];
  room_pkt_t room_pend[M_STREAMS][$];
  int room_beat[M_STREAMS];
  bit [7:0] room_vc;
  bit [7:0] room_vc_old;
  longint room_vc_until;
  longint room_checks;
  longint room_edges;
  longint room_fail_cycles;
  int room_admitted;

  function void room_reset();
    for (int s = 0; s < M_STREAMS; s++) begin
      for (int c = 0; c < M_CLASSES; c++) room_cr[s][c] = 16;
      room_rp[s] = 65;
      room_sh[s] = 62;
      room_pend[s].delete();
    end
  endfunction

  function int room_avail(int cr[M_CLASSES], int rp, int sh, bit [7:0] vc, int c);
    return cr[c] + (vc[c] ? rp : 0) + sh;
  endfunction

  // take a packet's space: class reserve first, then the response pool, then shared
  function void room_take(inout int cr[M_CLASSES], inout int rp, inout int sh, input bit [7:0] vc,
                          input int c, input int n);
    int t;
    t = (n < cr[c]) ? n : cr[c];
    cr[c] -= t;
    n -= t;
    if (vc[c]) begin
      t = (n < rp) ? n : rp;
      rp -= t;
      n -= t;
    end
    sh -= n;
  endfunction

  // the room bits must be those of some number k of the waiting packets admitted, where a
  // packet past the window that fits must have been admitted
  function bit room_matches(int s, bit [7:0] seen, bit [7:0] vc, output bit [7:0] want);
    int cr[M_CLASSES];
    int rp;
    int sh;
    int pending;
    bit fits;
    bit [7:0] bits;
    cr = room_cr[s];
    rp = room_rp[s];
    sh = room_sh[s];
    for (int k = 0; k <= room_pend[s].size(); k++) begin
      pending = 0;
      for (int i = k; i < room_pend[s].size(); i++) pending += room_pend[s][i].flits;
      for (int c = 0; c < M_CLASSES; c++) begin
        bits[c] = room_avail(cr, rp, sh, vc, c) >= ROOM_NEED + pending;
        if (k == 0 && room_avail(cr, rp, sh, vc, c) - pending inside {ROOM_NEED - 1, ROOM_NEED})
          room_edges++;
      end
      if (k == 0) want = bits;
      fits = k < room_pend[s].size() &&
          room_avail(cr, rp, sh, vc, room_pend[s][k].cls) >= room_pend[s][k].flits;
      if (bits == seen && !(fits && now_cycle() > room_pend[s][k].t_accept + longint'(ROOM_WINDOW)))
        return 1;
      if (!fits) break;
      room_take(cr, rp, sh, vc, room_pend[s][k].cls, room_pend[s][k].flits);
    end
    return 0;
  endfunction

  function longint now_cycle();
    return env.cycle;
  endfunction

  // the oldest waiting packet is past the window and fits
  function bit room_due(int s);
    int avail;
    if (room_pend[s].size() == 0) return 0;
    if (now_cycle() <= room_pend[s][0].t_accept + longint'(ROOM_WINDOW)) return 0;
    avail = room_avail(room_cr[s], room_rp[s], room_sh[s], room_vc, room_pend[s][0].cls);
    return avail >= room_pend[s][0].flits;
  endfunction

  // one cycle of the room monitor: compare, then record the first beats of this edge
  function void room_step();
    bit [7:0] seen;
    bit [7:0] want;
    bit ok;
    bit due;
    bit [127:0] user;
    room_pkt_t p;
    for (int s = 0; s < M_STREAMS; s++) begin
      seen = env.vif[0].inj_room[s*M_CLASSES+:M_CLASSES];
      ok   = room_matches(s, seen, room_vc, want);
      if (!ok && now_cycle() <= room_vc_until) ok = room_matches(s, seen, room_vc_old, want);
      room_checks++;
      if (!ok) begin
        room_fail_cycles++;
        if (room_fail_cycles <= 10)
          sb.fail($sformatf(
                  "cycle %0d stream %0d: o_inj_room %b, model %b (free reserve %0d..., response %0d, shared %0d, %0d waiting)",
                  now_cycle(),
                  s,
                  seen,
                  want,
                  room_cr[s][0],
                  room_rp[s],
                  room_sh[s],
                  room_pend[s].size()
                  ));
      end

      // packets past the window that fit are admitted for good
      due = room_due(s);
      while (due) begin
        room_take(room_cr[s], room_rp[s], room_sh[s], room_vc, room_pend[s][0].cls,
                  room_pend[s][0].flits);
        void'(room_pend[s].pop_front());
        room_admitted++;
        due = room_due(s);
      end

      if (env.vif[0].inj_tvalid[s] && env.vif[0].inj_tready[s]) begin
        if (room_beat[s] == 0) begin
          user = env.vif[0].inj_tuser[s*128+:128];
          p.cls = int'(user[107:105]);
          p.flits = payload_flits(user[28:16]) + 1;
          p.t_accept = now_cycle();
          room_pend[s].push_back(p);
        end
        room_beat[s] = env.vif[0].inj_tlast[s] ? 0 : room_beat[s] + 1;
      end
    end
  endfunction

  // the model's space of class c on stream s once every waiting packet is admitted
  function int room_settled(int s, int c);
    int cr [M_CLASSES];
    int rp;
    int sh;
    cr = room_cr[s];
    rp = room_rp[s];
    sh = room_sh[s];
    foreach (room_pend[s][i]) begin
      if (room_avail(cr, rp, sh, room_vc, room_pend[s][i].cls) < room_pend[s][i].flits) break;
      room_take(cr, rp, sh, room_vc, room_pend[s][i].cls, room_pend[s][i].flits);
    end
    return room_avail(cr, rp, sh, room_vc, c);
  endfunction

  // one packet of n flits on stream s of A, offered with or without looking at the room bit;
  // one that keeps to the bit must be taken without a stall past its header cycle
  task room_offer(int s, int c, int n);
    brg_pkt p;
    int len;
    bit obey;
    longint t0;
    int limit;
    len = (n <= 1) ? 0 : 64 * (n - 2) + $urandom_range(64, 1);
    obey = room_settled(s, c) >= ROOM_NEED;
    env.inj[0].obey_room[s] = obey;
    p = env.send(0, s, 1 + $urandom_range(1), c, 0, len);
    t0 = env.cycle;
    limit = stream_beats(13'(len)) + 12;
    while (!p.complete && env.cycle - t0 < longint'(limit) + 40) env.wait_cycles(1);
    if (obey && !p.complete)
      sb.fail($sformatf(
              "%s offered with its room bit high not taken in %0d cycles", p.describe(), limit + 40
              ));
    env.wait_cycles(ROOM_WINDOW + 40);
    env.inj[0].obey_room[s] = 1;
  endtask

  // walk class c of stream s down to 66, 65 and 64 free flits, then use part of the rest
  task room_walk(int s, int c);
    int avail;
    int targets[3] = '{ROOM_NEED + 1, ROOM_NEED, ROOM_NEED - 1};
    foreach (targets[i]) begin
      avail = room_settled(s, c);
      while (avail - targets[i] > ROOM_NEED) begin
        room_offer(s, c, $urandom_range(ROOM_NEED, 33));
        avail = room_settled(s, c);
      end
      if (avail - targets[i] >= 1) room_offer(s, c, avail - targets[i]);
    end
    avail = room_settled(s, c);
    if (avail >= 2) room_offer(s, c, $urandom_range((avail > ROOM_NEED) ? ROOM_NEED : avail, 1));
  endtask

  task room_fill(int s);
    int order[M_CLASSES] = '{0, 1, 4, 2, 5, 3, 6, 7};
    order.shuffle();
    foreach (order[i]) room_walk(s, order[i]);
  endtask

  task class_reserve_edge();
    int stuck_cls;
    int n;
    bit stuck;
    env.bringup();
    env.inj[0].gap_pct = 0;
    env.evt[0].ready_pct = 100;
    room_vc = 8'hF0;
    room_vc_old = 8'hF0;
    room_reset();

    // no port may be chosen, so nothing leaves the host buffers and the space is exact
    env.write_ok(0, R_PORT_ENABLE, 0);
    env.wait_cycles(50);
    room_on = 1;
    fork
      forever begin
        env.wait_cycles(1);
        if (room_on) room_step();
      end
    join_none
    env.wait_cycles(20);
    room_fill(0);
    room_fill(1);

    // a maximum-size packet of a request class that does not fit waits and counts
    stuck_cls = 1;
    for (int c = 2; c < 4; c++) if (room_settled(0, c) < room_settled(0, stuck_cls)) stuck_cls = c;
    n = room_settled(0, stuck_cls) + 1;
    if (n > ROOM_NEED) n = ROOM_NEED;
    stuck = room_settled(0, stuck_cls) < n;
    env.inj[0].obey_room[0] = 0;
    void'(env.send(0, 0, 1, stuck_cls, 0, 64 * (n - 1)));
    env.wait_cycles(200);
    need(room_pend[0].size() == (stuck ? 1 : 0), $sformatf(
         "%0d packets waiting for space on stream 0, expected %0d", room_pend[0].size(), stuck));

    // class 0 moves to the response VC and back
    room_vc_old = room_vc;
    room_vc = 8'hF1;
    room_vc_until = env.cycle + 64;
    env.write_ok(0, R_CLASS_VC, 32'(room_vc));
    room_vc_until = env.cycle + 16;
    env.wait_cycles(200);
    room_vc_old = room_vc;
    room_vc = 8'hF0;
    room_vc_until = env.cycle + 64;
    env.write_ok(0, R_CLASS_VC, 32'(room_vc));
    room_vc_until = env.cycle + 16;
    env.wait_cycles(200);

    // release everything; the space must come back in full
    room_on = 0;
    env.inj[0].obey_room[0] = 1;
    env.write_ok(0, R_PORT_ENABLE, 32'hF);
    env.drain(100000);
    room_reset();
    room_beat = '{0, 0};
    room_on   = 1;
    env.wait_cycles(200);

    // a second walk over both streams with the ports held again
    env.write_ok(0, R_PORT_ENABLE, 0);
    env.wait_cycles(50);
    room_fill(1);
    room_fill(0);
    env.wait_cycles(100);
    room_on = 0;
    env.write_ok(0, R_PORT_ENABLE, 32'hF);
    env.drain(100000);
    $display(
        "class_reserve_edge: %0d room comparisons, %0d class bits at 64 or 65 free, %0d failing cycles, %0d packets admitted",
        room_checks, room_edges, room_fail_cycles, room_admitted);
    need(room_edges > 200, "the walk never held a class at 64 or 65 free flits");
    need(room_fail_cycles == 0, $sformatf(
         "o_inj_room differed from the model in %0d cycles", room_fail_cycles));
    need(room_admitted >= 40, "too few packets admitted to walk the classes");
    need(sb.delivered == longint'(sb.all.size()) && sb.acked == longint'(sb.all.size()),
         "not every packet delivered and acked");
    finish();
  endtask

  // purges of one context of B while posts and messages of it and of other contexts
  // keep arriving, with both stores nearly full so that freed entries are reused
  localparam int PURGE_CTX = 70;
  localparam int PURGE_OTHERS = 3;
  localparam int PURGE_FILL = 6144;

  typedef struct {
    bit [23:0] rank;
    bit [31:0] tag;
  } purge_key_t;
  int purge_bins[bit [10:0]];

  function purge_key_t purge_new_key(int ctx);
    purge_key_t k;
    bit [10:0] bin;
    bit [10:0] src_bin;
    bit [10:0] tag_bin;
    int len;
    int longest;
    do begin
      k.rank = 24'($urandom);
      k.tag = $urandom;
      bin = match_model::bin_exact(16'(ctx), k.rank, k.tag);
      src_bin = match_model::bin_any_src(16'(ctx), k.tag);
      tag_bin = match_model::bin_any_tag(16'(ctx), k.rank);
      len = sb.matcher[1].ref_model.posted_len[0][bin];
      if (purge_bins.exists(bin)) len += purge_bins[bin];
      longest = len;
      if (sb.matcher[1].ref_model.unexp_len[0][bin] > longest)
        longest = sb.matcher[1].ref_model.unexp_len[0][bin];
      if (sb.matcher[1].ref_model.unexp_len[1][src_bin] > longest)
        longest = sb.matcher[1].ref_model.unexp_len[1][src_bin];
      if (sb.matcher[1].ref_model.unexp_len[2][tag_bin] > longest)
        longest = sb.matcher[1].ref_model.unexp_len[2][tag_bin];
    end while (longest >= match_model::CHAIN_LIMIT - 2);
    purge_bins[bin] = purge_bins.exists(bin) ? purge_bins[bin] + 1 : 1;
    return k;
  endfunction

  function brg_pkt purge_msg(int ctx, purge_key_t k);
    send_t c;
    c = env.cmd_of(1, $urandom_range(3), 0, $urandom_range(256), OPC_MSG, 16'(ctx), k.rank, k.tag);
    return env.send_cmd(0, $urandom_range(1), c);
  endfunction

  task purge_traffic();
    int ctxs[PURGE_OTHERS+1];
    purge_key_t posted[int][$];
    purge_key_t stored[int][$];
    purge_key_t k;
    purge_key_t next_posted[int][$];
    purge_key_t next_stored[int][$];
    brg_pkt msgs[$];
    int purges;
    int done_count;
    bit x_on;
    bit x_disable_now;
    int cookie;
    bit [31:0] data;
    int count[bit [10:0]];
    int hcount[3][bit [10:0]];
    bit [10:0] bin;
    bit [31:0] state;
    send_t c;
    int posted_free;
    int unexp_free;
    int matched;
    int stored_count;
    int not_matched;
    bit full;
    int active;
    longint t_disable[$];
    env.bringup();
    env.evt[1].ready_pct = 100;
    ctxs[0] = PURGE_CTX;
    for (int i = 1; i <= PURGE_OTHERS; i++) ctxs[i] = PURGE_CTX + i;
    foreach (ctxs[i]) enable_ctx(1, ctxs[i], $urandom);
    enable_ctx(1, PURGE_CTX + 10);

    // fill the posted store of a bystander context, no bin over 12
    for (int n = 0; n < PURGE_FILL; n++) begin
      bit [23:0] rank;
      bit [31:0] tag;
      do begin
        rank = 24'($urandom);
        tag  = $urandom;
        bin  = match_model::bin_exact(16'(PURGE_CTX + 10), rank, tag);
        full = count.exists(bin) && count[bin] >= 12;
      end while (full);
      count[bin] = count.exists(bin) ? count[bin] + 1 : 1;
      env.post_cmd(1, RC_POST, 16'(PURGE_CTX + 10), rank, tag, 32'hF000_0000 + 32'(n));
      while (env.cmd[1].queue.size() > 32) env.wait_cycles(20);
    end
    while (env.cmd[1].queue.size() > 0) env.wait_cycles(20);

    // and its unexpected store, no bin of the three header indexes over 12
    for (int n = 0; n < PURGE_FILL; n++) begin
      bit [23:0] rank;
      bit [31:0] tag;
      bit [10:0] key_bins[3];
      bit ok;
      do begin
        rank = 24'($urandom);
        tag = $urandom;
        key_bins[0] = match_model::bin_exact(16'(PURGE_CTX + 10), rank, tag);
        key_bins[1] = match_model::bin_any_src(16'(PURGE_CTX + 10), tag);
        key_bins[2] = match_model::bin_any_tag(16'(PURGE_CTX + 10), rank);
        ok = 1'b1;
        for (int i = 0; i < 3; i++)
        if (hcount[i].exists(key_bins[i]) && hcount[i][key_bins[i]] >= 12) ok = 1'b0;
      end while (!ok);
      for (int i = 0; i < 3; i++)
      hcount[i][key_bins[i]] = hcount[i].exists(key_bins[i]) ? hcount[i][key_bins[i]] + 1 : 1;
      c = env.cmd_of(1, n % 4, 0, 0, OPC_MSG, 16'(PURGE_CTX + 10), rank, tag);
      void'(env.send_cmd(0, n % 2, c));
      while (env.inj[0].queue[0].size() > 16 || env.inj[0].queue[1].size() > 16)
      env.wait_cycles(10);
    end
    env.drain(100000);
    env.read_ok(1, R_STORE_STATUS, data);
    posted_free = match_model::POSTED_ENTRIES - PURGE_FILL;
    unexp_free  = match_model::UNEXP_ENTRIES - PURGE_FILL;
    need(int'(data[13:0]) == posted_free && int'(data[29:16]) == unexp_free, $sformatf(
         "STORE_STATUS %h after %0d posts and %0d stored headers", data, PURGE_FILL, PURGE_FILL));

    // with every bin row holding entries a purge walks them all and takes tens of
    // thousands of cycles, so rounds go on until two purges have ended
    cookie = 0;
    purges = 0;
    x_on   = 1;
    active = 0;
    for (int round = 0; round < 90; round++) begin
      if (x_on && active >= 1 && event_count(1, EV_DISABLE_DONE, PURGE_CTX) >= 2) break;
      x_disable_now = x_on && active >= 2;
      purge_bins.delete();

      // re-enable the purged context once its purge has completed
      if (!x_on && event_count(1, EV_DISABLE_DONE, PURGE_CTX) == purges) begin
        enable_ctx(1, PURGE_CTX, $urandom);
        x_on   = 1;
        active = 0;
      end

      // posts: new keys, keys of last round's stored headers, and for the purged context
      // keys that no message will name; the disable comes in the middle of them
      foreach (ctxs[i]) begin
        next_posted[ctxs[i]].delete();
        next_stored[ctxs[i]].delete();
      end
      for (int n = 0; n < 24; n++) begin
        foreach (ctxs[i]) begin
          int ctx;
          ctx = ctxs[i];
          if (ctx == PURGE_CTX && x_disable_now && n == 12) begin
            env.post_cmd(1, RC_CTX_DISABLE, 16'(PURGE_CTX));
            x_on = 0;
            purges++;
          end
          k = purge_new_key(ctx);
          if (ctx != PURGE_CTX || x_on) next_posted[ctx].push_back(k);
          env.post_cmd(1, RC_POST, 16'(ctx), k.rank, k.tag, 32'hC000_0000 + 32'(cookie++));
          if (stored[ctx].size() > 0) begin
            k = stored[ctx].pop_front();
            env.post_cmd(1, RC_POST, 16'(ctx), k.rank, k.tag, 32'hC000_0000 + 32'(cookie++));
          end
          if (ctx == PURGE_CTX && n % 3 == 0) begin
            k = purge_new_key(ctx);
            env.post_cmd(1, RC_POST, 16'(ctx), k.rank, k.tag, 32'hC000_0000 + 32'(cookie++));
          end
        end
        while (env.cmd[1].queue.size() > 16) env.wait_cycles(10);
      end
      while (env.cmd[1].queue.size() > 0) env.wait_cycles(10);
      if (x_disable_now) t_disable.push_back(sb.t_cmd[1]);
      env.wait_cycles(100);

      // messages: keys just posted, and new keys that are stored
      for (int n = 0; n < 24; n++) begin
        foreach (ctxs[i]) begin
          int ctx;
          ctx = ctxs[i];
          if (next_posted[ctx].size() > 0)
            msgs.push_back(purge_msg(ctx, next_posted[ctx].pop_front()));
          k = purge_new_key(ctx);
          if (ctx != PURGE_CTX || x_on) next_stored[ctx].push_back(k);
          msgs.push_back(purge_msg(ctx, k));
        end
        while (env.inj[0].queue[0].size() > 8 || env.inj[0].queue[1].size() > 8)
        env.wait_cycles(10);
      end
      env.drain(60000);
      foreach (ctxs[i]) stored[ctxs[i]] = next_stored[ctxs[i]];
      if (!x_on) stored[PURGE_CTX].delete();
      if (x_on) active++;
      env.write_ok(1, R_CTX_SELECT, PURGE_CTX);
      env.read_ok(1, R_CTX_STATE, state);
      env.read_ok(1, R_STORE_STATUS, data);
      $display(
          "purge_traffic: round %0d ends at cycle %0d, %0d purges, context %0d state %0d, STORE_STATUS %h, model %0d and %0d free, %0d messages",
          round, env.cycle, purges, PURGE_CTX, state, data, sb.matcher[1].ref_model.posted_free(),
          sb.matcher[1].ref_model.unexp_free(), msgs.size());
    end

    // the last purge, then the stores must hold what the model holds
    if (x_on) begin
      env.post_cmd(1, RC_CTX_DISABLE, 16'(PURGE_CTX));
      purges++;
    end
    if (x_on) begin
      while (env.cmd[1].queue.size() > 0) env.wait_cycles(10);
      t_disable.push_back(sb.t_cmd[1]);
    end
    wait_event(1, EV_DISABLE_DONE, PURGE_CTX, purges, 100000);
    foreach (t_disable[i]) $display("purge_traffic: purge %0d taken at cycle %0d", i, t_disable[i]);
    foreach (sb.ev_log[1][e])
      if (sb.ev_log[1][e][127:124] == EV_DISABLE_DONE)
        $display(
            "purge_traffic: DISABLE_DONE of context %0d at cycle %0d",
            sb.ev_log[1][e][15:0],
            sb.ev_cycle[1][e]
        );
    env.wait_cycles(500);
    env.read_ok(1, R_STORE_STATUS, data);
    posted_free = sb.matcher[1].ref_model.posted_free();
    unexp_free  = sb.matcher[1].ref_model.unexp_free();
    $display("purge_traffic: STORE_STATUS %h, model %0d free posted and %0d free unexpected", data,
             posted_free, unexp_free);
    need(int'(data[13:0]) == posted_free && int'(data[29:16]) == unexp_free, $sformatf(
         "STORE_STATUS %h, model gives %0d free posted and %0d free unexpected",
         data,
         posted_free,
         unexp_free
         ));
    done_count = event_count(1, EV_DISABLE_DONE, PURGE_CTX);
    need(done_count == purges, $sformatf(
         "%0d DISABLE_DONE events for %0d purges", done_count, purges));
    need(purges >= 3, "fewer than three purges");
    matched = count_status(msgs, ST_MATCHED);
    stored_count = count_status(msgs, ST_UNEXPECTED);
    not_matched = count_status(msgs, ST_NOT_MATCHED);
    $display(
        "purge_traffic: %0d MATCHED, %0d UNEXPECTED, %0d NOT_MATCHED, %0d MATCH events, %0d rejected posts",
        matched, stored_count, not_matched, sb.ev_count[1][EV_MATCH],
        sb.ev_count[1][EV_POST_REJECTED]);
    need(matched > 500 && stored_count > 500 && not_matched > 20, "too few results of each kind");
    need(sb.ev_count[1][EV_MATCH] > 500 && sb.ev_count[1][EV_POST_REJECTED] > 20,
         "too few MATCH events or rejected posts");
    need(sb.ev_count[1][EV_HANDOFF] == 0, "a context was handed off");
    finish();
  endtask
