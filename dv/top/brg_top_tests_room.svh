  // egress buffer of a port and its response reserve, in flits
  localparam int ROOM_EGRESS_FLITS = 192;
  localparam int ROOM_RSP_RESERVE = 65;
  localparam int ROOM_OUTPUT_FLITS = 4;
  localparam int ROOM_SHORT_FLITS = 2;
  localparam int ROOM_LONG_FLITS = M_MAX_PAYLOAD_FLITS + 1;

  // The request share of a buffer (127 flits) is ahead of the long packet whatever dispatch
  // does, and a sound design may still let the busy stream refill the 65 flits the long
  // packet needs once while it waits. Both counted in two-flit packets give the bound.
  localparam int ROOM_BOUND_PACKETS =
      (ROOM_EGRESS_FLITS - ROOM_RSP_RESERVE + ROOM_LONG_FLITS) / ROOM_SHORT_FLITS;

  // the bound in cycles also covers the host front end and dispatch of the long packet
  localparam int ROOM_BOUND_CYCLES_MIN = 2000;
  localparam int ROOM_PATH_CYCLES = 100;

  localparam int ROOM_STOP_CYCLES = 20000;
  localparam int ROOM_LINE_DUTY = 2000;
  localparam int ROOM_QUEUED = 16;
  localparam int ROOM_FILL_CYCLES = 1000;
  localparam int ROOM_BEFORE_CYCLES = 400;
  localparam int ROOM_FLOW_NODE = 1;

  // credit returns of a congested fabric, in units of 1/29,440 flit per cycle (0.05)
  localparam int ROOM_RETURN_UNIT = 29440;
  localparam int ROOM_RETURN_RATE = 1472;

  bit room_busy_stop;
  bit room_pace_stop;

  // one-beat unordered class 0 requests to nodes 2 to 15, at least 16 queued
  task room_busy(int stream);
    int n;
    n = 0;
    while (!room_busy_stop) begin
      while (env.inj[0].queue[stream].size() <= ROOM_QUEUED) begin
        void'(send_node(0, stream, 2 + n % (FAB_NODES - 2), 0, 0, $urandom_range(64, 1)));
        n++;
      end
      env.wait_cycles(1);
    end
  endtask

  // A's peers return at most one credit per cycle at the congested rate, with no saving
  task room_pace();
    int budget[M_PORTS];
    bit granted[M_PORTS];
    foreach (budget[p]) begin
      budget[p]  = 0;
      granted[p] = 0;
      env.fab.link[0][p].quarter = 1;
    end
    while (!room_pace_stop) begin
      @(posedge env.vif[0].clk);
      for (int p = 0; p < M_PORTS; p++) begin
        brg_fab_link l;
        l = env.fab.link[0][p];

        // the fabric lowers its allowance below a whole flit when it took a return
        if (granted[p] && l.quarter_acc < 2944) budget[p] -= ROOM_RETURN_UNIT;
        budget[p] += ROOM_RETURN_RATE;
        if (budget[p] > ROOM_RETURN_UNIT) budget[p] = ROOM_RETURN_UNIT;
        granted[p] = budget[p] >= ROOM_RETURN_UNIT;
        l.quarter_acc = granted[p] ? 2944 : 0;
      end
    end
    for (int p = 0; p < M_PORTS; p++) env.fab.link[0][p].quarter = 0;
  endtask

  // the busy stream keeps two-flit packets queued, and the lone stream offers one 4 KiB
  // request once the egress buffers are full
  task room_starve(int lone, bit congested, bit ordered);
    int busy;
    int usable;
    brg_pkt p;
    brg_pkt earlier[$];
    real drain_rate;
    int bound_cycles;
    int fill_cycles;
    int waited;
    int ahead[M_PORTS];
    int worst_port;
    int prior;
    int prior_min;
    int backlog;
    int once;
    longint t_end;
    busy = 1 - lone;
    env.bringup();
    env.evt[0].ready_pct = 100;

    // credits back as soon as flits arrive, or at the congested rate on every port
    for (int q = 0; q < M_PORTS; q++) begin
      env.fab.link[0][q].duty = ROOM_LINE_DUTY;
      env.fab.link[0][q].rtt  = 1;
    end
    if (congested) begin
      usable = M_PORTS;
      drain_rate = real'(ROOM_RETURN_RATE) / real'(ROOM_RETURN_UNIT);
      room_pace_stop = 0;
      fork
        room_pace();
      join_none
    end else begin
      usable = 1;
      drain_rate = real'(ROOM_LINE_DUTY) / 2944.0;
      env.write_ok(0, R_PORT_ENABLE, 32'h1);
    end
    env.wait_cycles(40);

    // the flow of the ordered request has packets out, its acks held at the node
    if (ordered) begin
      env.fab.node[ROOM_FLOW_NODE].ack_timer = 1_000_000;
      for (int n = 0; n < 2; n++)
        earlier.push_back(send_node(0, lone, ROOM_FLOW_NODE, 0, 1, $urandom_range(64, 1)));
      waited = 0;
      while (!(earlier[0].sent && earlier[1].sent) && waited < 2000) begin
        env.wait_cycles(1);
        waited++;
      end
      need(earlier[0].sent && earlier[1].sent && earlier[0].tx_port == 0 &&
               earlier[1].tx_port == 0,
           "the two ordered packets of the flow were not sent on port 0");
    end

    // congested buffers take longer to fill, behind the credits of four ports
    fill_cycles = congested ?
        int'(real'(usable * (M_RSV_CREDITS + M_SHARED_CREDITS + ROOM_EGRESS_FLITS)) /
             (1.0 - real'(usable) * drain_rate)) :
        ROOM_FILL_CYCLES;
    room_busy_stop = 0;
    fork
      room_busy(busy);
    join_none
    env.wait_cycles(fill_cycles);
    p = send_node(0, lone, ROOM_FLOW_NODE, 0, ordered, 4096);
    waited = 0;
    while (p.t_accept == 0 && waited < 2000) begin
      env.wait_cycles(1);
      waited++;
    end
    need(p.t_accept != 0, $sformatf(
         "stream %0d's 4 KiB request not accepted in 2000 cycles", lone));
    $display(
        "%s: stream %0d keeps two-flit class 0 requests queued on %0d usable ports, stream %0d's 4 KiB %s request accepted at cycle %0d",
        name, busy, usable, lone, ordered ? "ordered" : "unordered", p.t_accept);

    // the window ends when the request leaves or 20,000 cycles after its first beat
    bound_cycles = int'(real'(ROOM_BOUND_PACKETS * ROOM_SHORT_FLITS + ROOM_OUTPUT_FLITS) /
                        drain_rate) + ROOM_PATH_CYCLES;
    if (bound_cycles < ROOM_BOUND_CYCLES_MIN) bound_cycles = ROOM_BOUND_CYCLES_MIN;
    while (!p.sent && env.cycle < p.t_accept + longint'(ROOM_STOP_CYCLES)) env.wait_cycles(1);
    t_end = p.sent ? p.t_tx : env.cycle;
    room_busy_stop = 1;

    // busy headers after the request's first beat and ahead of its header, per port
    foreach (ahead[q]) ahead[q] = 0;
    prior = 0;
    backlog = 0;
    foreach (sb.all[i]) begin
      brg_pkt q;
      q = sb.all[i];
      if (q.src != 0 || q.stream != busy || !q.sent) continue;
      if (!congested)
        need(q.tx_port == 0, $sformatf(
             "%s sent on port %0d with only port 0 enabled", q.describe(), q.tx_port));
      if (q.t_tx > p.t_accept && q.t_tx < t_end) ahead[q.tx_port]++;
      if (q.t_tx <= p.t_accept && q.t_tx > p.t_accept - longint'(ROOM_BEFORE_CYCLES)) prior++;
      if (q.t_accept < p.t_accept && q.t_tx > p.t_accept) backlog++;
    end
    worst_port = 0;
    foreach (ahead[q]) if (ahead[q] > ahead[worst_port]) worst_port = q;
    if (p.sent) worst_port = p.tx_port;

    prior_min = int'(0.8 * real'(ROOM_BEFORE_CYCLES * usable) * drain_rate / real'(ROOM_SHORT_FLITS));
    $display(
        "%s: %0d stream %0d packets left in the %0d cycles before the request, at least %0d expected, %0d accepted earlier were still in Bergamo",
        name, prior, busy, ROOM_BEFORE_CYCLES, prior_min, backlog);
    $display(
        "%s: request %s after %0d cycles, %0d stream %0d packets left port %0d meanwhile (%0d on all ports); bound %0d packets and %0d cycles",
        name, p.sent ? $sformatf("left port %0d", p.tx_port) : "had not left",
        int'(t_end - p.t_accept), ahead[worst_port], busy, worst_port,
        ahead[0] + ahead[1] + ahead[2] + ahead[3], ROOM_BOUND_PACKETS, bound_cycles);
    need(prior >= prior_min, $sformatf(
         "stream %0d sent %0d packets in the %0d cycles before the request, the ports were not kept busy",
         busy,
         prior,
         ROOM_BEFORE_CYCLES
         ));
    need(p.sent && t_end - p.t_accept <= longint'(bound_cycles), $sformatf(
         "stream %0d's 4 KiB request %s %0d cycles after its first beat, at most %0d allowed",
         lone,
         p.sent ? "left" : "had not left",
         t_end - p.t_accept,
         bound_cycles
         ));
    need(ahead[worst_port] <= ROOM_BOUND_PACKETS, $sformatf(
         "stream %0d's 4 KiB request waited while %0d packets of stream %0d left port %0d, at most %0d allowed",
         lone,
         ahead[worst_port],
         busy,
         worst_port,
         ROOM_BOUND_PACKETS
         ));

    // every packet delivered and acked once, the ordered ones on port 0
    if (ordered) begin
      need(earlier[0].outcome == OUT_NONE && earlier[1].outcome == OUT_NONE,
           "an earlier packet of the ordered flow was acked before the window ended");
      env.fab.node[ROOM_FLOW_NODE].ack_timer = 64;
      need(!p.sent || p.tx_port == 0, $sformatf(
           "the ordered request left its flow's port 0 for port %0d", p.tx_port));
    end
    env.drain(200000);
    room_pace_stop = 1;
    once = 0;
    foreach (sb.all[i])
      if (sb.all[i].delivered && sb.all[i].deliver_count == 1 && sb.all[i].outcome == OUT_ACK)
        once++;
    $display("%s: %0d of %0d packets delivered once and acked", name, once, sb.all.size());
    need(p.sent && p.delivered && p.outcome == OUT_ACK, "the 4 KiB request was not delivered and acked");
    need(once == sb.all.size() && sb.delivered == longint'(sb.all.size()), $sformatf(
         "%0d of %0d packets delivered exactly once and acked", once, sb.all.size()));
    finish();
  endtask

  // two-flit unordered requests of one class, at least 16 queued
  task room_flood(int stream, int cls);
    int n;
    n = 0;
    while (!room_busy_stop) begin
      while (env.inj[0].queue[stream].size() <= ROOM_QUEUED) begin
        void'(send_node(0, stream, 2 + n % (FAB_NODES - 2), cls, 0, $urandom_range(64, 1)));
        n++;
      end
      env.wait_cycles(1);
    end
  endtask

  // only port 0 enabled, its MAC ready 2,000 of 2,944 cycles and credits back at once
  task room_one_port();
    env.bringup();
    env.evt[0].ready_pct = 100;
    for (int q = 0; q < M_PORTS; q++) begin
      env.fab.link[0][q].duty = ROOM_LINE_DUTY;
      env.fab.link[0][q].rtt  = 1;
    end
    env.write_ok(0, R_PORT_ENABLE, 32'h1);
    env.wait_cycles(40);
  endtask

  function int room_bound_cycles();
    int cycles;
    cycles = int'(real'(ROOM_BOUND_PACKETS * ROOM_SHORT_FLITS + ROOM_OUTPUT_FLITS) /
                  (real'(ROOM_LINE_DUTY) / 2944.0)) + ROOM_PATH_CYCLES;
    return cycles < ROOM_BOUND_CYCLES_MIN ? ROOM_BOUND_CYCLES_MIN : cycles;
  endfunction

  // packets of instance A other than the one given whose header left the port in the window
  function int room_left(int port, longint t_from, longint t_to, brg_pkt own, int stream = -1);
    int n;
    n = 0;
    foreach (sb.all[i]) begin
      brg_pkt q;
      q = sb.all[i];
      if (q.src != 0 || q == own || !q.sent || q.tx_port != port) continue;
      if (stream >= 0 && q.stream != stream) continue;
      if (q.t_tx > t_from && q.t_tx < t_to) n++;
    end
    return n;
  endfunction

  task room_wait_accept(brg_pkt p);
    int waited;
    waited = 0;
    while (p.t_accept == 0 && waited < 2000) begin
      env.wait_cycles(1);
      waited++;
    end
    need(p.t_accept != 0, $sformatf("stream %0d's 4 KiB packet not accepted in 2000 cycles",
                                    p.stream));
  endtask

  // every packet delivered and acked exactly once, the long ones as well
  task room_close(brg_pkt longs[$]);
    int once;
    env.drain(200000);
    foreach (longs[i])
      need(longs[i].sent && longs[i].delivered && longs[i].outcome == OUT_ACK, $sformatf(
           "stream %0d's 4 KiB packet was not delivered and acked", longs[i].stream));
    once = 0;
    foreach (sb.all[i])
      if (sb.all[i].delivered && sb.all[i].deliver_count == 1 && sb.all[i].outcome == OUT_ACK)
        once++;
    $display("%s: %0d of %0d packets delivered once and acked", name, once, sb.all.size());
    need(once == sb.all.size() && sb.delivered == longint'(sb.all.size()), $sformatf(
         "%0d of %0d packets delivered exactly once and acked", once, sb.all.size()));
    finish();
  endtask

  // Stream 0 floods two-flit packets of a class moved to the response VC. Beyond their
  // reserve the responses take the request room of the buffer as well.
  task room_starve_rsp();
    localparam int FLOOD_CLASS = 1;
    bit [7:0] seen;
    brg_pkt p;
    int bound_cycles;
    int ahead;
    int prior;
    int prior_min;
    int wrong_vc;
    longint t_end;
    room_one_port();
    cv_write(0, 8'hF0 | 8'(1 << FLOOD_CLASS), seen);
    need(seen == (8'hF0 | 8'(1 << FLOOD_CLASS)), $sformatf(
         "CLASS_VC reads %h after moving idle class %0d to the response VC", seen, FLOOD_CLASS));

    room_busy_stop = 0;
    fork
      room_flood(0, FLOOD_CLASS);
    join_none
    env.wait_cycles(ROOM_FILL_CYCLES);
    p = send_node(0, 1, ROOM_FLOW_NODE, 0, 0, 4096);
    room_wait_accept(p);
    bound_cycles = room_bound_cycles();
    while (!p.sent && env.cycle < p.t_accept + longint'(ROOM_STOP_CYCLES)) env.wait_cycles(1);
    t_end = p.sent ? p.t_tx : env.cycle;
    room_busy_stop = 1;

    ahead = room_left(0, p.t_accept, t_end, p, 0);
    prior = room_left(0, p.t_accept - longint'(ROOM_BEFORE_CYCLES), p.t_accept + 1, p, 0);
    prior_min = int'(0.8 * real'(ROOM_BEFORE_CYCLES) * real'(ROOM_LINE_DUTY) / 2944.0 /
                     real'(ROOM_SHORT_FLITS));
    wrong_vc = 0;
    foreach (sb.all[i])
      if (sb.all[i].src == 0 && sb.all[i].stream == 0 && sb.all[i].sent && sb.all[i].tx_vc != VC_RSP) wrong_vc++;
    $display(
        "%s: %0d class %0d response packets left port 0 in the %0d cycles before the request, at least %0d expected",
        name, prior, FLOOD_CLASS, ROOM_BEFORE_CYCLES, prior_min);
    $display(
        "%s: class 0 request accepted at cycle %0d %s after %0d cycles, %0d responses left port 0 meanwhile; bound %0d packets and %0d cycles",
        name, p.t_accept, p.sent ? $sformatf("left port %0d", p.tx_port) : "had not left",
        int'(t_end - p.t_accept), ahead, ROOM_BOUND_PACKETS, bound_cycles);
    need(prior >= prior_min, $sformatf(
         "%0d responses left in the %0d cycles before the request, the port was not kept busy",
         prior, ROOM_BEFORE_CYCLES));
    need(wrong_vc == 0, $sformatf("%0d stream 0 packets left on the request VC", wrong_vc));
    need(p.sent && t_end - p.t_accept <= longint'(bound_cycles), $sformatf(
         "the 4 KiB request %s %0d cycles after its first beat, at most %0d allowed",
         p.sent ? "left" : "had not left", t_end - p.t_accept, bound_cycles));
    need(ahead <= ROOM_BOUND_PACKETS, $sformatf(
         "the 4 KiB request waited while %0d responses left port 0, at most %0d allowed", ahead,
         ROOM_BOUND_PACKETS));
    need(!p.sent || p.tx_vc == VC_REQ, $sformatf("the class 0 request left on VC %0d", p.tx_vc));
    room_close({p});
  endtask

  bit room_throttle_stop;

  // the MAC of a port ready in one cycle of every period at most
  task room_throttle(int port, int period);
    while (!room_throttle_stop) begin
      env.fab.link[0][port].tx_hold = env.cycle % longint'(period) != 0;
      env.wait_cycles(1);
    end
    env.fab.link[0][port].tx_hold = 0;
  endtask

  // The long class 1 request is moved to the response VC while it waits. Port 0 drains at
  // a fortieth of its rate until the write, so that the 65 flits it needs on the request VC
  // cannot be freed in 3,000 cycles and its class holds the room claim at the write.
  task room_starve_remap();
    localparam int LONG_CLASS = 1;
    localparam int REMAP_WAIT = 3000;
    localparam int THROTTLE = 40;
    localparam int AFTER_CYCLES = 2000;
    localparam int AFTER_MIN = 100;
    bit [7:0] seen;
    brg_pkt p;
    int bound_cycles;
    int refusals;
    int ahead;
    int after;
    longint t_write;
    longint t_end;
    room_one_port();
    room_busy_stop = 0;
    fork
      room_flood(0, 0);
    join_none
    env.wait_cycles(ROOM_FILL_CYCLES);
    p = send_node(0, 1, ROOM_FLOW_NODE, LONG_CLASS, 0, 4096);
    room_wait_accept(p);
    room_throttle_stop = 0;
    fork
      room_throttle(0, THROTTLE);
    join_none
    while (env.cycle < p.t_accept + longint'(REMAP_WAIT)) env.wait_cycles(1);
    need(!p.sent, $sformatf(
         "the class %0d request left %0d cycles after its first beat, before the write",
         LONG_CLASS, p.t_tx - p.t_accept));

    // class 1 to the response VC, applied because the class has no ordered packets out
    refusals = sb.err_count[0][ERR_CLASS_VC_BUSY];
    t_write = env.cycle;
    room_throttle_stop = 1;
    cv_write(0, 8'hF0 | 8'(1 << LONG_CLASS), seen);
    need(seen == (8'hF0 | 8'(1 << LONG_CLASS)), $sformatf(
         "CLASS_VC reads %h after moving idle class %0d to the response VC", seen, LONG_CLASS));
    bound_cycles = room_bound_cycles();
    while (!p.sent && env.cycle < t_write + longint'(ROOM_STOP_CYCLES)) env.wait_cycles(1);
    t_end = p.sent ? p.t_tx : env.cycle;
    while (env.cycle < t_end + longint'(AFTER_CYCLES) + 1) env.wait_cycles(1);
    room_busy_stop = 1;

    ahead = room_left(0, t_write, t_end, p);
    after = room_left(0, t_end, t_end + longint'(AFTER_CYCLES) + 1, p, 0);
    $display(
        "%s: class %0d request %s %0d cycles after the write at cycle %0d (%0d after its first beat), %0d packets left port 0 meanwhile; bound %0d packets and %0d cycles",
        name, LONG_CLASS, p.sent ? $sformatf("left on VC %0d", p.tx_vc) : "had not left",
        int'(t_end - t_write), t_write, int'(t_end - p.t_accept), ahead, ROOM_BOUND_PACKETS,
        bound_cycles);
    $display("%s: %0d stream 0 packets left in the %0d cycles after it, at least %0d expected",
             name, after, AFTER_CYCLES, AFTER_MIN);
    need(sb.err_count[0][ERR_CLASS_VC_BUSY] == refusals, $sformatf(
         "CLASS_VC_BUSY raised for the write of idle class %0d", LONG_CLASS));
    need(p.sent && t_end - t_write <= longint'(bound_cycles), $sformatf(
         "the class %0d request %s %0d cycles after the write, at most %0d allowed", LONG_CLASS,
         p.sent ? "left" : "had not left", t_end - t_write, bound_cycles));
    need(ahead <= ROOM_BOUND_PACKETS, $sformatf(
         "%0d packets left port 0 between the write and the class %0d request, at most %0d allowed",
         ahead, LONG_CLASS, ROOM_BOUND_PACKETS));
    need(!p.sent || p.tx_vc == VC_RSP, $sformatf(
         "the class %0d request selected after the write left on VC %0d", LONG_CLASS, p.tx_vc));
    need(after >= AFTER_MIN, $sformatf(
         "%0d stream 0 packets left in the %0d cycles after the class %0d request, at least %0d expected",
         after, AFTER_CYCLES, LONG_CLASS, AFTER_MIN));
    room_close({p});
  endtask

  // Both streams flood class 0 and offer a 4 KiB packet each, of classes 2 and 3. Two
  // streams feeding one port do not keep its buffer full, so the four ports drain at the
  // congested rate instead.
  task room_starve_both();
    brg_pkt longs[2];
    real drain_rate;
    int fill_cycles;
    int bound_cycles;
    int ahead[2];
    int port[2];
    int prior;
    int prior_min;
    longint t_end[2];
    longint t_last;
    env.bringup();
    env.evt[0].ready_pct = 100;
    for (int q = 0; q < M_PORTS; q++) begin
      env.fab.link[0][q].duty = ROOM_LINE_DUTY;
      env.fab.link[0][q].rtt  = 1;
    end
    drain_rate = real'(ROOM_RETURN_RATE) / real'(ROOM_RETURN_UNIT);
    room_pace_stop = 0;
    fork
      room_pace();
    join_none
    env.wait_cycles(40);

    fill_cycles = int'(real'(M_PORTS * (M_RSV_CREDITS + M_SHARED_CREDITS + ROOM_EGRESS_FLITS)) /
                       (1.0 - real'(M_PORTS) * drain_rate));
    room_busy_stop = 0;
    fork
      room_flood(0, 0);
      room_flood(1, 0);
    join_none
    env.wait_cycles(fill_cycles);
    for (int s = 0; s < 2; s++) longs[s] = send_node(0, s, ROOM_FLOW_NODE, 2 + s, 0, 4096);
    for (int s = 0; s < 2; s++) room_wait_accept(longs[s]);
    t_last = longs[0].t_accept > longs[1].t_accept ? longs[0].t_accept : longs[1].t_accept;
    bound_cycles = int'(real'(ROOM_BOUND_PACKETS * ROOM_SHORT_FLITS + ROOM_OUTPUT_FLITS) /
                        drain_rate) + ROOM_PATH_CYCLES;
    if (bound_cycles < ROOM_BOUND_CYCLES_MIN) bound_cycles = ROOM_BOUND_CYCLES_MIN;
    bound_cycles *= 2;
    while (!(longs[0].sent && longs[1].sent) && env.cycle < t_last + longint'(ROOM_STOP_CYCLES))
      env.wait_cycles(1);
    room_busy_stop = 1;

    prior = 0;
    for (int q = 0; q < M_PORTS; q++)
      prior += room_left(q, longs[0].t_accept - longint'(ROOM_BEFORE_CYCLES),
                         longs[0].t_accept + 1, longs[0]);
    prior_min = int'(0.8 * real'(ROOM_BEFORE_CYCLES * M_PORTS) * drain_rate /
                     real'(ROOM_SHORT_FLITS));
    $display("%s: %0d packets left the %0d ports in the %0d cycles before the long ones, at least %0d expected",
             name, prior, M_PORTS, ROOM_BEFORE_CYCLES, prior_min);
    need(prior >= prior_min, $sformatf(
         "%0d packets left in the %0d cycles before the long ones, the ports were not kept busy",
         prior, ROOM_BEFORE_CYCLES));
    for (int s = 0; s < 2; s++) begin
      t_end[s] = longs[s].sent ? longs[s].t_tx : env.cycle;

      // the port it left, or while it waits the port most packets left
      port[s] = 0;
      for (int q = 1; q < M_PORTS; q++)
        if (room_left(q, longs[s].t_accept, t_end[s], longs[s]) >
            room_left(port[s], longs[s].t_accept, t_end[s], longs[s]))
          port[s] = q;
      if (longs[s].sent) port[s] = longs[s].tx_port;
      ahead[s] = room_left(port[s], longs[s].t_accept, t_end[s], longs[s]);
      $display(
          "%s: stream %0d's class %0d packet accepted at cycle %0d %s after %0d cycles, %0d packets left port %0d meanwhile; bound %0d packets and %0d cycles",
          name, s, 2 + s, longs[s].t_accept,
          longs[s].sent ? $sformatf("left port %0d", longs[s].tx_port) : "had not left",
          int'(t_end[s] - longs[s].t_accept), ahead[s], port[s], 2 * ROOM_BOUND_PACKETS,
          bound_cycles);
      need(longs[s].sent && t_end[s] - longs[s].t_accept <= longint'(bound_cycles), $sformatf(
           "stream %0d's 4 KiB packet %s %0d cycles after its first beat, at most %0d allowed", s,
           longs[s].sent ? "left" : "had not left", t_end[s] - longs[s].t_accept, bound_cycles));
      need(ahead[s] <= 2 * ROOM_BOUND_PACKETS, $sformatf(
           "stream %0d's 4 KiB packet waited while %0d packets left port %0d, at most %0d allowed",
           s, ahead[s], port[s], 2 * ROOM_BOUND_PACKETS));
    end
    env.drain(200000);
    room_pace_stop = 1;
    room_close({longs[0], longs[1]});
  endtask
