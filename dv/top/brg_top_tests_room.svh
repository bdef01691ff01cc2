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
