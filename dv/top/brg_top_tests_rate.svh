// a packet at the receiving instance, from its head flit to its last beat
class brg_rate_pkt;
  longint key;
  int stream;
  int port;
  int vc;
  int flits;
  bit message;
  bit exempt;
  bit backlog;
  longint arrived[$];
  longint t_ready;
  int beats;
  bit started;
  bit done;
  longint t_last;
  brg_rate_pkt ahead;
endclass

// flit arrivals at the ports and beats on the ejection streams of one instance; counts every
// cycle in which tready is high, no beat is valid and a complete packet for the stream waits
class brg_rate_monitor;
  virtual brg_top_if vif;
  brg_top_sb sb;
  int inst;
  string name;
  longint now;

  // a packet waits once these cycles have passed since its tail flit
  int wait_data;
  int wait_match;
  int match_step;
  bit exempt_ctx[int];

  brg_rate_pkt open[M_PORTS][2];
  brg_rate_pkt last[M_PORTS][2][M_STREAMS];
  brg_rate_pkt by_key[longint];
  brg_rate_pkt queued[M_STREAMS][$];
  brg_rate_pkt current[M_STREAMS];
  int messages_waiting;

  // statistics
  longint complete;
  longint finished;
  longint beats[M_STREAMS];
  longint idle_ready[M_STREAMS];
  longint misses[M_STREAMS];
  longint ack_flits[M_PORTS];
  longint ack_all_ports;
  int reported;

  // drain window: from the first cycle with tready high after arm() to the last backlog beat
  bit armed[M_STREAMS];
  longint backlog_left[M_STREAMS];
  longint backlog_packets[M_STREAMS];
  longint backlog_beats[M_STREAMS];
  longint t_open[M_STREAMS];
  longint t_close[M_STREAMS];
  longint window_beats[M_STREAMS];
  longint window_idle[M_STREAMS];
  longint window_ack_all;

  // a packet that starts before the one ahead of it from its port, VC and stream has left
  longint order_errors;

  function new(virtual brg_top_if bus, brg_top_sb board, int index, string test_name);
    vif = bus;
    sb = board;
    inst = index;
    name = test_name;
    wait_data = 10;
    wait_match = 16;
    match_step = 4;
    for (int s = 0; s < M_STREAMS; s++) begin
      t_open[s]  = -1;
      t_close[s] = -1;
    end
  endfunction

  function longint key_of(bit [19:0] src_nid, bit [11:0] pkt_id, bit [3:0] gen);
    return (longint'(src_nid) << 16) | (longint'(pkt_id) << 4) | longint'(gen);
  endfunction

  function void take_flit(int p, bit [511:0] flit, side_t sd);
    brg_rate_pkt r;
    hdr_t h;
    int v;
    v = int'(sd.vc);
    if (sd.head) begin
      h = hdr_unpack(flit[255:0]);
      r = new();
      r.key = key_of(h.src_nid, h.pkt_id, h.gen);
      r.stream = stream_hash(h.src_nid, h.cls);
      r.port = p;
      r.vc = v;
      r.flits = payload_flits(h.len) + 1;
      r.message = (h.opcode == OPC_MSG) && v == VC_REQ;
      r.exempt = r.message && exempt_ctx.exists(int'(h.ctx));
      r.ahead = last[p][v][r.stream];
      last[p][v][r.stream] = r;
      open[p][v] = r;
      by_key[r.key] = r;
    end
    r = open[p][v];
    if (r == null) return;
    r.arrived.push_back(now);
    if (!sd.tail) return;
    open[p][v] = null;
    if (r.arrived.size() != r.flits)
      sb.fail($sformatf(
              "%s: inst %0d port %0d packet of %0d flits arrived with %0d",
              name,
              inst,
              p,
              r.flits,
              r.arrived.size()
              ));

    // a message also waits for its match result, one decision per match_step cycles
    if (r.message) begin
      r.t_ready = now + longint'(wait_match) + longint'(match_step * messages_waiting);
      messages_waiting++;
    end else begin
      r.t_ready = now + longint'(wait_data);
    end
    queued[r.stream].push_back(r);
    complete++;
  endfunction

  function bit ahead_done(brg_rate_pkt r);
    return r.ahead == null || (r.ahead.done && r.ahead.t_last < now);
  endfunction

  // the packet that makes an idle cycle a miss, if any
  function brg_rate_pkt waiting(int s);
    if (current[s] != null) begin
      int k;
      k = current[s].beats;
      if (k < current[s].arrived.size() && current[s].arrived[k] + longint'(wait_data) <= now)
        return current[s];
      return null;
    end
    foreach (queued[s][i]) begin
      brg_rate_pkt r;
      r = queued[s][i];
      if (!r.exempt && r.t_ready <= now && ahead_done(r)) return r;
    end
    return null;
  endfunction

  function void start_packet(int s, bit [511:0] data);
    hdr_t h;
    brg_rate_pkt r;
    longint k;
    h = hdr_unpack(data[255:0]);
    k = key_of(h.src_nid, h.pkt_id, h.gen);
    if (!by_key.exists(k)) begin
      sb.fail($sformatf(
              "%s: inst %0d stream %0d header beat of id %0d/%0d from %h, which never arrived",
              name,
              inst,
              s,
              h.pkt_id,
              h.gen,
              h.src_nid
              ));
      return;
    end
    r = by_key[k];
    foreach (queued[s][i]) begin
      if (queued[s][i] == r) begin
        queued[s].delete(i);
        break;
      end
    end
    if (r.message) messages_waiting--;
    if (r.ahead != null && !r.ahead.done) begin
      order_errors++;
      sb.fail($sformatf(
              "%s: inst %0d stream %0d started id %0d/%0d from port %0d VC %0d before the packet ahead of it",
              name,
              inst,
              s,
              h.pkt_id,
              h.gen,
              r.port,
              r.vc
              ));
    end
    r.started = 1;
    r.ahead = null;
    current[s] = r;
  endfunction

  function void sample_streams();
    for (int s = 0; s < M_STREAMS; s++) begin
      bit valid;
      bit ready;
      valid = vif.ej_tvalid[s];
      ready = vif.ej_tready[s];
      if (armed[s] && ready && t_open[s] < 0) t_open[s] = now;
      if (ready && valid) begin
        if (current[s] == null) start_packet(s, vif.ej_tdata[s*512+:512]);
        beats[s]++;
        if (t_open[s] >= 0 && t_close[s] < 0) window_beats[s]++;
        if (current[s] != null) begin
          current[s].beats++;
          if (vif.ej_tlast[s]) begin
            current[s].done   = 1;
            current[s].t_last = now;
            by_key.delete(current[s].key);
            finished++;
            if (current[s].backlog) begin
              backlog_left[s]--;
              if (backlog_left[s] == 0) t_close[s] = now;
            end
            current[s] = null;
          end
        end
      end else if (ready) begin
        brg_rate_pkt r;
        idle_ready[s]++;
        if (t_open[s] >= 0 && t_close[s] < 0) window_idle[s]++;
        r = waiting(s);
        if (r != null) begin
          string what;
          misses[s]++;
          if (reported < 8) begin
            if (r.message) what = "message";
            else what = "packet";
            reported++;
            $display(
                "%s: inst %0d stream %0d idle with tready high at monitor cycle %0d while a %s from port %0d VC %0d waits (%0d of %0d flits, tail at %0d, waiting from %0d, %0d beats taken)",
                name, inst, s, now, what, r.port, r.vc, r.arrived.size(), r.flits,
                r.arrived[r.arrived.size()-1], r.t_ready, r.beats);
          end
        end
      end
    end
  endfunction

  function void sample ();
    int acks;
    now++;
    acks = 0;
    for (int p = 0; p < M_PORTS; p++) begin
      side_t sd;
      if (!vif.rx_valid[p]) continue;
      sd = side_unpack(vif.rx_side[p*6+:6]);
      if (sd.ctrl) continue;
      if (int'(sd.vc) == VC_ACK) begin
        ack_flits[p]++;
        acks++;
      end else if (int'(sd.vc) < 2) begin
        take_flit(p, vif.rx_data[p*512+:512], sd);
      end
    end
    if (acks == M_PORTS) begin
      ack_all_ports++;
      if (t_open[0] >= 0 && (t_close[0] < 0 || t_close[1] < 0)) window_ack_all++;
    end
    sample_streams();
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      sample ();
    end
  endtask

  // every complete packet counts as waiting from now, once the test knows its result is made
  function void all_ready(bit messages);
    for (int s = 0; s < M_STREAMS; s++)
    foreach (queued[s][i]) if (messages || !queued[s][i].message) queued[s][i].t_ready = now;
  endfunction

  // every queued packet counts as waiting from now, messages of slow contexts included
  function void results_present();
    for (int s = 0; s < M_STREAMS; s++)
    foreach (queued[s][i]) begin
      queued[s][i].t_ready = now;
      queued[s][i].exempt  = 0;
    end
  endfunction

  // the packets queued now form the backlog of the drain window
  function void arm();
    for (int s = 0; s < M_STREAMS; s++) begin
      armed[s] = 1;
      backlog_left[s] = 0;
      backlog_packets[s] = 0;
      backlog_beats[s] = 0;
      t_open[s] = -1;
      t_close[s] = -1;
      window_beats[s] = 0;
      window_idle[s] = 0;
      foreach (queued[s][i]) begin
        queued[s][i].backlog = 1;
        backlog_left[s]++;
        backlog_packets[s]++;
        backlog_beats[s] += longint'(queued[s][i].flits);
      end
    end
    window_ack_all = 0;
  endfunction

  function longint total_misses();
    return misses[0] + misses[1];
  endfunction

  function int open_packets();
    int n;
    n = int'(current[0] != null) + int'(current[1] != null);
    for (int s = 0; s < M_STREAMS; s++) n += queued[s].size();
    return n;
  endfunction
endclass

// stimulus of the ejection rate tests: the packet mix, matching keys and port rounds
function void brg_top_tests::rate_setup(int dst, bit [15:0] ctx, int posts);
  for (int s = 0; s < 2; s++) for (int p = 0; p < M_PORTS; p++) env.fab.link[s][p].duty = 2944;
  env.fab.min_delay = 8;
  env.fab.max_delay = 8;
  env.inj[0].gap_pct = 0;
  env.inj[1].gap_pct = 0;
  env.evt[0].ready_pct = 100;
  env.evt[1].ready_pct = 100;
  rate_ctx = ctx;
  rate_keys.delete();
  rate_messages = 0;
  env.post_cmd(dst, RC_CTX_ENABLE, ctx, 0, 0, 32'd1);
  for (int n = 0; n < posts; n++) begin
    bit [55:0] key;
    key = {24'($urandom), $urandom};
    rate_keys.push_back(key);
    env.post_cmd(dst, RC_POST, ctx, key[55:32], key[31:0], 32'hA000_0000 + 32'(n));
  end
  rate_posts = posts;
endfunction

// a DATA packet, or a message to the enabled context for msg_pct of the request classes; half
// of the messages take a posted key while any is left, the rest are stored as unexpected
function brg_pkt brg_top_tests::rate_packet(int src, int stream, int len, int msg_pct);
  int cls;
  send_t c;
  cls = rate_requests_only ? $urandom_range(3) : $urandom_range(7);
  if (cls >= 4 || $urandom_range(99) >= msg_pct) return env.send(src, stream, 1 - src, cls, 0, len);
  c = env.cmd_of(1 - src, cls, 0, len, OPC_MSG, rate_ctx, 24'($urandom), $urandom);
  if (rate_keys.size() > 0 && $urandom_range(1) == 0) begin
    bit [55:0] key;
    key = rate_keys.pop_front();
    c.rank = key[55:32];
    c.tag = key[31:0];
  end
  rate_messages++;
  return env.send_cmd(src, stream, c);
endfunction

// packets of src reach the other instance in rounds, each round on one port of the list
task brg_top_tests::rate_load(int src, int ports[$], int flits_per_port, bit two_beats,
                              int msg_pct);
  int dst;
  int left [M_PORTS];
  bit busy;
  dst = 1 - src;
  for (int i = 0; i < ports.size(); i++) left[ports[i]] = flits_per_port;
  busy = 1;
  while (busy) begin
    busy = 0;
    for (int i = 0; i < ports.size(); i++) begin
      int p;
      brg_pkt round[$];
      int waited;
      bit all_in;
      p = ports[i];
      if (left[p] <= 0) continue;
      busy = 1;
      env.fab.force_port[dst] = p;
      for (int n = 0; n < 16 && left[p] > 0; n++) begin
        round.push_back(rate_packet(src, n % 2, two_beats ? $urandom_range(64, 1) : 0, msg_pct));
        left[p] -= two_beats ? 2 : 1;
      end
      waited = 0;
      all_in = 0;
      while (!all_in && waited < 4000) begin
        env.wait_cycles(4);
        waited += 4;
        all_in = 1;
        for (int k = 0; k < round.size(); k++) if (round[k].t_rx_head == 0) all_in = 0;
      end
      need(all_in, $sformatf("a packet of a round for port %0d never reached the port", p));
      if (!all_in) return;
    end
  end
  env.fab.force_port[dst] = -1;
endtask

// wait until every packet of the load is complete at the receiver and every message is taken
task brg_top_tests::rate_settle(brg_rate_monitor mon, int inst, int expect_packets);
  bit [31:0] taken;
  int waited;
  waited = 0;
  while (mon.complete < longint'(expect_packets) && waited < 20000) begin
    env.wait_cycles(10);
    waited += 10;
  end
  need(mon.complete == longint'(expect_packets), $sformatf(
       "%0d of %0d packets complete at the receiver", mon.complete, expect_packets));
  env.write_ok(inst, R_CTX_SELECT, 32'(rate_ctx));
  taken  = 0;
  waited = 0;
  while (waited < 20000) begin
    env.read_ok(inst, R_CTX_CNT + 16'(4 * CC_MESSAGES), taken);
    if (int'(taken) >= rate_messages) break;
    env.wait_cycles(100);
    waited += 100;
  end
  $display("%s: %0d packets complete at the receiver, %0d of %0d messages taken by matching", name,
           mon.complete, taken, rate_messages);
  env.wait_cycles(200);
  mon.all_ready(int'(taken) >= rate_messages);
endtask

function void brg_top_tests::rate_report(brg_rate_monitor mon);
  for (int s = 0; s < M_STREAMS; s++) begin
    longint cycles;
    cycles = mon.t_close[s] - mon.t_open[s] + 1;
    $display(
        "%s: stream %0d drained %0d packets (%0d beats) in %0d cycles, %0d beats taken, %0d idle with tready high, %0.4f beats per cycle (target 1)",
        name, s, mon.backlog_packets[s], mon.backlog_beats[s], cycles, mon.window_beats[s],
        mon.window_idle[s], cycles > 0 ? real'(mon.window_beats[s]) / real'(cycles) : 0.0);
  end
endfunction

// the drain window must carry a beat in every cycle until the backlog of the stream is gone
function void brg_top_tests::rate_judge(brg_rate_monitor mon);
  rate_report(mon);
  for (int s = 0; s < M_STREAMS; s++) begin
    need(mon.backlog_left[s] == 0 && mon.t_close[s] >= 0, $sformatf(
         "stream %0d backlog not drained, %0d packets left", s, mon.backlog_left[s]));
    need(mon.backlog_beats[s] > 0, $sformatf("stream %0d had no backlog", s));
    need(mon.window_idle[s] == 0, $sformatf(
         "stream %0d idle %0d cycles with tready high while its backlog waited",
         s,
         mon.window_idle[s]
         ));
  end
  $display("%s: %0d idle cycles with tready high while a complete packet waited, over the run",
           name, mon.total_misses());
  need(mon.total_misses() == 0, $sformatf(
       "%0d idle cycles with tready high while a complete packet waited", mon.total_misses()));
endfunction

// complete packets wait at B with both streams held, then both streams are released together
task brg_top_tests::eject_drain(bit two_beats, int nports);
  brg_rate_monitor mon;
  int ports[$];
  int first;
  int expect_packets;
  env.bringup();
  mon = new(env.vif[1], sb, 1, name);
  fork
    mon.run();
  join_none
  rate_setup(1, 16'd80, 96);
  env.ej[1].mode = '{1, 1};
  env.wait_cycles(800);
  first = $urandom_range(M_PORTS - 1);
  for (int k = 0; k < nports; k++) ports.push_back((first + k) % M_PORTS);
  rate_load(0, ports, 150, two_beats, 40);
  expect_packets = 0;
  for (int i = 0; i < sb.all.size(); i++) if (sb.all[i].src == 0) expect_packets++;
  rate_settle(mon, 1, expect_packets);
  $display("%s: %s packets from %s, %0d packets held at B", name,
           two_beats ? "two-beat" : "one-beat", nports > 1 ? $sformatf
           ("ports %0d to %0d in rotation", ports[0], ports[nports-1]) : $sformatf
           ("port %0d", ports[0]), mon.complete);
  mon.arm();
  env.ej[1].mode = '{2, 2};
  env.drain(40000);
  rate_judge(mon);
  finish();
endtask

// as eject_drain, with messages of eight other contexts on another port during the drain,
// each walking a posted chain of 15 entries that it does not match
task brg_top_tests::eject_drain_pending();
  localparam int SLOW_CTX = 8;
  localparam int SLOW_MSGS = 12;
  brg_rate_monitor mon;
  int ports[$];
  int expect_packets;
  bit [23:0] rank;
  bit [31:0] tag;
  brg_pkt slow[$];
  int waited;
  int pending_at_close;
  env.bringup();
  mon = new(env.vif[1], sb, 1, name);
  fork
    mon.run();
  join_none
  rate_setup(1, 16'd80, 96);
  rank = 24'h00_0456;
  tag  = 32'h0003_C3C3;
  for (int c = 0; c < SLOW_CTX; c++) begin
    env.post_cmd(1, RC_CTX_ENABLE, 16'(60 + c), 0, 0, 32'd1);
    mon.exempt_ctx[60+c] = 1;
    for (int k = 1; k < 16; k++)
    env.post_cmd(1, RC_POST, 16'(60 + c), rank, tag ^ 32'(k) ^ (32'(k) << 11),
                 32'hB000_0000 + 32'(c * 16 + k));
  end
  env.ej[1].mode = '{1, 1};
  env.wait_cycles(2000);
  ports = '{0, 1, 2};
  rate_load(0, ports, 150, 0, 40);
  expect_packets = 0;
  for (int i = 0; i < sb.all.size(); i++) if (sb.all[i].src == 0) expect_packets++;
  rate_settle(mon, 1, expect_packets);

  // slow messages on port 3, released with the first of them at B
  env.fab.force_port[1] = 3;
  for (int k = 16; k < 16 + SLOW_MSGS; k++) begin
    for (int c = 0; c < SLOW_CTX; c++) begin
      send_t cmd;
      cmd = env.cmd_of(1, (k + c) % 4, 0, 0, OPC_MSG, 16'(60 + c), rank,
                       tag ^ 32'(k) ^ (32'(k) << 11));
      slow.push_back(env.send_cmd(0, (k + c) % 2, cmd));
    end
  end
  waited = 0;
  while (slow[0].t_rx_head == 0 && waited < 4000) begin
    env.wait_cycles(1);
    waited++;
  end
  need(slow[0].t_rx_head != 0, "no slow message reached B");
  mon.arm();
  env.ej[1].mode = '{2, 2};
  waited = 0;
  while ((mon.t_close[0] < 0 || mon.t_close[1] < 0) && waited < 20000) begin
    env.wait_cycles(1);
    waited++;
  end
  pending_at_close = 0;
  for (int i = 0; i < slow.size(); i++) if (!slow[i].delivered) pending_at_close++;
  $display("%s: %0d of %0d slow messages not yet delivered when the backlog had drained", name,
           pending_at_close, slow.size());
  need(pending_at_close > 0, "no slow message was pending during the drain");
  env.fab.force_port[1] = -1;
  env.drain(60000);
  for (int i = 0; i < slow.size(); i++)
    need(slow[i].delivered && slow[i].seen_status == ST_UNEXPECTED, $sformatf(
         "slow message %0d not delivered UNEXPECTED", i));
  rate_judge(mon);
  finish();
endtask

// tready held high at B while both streams of A send at full rate on links of one flit per cycle
task brg_top_tests::eject_stream(bit two_beats);
  localparam int WARM = 1000;
  localparam int WINDOW = 8000;
  brg_rate_monitor mon;
  longint start_beats[M_STREAMS];
  longint t0;
  longint t_start;
  longint cycles;
  int n;
  env.bringup();
  mon = new(env.vif[1], sb, 1, name);
  fork
    mon.run();
  join_none
  rate_setup(1, 16'd80, 64);
  // the ports do not show when a message's result is made, and the match rate target bounds
  // how many are decided, not their order, so a message here never counts as waiting
  mon.exempt_ctx[80] = 1;
  env.fab.max_delay = 60;
  env.ej[1].mode = '{2, 2};
  env.wait_cycles(600);
  t0 = env.cycle + longint'(WARM);
  t_start = 0;
  n = 0;
  while (env.cycle < t0 + longint'(WINDOW)) begin
    for (int s = 0; s < M_STREAMS; s++)
    while (env.inj[0].queue[s].size() < 16) begin
      void'(rate_packet(0, s, two_beats ? $urandom_range(64, 1) : 0, 12));
      n++;
    end
    if (env.cycle < t0) begin
      start_beats = mon.beats;
      t_start = env.cycle;
    end
    env.wait_cycles(8);
  end
  cycles = env.cycle - t_start;
  for (int s = 0; s < M_STREAMS; s++)
    $display(
        "%s: stream %0d took %0d beats in %0d cycles, %0.4f beats per cycle, %0d idle cycles with tready high and a packet waiting",
        name,
        s,
        mon.beats[s] - start_beats[s],
        cycles,
        real'(mon.beats[s] - start_beats[s]) / real'(cycles),
        mon.misses[s]
    );
  $display("%s: %0d %s packets offered, %0d of them messages", name, n,
           two_beats ? "two-beat" : "one-beat", rate_messages);
  need(mon.beats[0] - start_beats[0] > cycles / 4 && mon.beats[1] - start_beats[1] > cycles / 4,
       "a stream carried less than a quarter beat per cycle");
  env.drain(60000);
  need(sb.delivered == longint'(sb.all.size()) && sb.acked == longint'(sb.all.size()),
       "not every packet delivered and acked");
  $display("%s: %0d idle cycles with tready high while a complete packet waited, over the run",
           name, mon.total_misses());
  need(mon.total_misses() == 0, $sformatf(
       "%0d idle cycles with tready high while a complete packet waited", mon.total_misses()));
  finish();
endtask

// ack flits toward A are held in the fabric while rate_hold_acks is set
function void brg_top_tests::rate_hold_sweep();
  for (int i = 0; i < env.fab.delay_q.size(); i++) begin
    brg_fab_pkt a;
    a = env.fab.delay_q[i];
    if (a.is_ack && a.to_side == 0 && rate_hold_acks && a.t_ready != RATE_FREE)
      a.t_ready = RATE_HOLD;
  end
endfunction

// A drains a backlog from B on both streams at full rate while the held acks of its own
// packets arrive on all four ports at once
task brg_top_tests::eject_acks();
  brg_rate_monitor mon;
  int ports[$];
  int expect_packets;
  int own;
  int pairs;
  int flits;
  int waited;
  bit [31:0] data;
  brg_pkt mine[$];
  env.bringup();
  mon = new(env.vif[0], sb, 0, name);
  fork
    mon.run();
  join_none
  for (int k = 0; k < FAB_NODES; k++) begin
    env.fab.node[k].duty = 2944;
    env.fab.node[k].ack_timer = 0;
  end
  rate_setup(0, 16'd81, 96);
  env.evt[0].ready_pct = 100;
  rate_hold_acks = 1;
  fork
    forever begin
      env.wait_cycles(1);
      rate_hold_sweep();
    end
  join_none

  // A's own packets, to the remote nodes and to B, with every ack held
  own = 1200;
  for (int n = 0; n < own; n++) begin
    int k;
    k = n % (FAB_NODES + 1);
    if (k == FAB_NODES) mine.push_back(env.send(0, n % 2, 1, $urandom_range(7), 0, 0));
    else mine.push_back(send_node(0, n % 2, k, $urandom_range(7), 0, 0));
  end
  env.ej[0].mode = '{1, 1};
  ports = '{0, 1, 2, 3};
  rate_load(1, ports, 150, 1, 40);
  expect_packets = 0;
  for (int i = 0; i < sb.all.size(); i++) if (sb.all[i].src == 1) expect_packets++;
  rate_settle(mon, 0, expect_packets);
  waited = 0;
  pairs  = 0;
  while (waited < 20000) begin
    pairs = 0;
    flits = 0;
    for (int i = 0; i < env.fab.delay_q.size(); i++) begin
      if (env.fab.delay_q[i].t_ready == RATE_HOLD) begin
        ack_t rec;
        rec = ack_unpack(env.fab.delay_q[i].flits[0][255:0]);
        pairs += int'(rec.count);
        flits++;
      end
    end
    if (pairs == own) break;
    env.wait_cycles(50);
    waited += 50;
  end
  need(pairs == own, $sformatf("%0d of %0d ack pairs held before the release", pairs, own));
  env.read_ok(0, R_ID_STATUS, data);
  $display("%s: %0d ack flits with %0d pairs held, ID_STATUS %0d before the release", name, flits,
           pairs, data[12:0]);
  need(int'(data[12:0]) == 4096 - own, $sformatf(
       "ID_STATUS %0d with %0d packets unacked, expected %0d", data[12:0], own, 4096 - own));

  // release the streams and the acks in one cycle, the acks spread evenly over the ports
  mon.arm();
  env.ej[0].mode = '{2, 2};
  begin
    int k;
    k = 0;
    for (int i = 0; i < env.fab.delay_q.size(); i++) begin
      if (env.fab.delay_q[i].t_ready == RATE_HOLD) begin
        env.fab.delay_q[i].to_port = k % M_PORTS;
        env.fab.delay_q[i].t_ready = RATE_FREE;
        k++;
      end
    end
  end
  rate_hold_acks = 0;

  // B keeps sending at full rate behind the acks
  for (int n = 0; n < 400; n++) void'(rate_packet(1, n % 2, $urandom_range(64, 1), 0));
  waited = 0;
  while ((mon.t_close[0] < 0 || mon.t_close[1] < 0) && waited < 20000) begin
    env.wait_cycles(1);
    waited++;
  end
  $display("%s: %0d cycles of the drain window with an ack flit arriving on every port", name,
           mon.window_ack_all);
  need(mon.window_ack_all >= 50, "fewer than 50 cycles with an ack flit on every port");
  env.drain(60000);
  env.wait_cycles(500);
  env.read_ok(0, R_ID_STATUS, data);
  $display("%s: ID_STATUS %0d at rest", name, data[12:0]);
  need(data[12:0] == 13'h1000, $sformatf("ID_STATUS %0d at rest, expected 4096", data[12:0]));
  env.read_ok(0, R_STALE_ACK, data);
  need(data == 0, $sformatf("STALE_ACK %0d", data));
  waited = 0;
  for (int i = 0; i < mine.size(); i++) if (mine[i].outcome != OUT_ACK) waited++;
  need(waited == 0, $sformatf("%0d packets of A not acked", waited));
  need(sb.delivered == longint'(sb.all.size()) && sb.acked == longint'(sb.all.size()),
       "not every packet delivered and acked");
  rate_judge(mon);
  finish();
endtask
