// one packet of a batch, its key and the result it must be delivered with
class brg_msgq_item;
  bit [15:0] ctx;
  bit [23:0] rank;
  bit [31:0] tag;
  int decoys;
  bit [2:0] status;
  bit [31:0] cookie;
  bit ordered;
  bit data;
  bit response;
  brg_pkt pkt;
endclass

// keys and posts of a batch, taken before any of its packets is sent. each message has an exact
// bin of its own with up to 15 older posts that it does not match, so the time to its result
// varies with the posts it walks
function void brg_top_tests::msgq_prepare(int count, bit two_beats);
  msgq_batch.delete();
  for (int n = 0; n < count; n++) begin
    brg_msgq_item m;
    int draw;
    m = new();
    draw = $urandom_range(99);
    m.status = (draw < 40) ? ST_MATCHED : (draw < 70) ? ST_UNEXPECTED :
        (draw < 80) ? ST_NOT_MATCHED : ST_NONE;
    m.data = (draw >= 80 && draw < 90);
    m.response = (draw >= 90);
    m.ordered = 1'($urandom_range(1));
    if (m.status == ST_NONE) begin
      m.ctx  = 16'(MSGQ_CTX + $urandom_range(MSGQ_CTXS - 1));
      m.rank = 24'($urandom);
      m.tag  = $urandom;
    end else if (m.status == ST_NOT_MATCHED) begin
      m.ctx  = 16'(MSGQ_CTX_OFF);
      m.rank = 24'($urandom);
      m.tag  = $urandom;
    end else begin
      bit [10:0] bin;
      m.ctx = 16'(MSGQ_CTX + $urandom_range(MSGQ_CTXS - 1));
      do begin
        m.rank = 24'($urandom);
        m.tag = $urandom;
        bin = match_model::bin_exact(m.ctx, m.rank, m.tag);
      end while (msgq_bins.exists(
          int'(bin)
      ));
      msgq_bins[int'(bin)] = 1;
      m.decoys = $urandom_range(m.status == ST_MATCHED ? 14 : 15);
      for (int k = 1; k <= m.decoys; k++) begin
        env.post_cmd(1, RC_POST, m.ctx, m.rank, m.tag ^ 32'(k) ^ (32'(k) << 11),
                     32'hD000_0000 + 32'(msgq_posts));
        msgq_posts++;
      end
      if (m.status == ST_MATCHED) begin
        m.cookie = 32'hE000_0000 + 32'(msgq_posts);
        env.post_cmd(1, RC_POST, m.ctx, m.rank, m.tag, m.cookie);
        msgq_posts++;
      end
    end
    msgq_batch.push_back(m);
  end
  msgq_two_beats = two_beats;
endfunction

// every queued receive command taken, and the engine given time to apply it
task brg_top_tests::msgq_settle_commands();
  int waited;
  waited = 0;
  while (waited < 100000 && (env.cmd[1].queue.size() > 0 || env.cmd[1].valid)) begin
    env.wait_cycles(10);
    waited += 10;
  end
  need(waited < 100000, "receive commands not taken");
  env.wait_cycles(400);
endtask

// the packets of the batch from both streams of A, back to back
task brg_top_tests::msgq_send(int gap_max);
  foreach (msgq_batch[n]) begin
    send_t c;
    int len;
    int cls;
    len = msgq_two_beats ? $urandom_range(64, 1) : 0;
    cls = msgq_batch[n].response ? $urandom_range(7, 4) : $urandom_range(3);
    c = env.cmd_of(
        1,
        cls,
        msgq_batch[n].ordered,
        len,
        msgq_batch[n].data ? OPC_DATA : OPC_MSG,
        msgq_batch[n].ctx,
        msgq_batch[n].rank,
        msgq_batch[n].tag
    );
    msgq_batch[n].pkt = env.send_cmd(0, n % 2, c);
    msgq_all.push_back(msgq_batch[n]);
    if (gap_max > 0 && $urandom_range(3) == 0) env.wait_cycles($urandom_range(gap_max));
  end
endtask

task brg_top_tests::msgq_wait_delivered(string phase);
  int waited;
  bit done;
  waited = 0;
  done   = 0;
  while (!done && waited < 40000) begin
    env.wait_cycles(20);
    waited += 20;
    done = 1;
    foreach (msgq_batch[n]) if (!msgq_batch[n].pkt.delivered) done = 0;
  end
  need(done, $sformatf("%s: a message of the batch was not delivered in 40,000 cycles", phase));
endtask

