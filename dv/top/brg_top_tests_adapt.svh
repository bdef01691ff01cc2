// sender and receiver statistics over a window, printed with the test name
class brg_rate_window;
  brg_top_env env;
  string name;
  longint t_start;
  longint port_flits[M_PORTS];
  longint idle_credit[M_PORTS];
  longint idle_starved[M_PORTS];
  longint b_blocked[M_PORTS];
  longint b_empty[M_PORTS];
  longint beats_in[M_STREAMS];
  longint beats_out[M_STREAMS];
  longint stalls_first[M_STREAMS];
  longint stalls_inside[M_STREAMS];
  longint waits_room[M_STREAMS];
  longint eject_idle[M_STREAMS];

  function new(brg_top_env top_env, string test_name);
    env  = top_env;
    name = test_name;
  endfunction

  function void start();
    t_start = env.cycle;
    for (int p = 0; p < M_PORTS; p++) begin
      port_flits[p] = env.fab.link[0][p].flits_from_dut;
      idle_credit[p] = env.fab.link[0][p].idle_with_credit;
      idle_starved[p] = env.fab.link[0][p].idle_without_credit;
      b_blocked[p] = env.fab.link[1][p].to_dut_blocked;
      b_empty[p] = env.fab.link[1][p].to_dut_empty;
    end
    for (int s = 0; s < M_STREAMS; s++) begin
      beats_in[s] = env.inj[0].beats_accepted[s];
      beats_out[s] = env.ej[1].beats_taken[s];
      stalls_first[s] = env.inj[0].first_stalls[s];
      stalls_inside[s] = env.inj[0].inside_stalls[s];
      waits_room[s] = env.inj[0].room_waits[s];
      eject_idle[s] = env.ej[1].idle_ready[s];
    end
  endfunction

  function longint sent(int p);
    return env.fab.link[0][p].flits_from_dut - port_flits[p];
  endfunction

  function void print();
    longint total;
    total = 0;
    for (int p = 0; p < M_PORTS; p++) total += sent(p);
    for (int p = 0; p < M_PORTS; p++)
    $display(
        "%s: port %0d of A sent %0d flits (%0.1f%%) in the window, idle while ready %0d cycles with request credits and %0d without",
        name,
        p,
        sent(
            p
        ),
        total > 0 ? 100.0 * real'(sent(
            p
        )) / real'(total) : 0.0,
        env.fab.link[0][p].idle_with_credit - idle_credit[p],
        env.fab.link[0][p].idle_without_credit - idle_starved[p]
    );
    for (int s = 0; s < M_STREAMS; s++)
    $display(
        "%s: stream %0d of A accepted %0d beats, held tready low %0d cycles on a first beat and %0d inside packets, waited %0d cycles for a room bit",
        name,
        s,
        env.inj[0].beats_accepted[s] - beats_in[s],
        env.inj[0].first_stalls[s] - stalls_first[s],
        env.inj[0].inside_stalls[s] - stalls_inside[s],
        env.inj[0].room_waits[s] - waits_room[s]
    );
    for (int s = 0; s < M_STREAMS; s++)
    $display(
        "%s: ejection stream %0d of B took %0d beats and was idle %0d cycles with tready high",
        name,
        s,
        env.ej[1].beats_taken[s] - beats_out[s],
        env.ej[1].idle_ready[s] - eject_idle[s]
    );
    for (int p = 0; p < M_PORTS; p++)
    $display(
        "%s: fabric toward port %0d of B: %0d send slots blocked for lack of credit, %0d with nothing queued",
        name,
        p,
        env.fab.link[1][p].to_dut_blocked - b_blocked[p],
        env.fab.link[1][p].to_dut_empty - b_empty[p]
    );
  endfunction
endclass

// a DATA packet of A, 2 to 65 flits, classes 0 to 3, to B (dst 0) or to remote node dst - 1
function brg_pkt brg_top_tests::send_spread(int stream, int dst);
  send_t c;
  c = env.cmd_of(1, $urandom_range(3), 0, 64 * $urandom_range(64, 1));
  if (dst > 0) c.dst_nid = env.fab.node[dst-1].nid;
  c.tag  = 32'(sb.serial_next);
  c.rank = 24'($urandom);
  c.ctx  = 16'($urandom);
  return env.send_cmd(0, stream, c);