// messages of the enabled contexts counted by the MSG counters of B
task brg_top_tests::msgq_taken(output int taken);
  bit [31:0] data;
  taken = 0;
  for (int c = 0; c < MSGQ_CTXS; c++) begin
    env.write_ok(1, R_CTX_SELECT, 32'(MSGQ_CTX + c));
    env.read_ok(1, R_CTX_CNT + 16'(4 * CC_MESSAGES), data);
    taken += int'(data);
  end
endtask

// queues of messages drained at B in three regimes, with every result checked against the
// key of its own message
task brg_top_tests::eject_msg(bit two_beats, int nports);
  brg_rate_monitor mon;
  int port;
  int enabled;
  int taken;
  int waited;
  int counts[8];
  int match_events;
  bit stamps[bit [31:0]];
  env.bringup();
  mon = new(env.vif[1], sb, 1, name);
  fork
    mon.run();
  join_none
  for (int s = 0; s < 2; s++) for (int p = 0; p < M_PORTS; p++) env.fab.link[s][p].duty = 2944;
  env.fab.min_delay = 8;
  env.fab.max_delay = 8;
  env.inj[0].gap_pct = 0;
  env.evt[1].ready_pct = 100;
  for (int c = 0; c < MSGQ_CTXS; c++) begin
    env.post_cmd(1, RC_CTX_ENABLE, 16'(MSGQ_CTX + c), 0, 0, 32'd1);
    mon.exempt_ctx[MSGQ_CTX+c] = 1;
  end
  mon.exempt_ctx[MSGQ_CTX_OFF] = 1;
  msgq_posts = 0;
  msgq_bins.delete();
  msgq_all.delete();

  // one port: A may use only that port, and the fabric takes every packet to it at B
  if (nports == 1) begin
    port = $urandom_range(M_PORTS - 1);
    env.write_ok(0, R_PORT_ENABLE, 32'(1 << port));
    env.fab.force_port[1] = port;
    $display("%s: every message on port %0d", name, port);
  end

  // streams open, so most results come after the header reaches its queue head
  msgq_prepare(MSGQ_BATCH, two_beats);
  msgq_settle_commands();
  env.ej[1].mode = '{2, 2};
  msgq_send(0);
  msgq_wait_delivered("open streams");

  // streams held until every result is made, then released in one cycle
  msgq_prepare(MSGQ_BATCH, two_beats);
  msgq_settle_commands();
  env.ej[1].mode = '{1, 1};
  msgq_send(0);
  waited  = 0;
  enabled = 0;
  foreach (msgq_all[n]) if (msgq_all[n].status inside {ST_MATCHED, ST_UNEXPECTED}) enabled++;
  taken = 0;
  while (waited < 40000) begin
    msgq_taken(taken);
    if (taken >= enabled && mon.open_packets() == MSGQ_BATCH) break;
    env.wait_cycles(50);
    waited += 50;
  end
  need(taken == enabled, $sformatf("%0d of %0d messages taken by matching", taken, enabled));
  need(mon.open_packets() == MSGQ_BATCH, $sformatf(
       "%0d of %0d held packets complete at B", mon.open_packets(), MSGQ_BATCH));
  env.wait_cycles(200);
  mon.results_present();
  mon.arm();
  env.ej[1].mode = '{2, 2};
  msgq_wait_delivered("held streams");
  rate_report(mon);
  for (int s = 0; s < M_STREAMS; s++)
    need(mon.backlog_packets[s] == 0 || mon.window_idle[s] == 0, $sformatf(
         "held streams: stream %0d idle %0d cycles with tready high while its results were present",
         s,
         mon.window_idle[s]
         ));

  // random tready and bursts with random gaps, so that results and heads meet in any order
  msgq_prepare(MSGQ_BATCH, two_beats);
  msgq_settle_commands();
  env.ej[1].ready_pct = 60;
  env.ej[1].mode = '{0, 0};
  msgq_send(24);
  msgq_wait_delivered("random tready");
  env.ej[1].mode = '{2, 2};
  env.drain(60000);

  // each message exactly once, with the result of its own key
  counts = '{default: 0};
  foreach (msgq_all[n]) begin
    brg_msgq_item m;
    m = msgq_all[n];
    counts[m.status]++;
    need(m.pkt.delivered && m.pkt.deliver_count == 1 && !m.pkt.framing, $sformatf(
         "%s delivered %0d times", m.pkt.describe(), m.pkt.deliver_count));
    if (!m.pkt.delivered) continue;
    case (m.status)
      ST_MATCHED:
      need(m.pkt.seen_status == ST_MATCHED && m.pkt.seen_handle == m.cookie, $sformatf(
           "%s: status %0d handle %h, expected MATCHED with its post %h",
           m.pkt.describe(),
           m.pkt.seen_status,
           m.pkt.seen_handle,
           m.cookie
           ));
      ST_UNEXPECTED: begin
        need(m.pkt.seen_status == ST_UNEXPECTED && !stamps.exists(m.pkt.seen_handle), $sformatf(
             "%s: status %0d stamp %h, expected UNEXPECTED with a stamp of its own",
             m.pkt.describe(),
             m.pkt.seen_status,
             m.pkt.seen_handle
             ));
        stamps[m.pkt.seen_handle] = 1;
      end
      ST_NOT_MATCHED:
      need(m.pkt.seen_status == ST_NOT_MATCHED && m.pkt.seen_handle == 0, $sformatf(
           "%s: status %0d handle %h, expected NOT_MATCHED",
           m.pkt.describe(),
           m.pkt.seen_status,
           m.pkt.seen_handle
           ));
      default:
      need(m.pkt.seen_status == ST_NONE && m.pkt.seen_handle == 0, $sformatf(
           "%s: status %0d handle %h, expected NONE",
           m.pkt.describe(),
           m.pkt.seen_status,
           m.pkt.seen_handle
           ));
    endcase
  end

  // a post for every stored message takes it, and its MATCH event names that header
  foreach (msgq_all[n])
    if (msgq_all[n].status == ST_UNEXPECTED)
      env.post_cmd(1, RC_POST, msgq_all[n].ctx, msgq_all[n].rank, msgq_all[n].tag,
                   32'hF000_0000 + 32'(n));
  msgq_settle_commands();
  env.wait_cycles(1000);
  match_events = 0;
  foreach (sb.ev_log[1][k]) begin
    bit [127:0] rec;
    int n;
    rec = sb.ev_log[1][k];
    if (rec[127:124] != EV_MATCH || rec[47:44] != 4'hF) continue;
    match_events++;
    n = int'(rec[43:16]);
    need(
        n < msgq_all.size() && msgq_all[n].status == ST_UNEXPECTED &&
             msgq_all[n].pkt.seen_handle == rec[79:48] && rec[15:0] == msgq_all[n].ctx,
        $sformatf("MATCH event %h names no stored message of its post", rec));
  end
  $display(
      "%s: %0d packets, %0d MATCHED, %0d UNEXPECTED, %0d NOT_MATCHED, %0d NONE, %0d posts walked past, %0d MATCH events for the stored ones",
      name, msgq_all.size(), counts[ST_MATCHED], counts[ST_UNEXPECTED], counts[ST_NOT_MATCHED],
      counts[ST_NONE], msgq_posts - counts[ST_MATCHED], match_events);
  need(match_events == counts[ST_UNEXPECTED], $sformatf(
       "%0d MATCH events for %0d stored messages", match_events, counts[ST_UNEXPECTED]));
  need(
      counts[ST_MATCHED] > 0 && counts[ST_UNEXPECTED] > 0 && counts[ST_NOT_MATCHED] > 0 &&
           counts[ST_NONE] > 0,
      "a kind of result was never drawn");
  $display(
      "%s: %0d packets started out of order, %0d idle cycles with tready high while a complete packet waited",
      name, mon.order_errors, mon.total_misses());
  need(mon.total_misses() == 0, $sformatf(
       "%0d idle cycles with tready high while a complete packet waited", mon.total_misses()));
  need(sb.delivered == longint'(sb.all.size()) && sb.acked == longint'(sb.all.size()),
       "not every packet delivered and acked");
  finish();
endtask

// a backlog of one-beat messages with their results present drains at a beat per cycle
task brg_top_tests::eject_msg_rate(int nports);
  brg_rate_monitor mon;
  int ports[$];
  int first;
  int expect_packets;
  longint model_beats[M_STREAMS];
  env.bringup();
  mon = new(env.vif[1], sb, 1, name);
  fork
    mon.run();
  join_none
  rate_setup(1, 16'd80, 96);
  rate_requests_only = 1;
  env.ej[1].mode = '{1, 1};
  env.wait_cycles(800);
  first = $urandom_range(M_PORTS - 1);
  for (int k = 0; k < nports; k++) ports.push_back((first + k) % M_PORTS);
  rate_load(0, ports, 150, 0, 100);
  expect_packets = 0;
  model_beats = '{0, 0};
  for (int i = 0; i < sb.all.size(); i++) begin
    brg_pkt p;
    p = sb.all[i];
    if (p.src != 0) continue;
    expect_packets++;
    model_beats[stream_hash(p.src_nid, p.cmd.cls)] += longint'(payload_flits(p.cmd.len)) + 1;
  end
  need(rate_messages == expect_packets, $sformatf(
       "%0d of %0d packets are messages", rate_messages, expect_packets));
  rate_settle(mon, 1, expect_packets);
  $display("%s: %0d one-beat messages held at B from %s", name, mon.complete,
           nports > 1 ? $sformatf("ports %0d to %0d in rotation", ports[0], ports[nports-1])
           : $sformatf("port %0d", ports[0]));
  mon.arm();
  env.ej[1].mode = '{2, 2};
  env.drain(40000);
  for (int s = 0; s < M_STREAMS; s++) begin
    longint cycles;
    cycles = mon.t_close[s] - mon.t_open[s] + 1;
    $display(
        "%s: stream %0d, %0d beats by the model in %0d cycles, %0.4f beats per cycle (target 1)",
        name, s, model_beats[s], cycles, cycles > 0 ? real'(model_beats[s]) / real'(cycles) : 0.0);
    need(mon.backlog_beats[s] == model_beats[s] && mon.window_beats[s] == model_beats[s], $sformatf(
         "stream %0d: %0d beats in the backlog and %0d taken in the window, model %0d",
         s,
         mon.backlog_beats[s],
         mon.window_beats[s],
         model_beats[s]
         ));
    need(cycles == model_beats[s], $sformatf(
         "stream %0d drained %0d beats in %0d cycles", s, model_beats[s], cycles));
  end
  rate_judge(mon);
  finish();
endtask