endfunction

// flits delivered so far: beats ejected at B, then flits taken by each remote node
function void brg_top_tests::dest_flits(output longint flits[FAB_NODES+1]);
  flits[0] = env.ej[1].beats_taken[0] + env.ej[1].beats_taken[1];
  for (int k = 0; k < FAB_NODES; k++) flits[k+1] = env.fab.node[k].flits_taken;
endfunction

// 588.8 Gb/s from both streams of A to destinations drawn uniformly over B and the remote
// nodes, with the credit return of port 1 of A cut to a quarter of the line rate
task brg_top_tests::adaptive();
  localparam int DESTS = FAB_NODES + 1;
  longint at_start[DESTS];
  longint at_end[DESTS];
  longint got;
  longint warm;
  longint window;
  int least;
  string line;
  real fraction;
  brg_rate_window stats;
  env.bringup();
  // +full_returns leaves every return at the full rate, for comparison
  env.fab.link[0][1].quarter = !$test$plusargs("full_returns");
  env.inj[0].gap_pct = 0;
  stats = new(env, name);
  warm = 5000;
  window = 20000;
  for (longint n = 0; n < warm + window; n += 100) begin
    for (int s = 0; s < M_STREAMS; s++)
    while (env.inj[0].queue[s].size() < 8) void'(send_spread(s, $urandom_range(DESTS - 1)));
    if (n == warm) begin
      dest_flits(at_start);
      stats.start();
    end
    env.wait_cycles(100);
  end
  dest_flits(at_end);
  need(env.cycle - stats.t_start == window, "window not 20,000 cycles long");
  stats.print();

  got   = 0;
  least = -1;
  line  = "";
  for (int d = 0; d < DESTS; d++) begin
    got += at_end[d] - at_start[d];
    line = {line, $sformatf(" %0d", at_end[d] - at_start[d])};
    if (least < 0 || at_end[d] - at_start[d] < longint'(least))
      least = int'(at_end[d] - at_start[d]);
  end
  $display("adaptive: flits delivered in the window at B and at nodes 0 to %0d:%s", FAB_NODES - 1,
           line);
  need(least > 0, "a destination received nothing in the window");
  fraction = real'(got) / real'(2 * window);
  $display(
      "adaptive: %0d flits delivered over %0d destinations in %0d cycles of %0d offered, fraction %0.4f (target 0.95)",
      got, DESTS, window, 2 * window, fraction);
  $display(
      "adaptive: payload 64 to 4096 bytes uniform in 64-byte steps, classes 0-3, ADAPT_WEIGHT 0x201, round trip 345 cycles, port 1 returns %s",
      env.fab.link[0][1].quarter ? "at a quarter" : "at full rate");
  need(fraction >= 0.95, $sformatf("delivered fraction %0.4f below 0.95", fraction));
  env.drain(200000);
  need(sb.delivered == longint'(sb.all.size()) && sb.acked == longint'(sb.all.size()),
       "not every packet delivered and acked");
  finish();
endtask

// every packet of both streams of A to B at full host rate: the two ejection streams of B
// have exactly the offered capacity, so this measures ejection efficiency
task brg_top_tests::eject_rate();
  longint start_flits;
  longint got;
  longint warm;
  longint window;
  real fraction;
  brg_rate_window stats;
  env.bringup();
  // +full_returns leaves every return at the full rate, for comparison
  env.fab.link[0][1].quarter = !$test$plusargs("full_returns");
  env.inj[0].gap_pct = 0;
  stats = new(env, name);
  warm = 5000;
  window = 20000;
  start_flits = 0;
  for (longint n = 0; n < warm + window; n += 100) begin
    for (int s = 0; s < M_STREAMS; s++)
    while (env.inj[0].queue[s].size() < 8) void'(send_spread(s, 0));
    if (n == warm) begin
      start_flits = sb.delivered_flits[1];
      stats.start();
    end
    env.wait_cycles(100);
  end
  got = sb.delivered_flits[1] - start_flits;
  stats.print();
  fraction = real'(got) / real'(2 * window);
  $display(
      "eject_rate: %0d flits delivered at B in %0d cycles of %0d offered, fraction %0.4f (no target)",
      got, window, 2 * window, fraction);
  env.drain(200000);
  need(sb.delivered == longint'(sb.all.size()) && sb.acked == longint'(sb.all.size()),
       "not every packet delivered and acked");
  finish();
endtask

// a message of A meets its post at B on an exact chain of the given length: the older
// entries share the bin of the post (tag bits b and b + 11 flipped together) and do not match
task brg_top_tests::lat_match(int chain, int target);
  bit [15:0] ctx;
  bit [23:0] rank;
  bit [31:0] tag;
  bit [10:0] bin;
  bit [31:0] status;
  int worst;
  int measured;
  ctx  = 16'd21;
  rank = 24'h00_0321;
  tag  = 32'h0005_A5A5;
  bin  = fold({8'h00, ctx, rank, tag});
  env.bringup();
  env.ej[1].log_headers = 1;
  env.post_cmd(1, RC_CTX_ENABLE, ctx, 0, 0, 32'd1000);
  env.wait_cycles(100);
  for (int k = 1; k < chain; k++) begin
    bit [31:0] other;
    other = tag ^ 32'(k) ^ (32'(k) << 11);
    need(fold({8'h00, ctx, rank, other}) == bin, $sformatf(
         "older post %0d not on the chain of the message", k));
    env.post_cmd(1, RC_POST, ctx, rank, other, 32'hE000_0000 + 32'(k));
  end

  worst = 0;
  measured = 0;
  for (int n = 0; n < 8; n++) begin
    send_t c;
    brg_pkt p;
    bit [31:0] cookie;
    bit [511:0] head;
    int lat;
    cookie = 32'hF000_0000 + 32'(n);
    env.post_cmd(1, RC_POST, ctx, rank, tag, cookie);
    env.wait_cycles(300);
    env.read_ok(1, R_STORE_STATUS, status);
    need(int'(status[13:0]) == 8192 - chain, $sformatf(
         "%0d free posted entries before message %0d, expected %0d", status[13:0], n, 8192 - chain
         ));
    env.ej[1].header_beats.delete();
    env.ej[1].header_cycles.delete();
    c = env.cmd_of(1, n % 4, 0, 64 * n, OPC_MSG, ctx, rank, tag);
    p = env.send_cmd(0, n % 2, c);
    env.drain(20000);
    env.wait_cycles(100);
    need(p.delivered && p.t_rx_head != 0 && env.ej[1].header_beats.size() == 1, $sformatf(
         "message %0d not delivered alone", n));
    if (!p.delivered || p.t_rx_head == 0 || env.ej[1].header_beats.size() != 1) continue;
    head = env.ej[1].header_beats[0];
    need(head[15:4] == p.pkt_id && head[3:0] == p.gen, "header beat of another packet");
    need(head[258:256] == ST_MATCHED && head[290:259] == cookie, $sformatf(
         "message %0d status %0d handle %h, expected MATCHED with %h",
         n,
         head[258:256],
         head[290:259],
         cookie
         ));
    lat = int'(env.ej[1].header_cycles[0] - p.t_rx_head);
    $display(
        "%s: chain of %0d, message %0d header flit at port %0d of B cycle %0d, header beat cycle %0d, %0d cycles",
        name, chain, n, p.rx_port, p.t_rx_head, env.ej[1].header_cycles[0], lat);
    if (lat > worst) worst = lat;
    measured++;
  end
  need(sb.ev_count[1][EV_HANDOFF] == 0, "the context was handed off");
  $display("%s: worst %0d cycles over %0d messages at a chain of %0d (target %0d)", name, worst,
           measured, chain, target);
  need(measured == 8, "not every message measured");
  need(worst <= target, $sformatf("matched ejection latency %0d above %0d", worst, target));
  finish();
endtask
