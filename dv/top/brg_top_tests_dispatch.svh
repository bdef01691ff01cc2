  // packets the busy stream may start after the lone packet found the port held by it: one,
  // when the port was held with two flits or fewer left
  localparam int DISPATCH_FAIR_PACKETS = 1;

  // 4 KiB packets that an egress buffer of 192 flits holds whole, dispatched before the
  // lone packet's first beat and sent after it; one more may be dispatched while the lone
  // packet's 65 beats are taken
  localparam int DISPATCH_EGRESS_AHEAD = 192 / (M_MAX_PAYLOAD_FLITS + 1);

  localparam int DISPATCH_STARVE_WINDOW = 3000;
  localparam int DISPATCH_FLOW_NODES = 16;
  localparam int DISPATCH_RATE_WARM = 2000;
  localparam int DISPATCH_RATE_WINDOW = 3000;

  bit dispatch_busy_stop;

  // A's links take and give a flit in every cycle, with credits returned after 100 cycles
  function void dispatch_fast_links();
    for (int p = 0; p < M_PORTS; p++) begin
      env.fab.link[0][p].duty = 2944;
      env.fab.link[0][p].rtt  = 100;
    end
    for (int k = 0; k < FAB_NODES; k++) env.fab.node[k].duty = 2944;
  endfunction

  // 4 KiB class 0 requests on one stream, at least eight queued, until dispatch_busy_stop
  task dispatch_busy(int stream);
    int n;
    n = 0;
    while (!dispatch_busy_stop) begin
      while (env.inj[0].queue[stream].size() < 9) begin
        void'(send_node(0, stream, 1 + n % (FAB_NODES - 1), 0, 0, 4096));
        n++;
      end
      env.wait_cycles(1);
    end
  endtask

  // one 4 KiB request on the lone stream, offered 400 cycles after the busy stream starts
  // with port 0 the only usable port
  task dispatch_starve(int lone);
    int busy;
    brg_pkt p;
    int waited;
    int ahead;
    int earlier;
    int bound;
    busy = 1 - lone;
    env.bringup();
    dispatch_fast_links();
    env.evt[0].ready_pct = 100;
    env.write_ok(0, R_PORT_ENABLE, 32'h1);
    env.wait_cycles(40);
    dispatch_busy_stop = 0;
    fork
      dispatch_busy(busy);
    join_none
    env.wait_cycles(400);
    p = send_node(0, lone, 1, 0, 0, 4096);
    $display(
        "%s: stream %0d keeps 4 KiB class 0 requests queued, stream %0d offers one at cycle %0d",
        name, busy, lone, env.cycle);
    waited = 0;
    while (!p.sent && waited < DISPATCH_STARVE_WINDOW) begin
      env.wait_cycles(1);
      waited++;
    end
    dispatch_busy_stop = 1;

    // busy headers on port 0 after the lone packet's first beat and ahead of its header
    ahead = 0;
    earlier = 0;
    foreach (sb.all[i]) begin
      brg_pkt q;
      q = sb.all[i];
      if (q.src != 0 || q.stream != busy || !q.sent) continue;
      need(q.tx_port == 0, $sformatf(
           "%s sent on port %0d with only port 0 enabled", q.describe(), q.tx_port));
      if (q.t_tx > p.t_accept && (!p.sent || q.t_tx < p.t_tx)) ahead++;
      if (q.t_tx <= p.t_accept && q.t_tx > p.t_accept - 400) earlier++;
    end
    bound = DISPATCH_FAIR_PACKETS + DISPATCH_EGRESS_AHEAD + 1;
    $display("%s: %0d headers of stream %0d ahead of stream %0d's packet, target at most %0d",
             name, ahead, busy, lone, bound);
    $display(
        "%s: lone packet first beat at cycle %0d, header sent %0d at cycle %0d, %0d busy headers in the 400 cycles before",
        name, p.t_accept, p.sent, p.t_tx, earlier);
    need(earlier >= 3, $sformatf(
         "stream %0d sent %0d headers in the 400 cycles before the lone packet, port 0 not kept busy",
         busy,
         earlier
         ));
    need(p.sent, $sformatf(
         "Ordering and dispatch: stream %0d's packet not dispatched in %0d cycles while stream %0d sent %0d packets on port 0",
         lone,
         DISPATCH_STARVE_WINDOW,
         busy,
         ahead
         ));
    need(ahead <= bound, $sformatf(
         "Ordering and dispatch: stream %0d's packet waited behind %0d packets of stream %0d, at most %0d allowed",
         lone,
         ahead,
         busy,
         bound
         ));
    env.drain(100000);
    need(p.sent && p.tx_port == 0 && p.delivered && p.outcome == OUT_ACK,
         "the lone packet was not delivered on port 0 and acked");
    need(sb.delivered == longint'(sb.all.size()) && sb.acked == longint'(sb.all.size()),
         "not every packet delivered and acked");
    finish();
  endtask

  // 32 ordered flows, two classes on each of 16 remote nodes, shared by both streams or split
  // between them, one-beat packets back to back with acks 5 to 40 cycles after arrival
  task dispatch_ordered_flows(bit split);
    int flow_node[2*DISPATCH_FLOW_NODES];
    int flow_cls[2*DISPATCH_FLOW_NODES];
    bit used_entry[bit [11:0]];
    int flow_packets[2*DISPATCH_FLOW_NODES];
    int per_stream;
    string sharing;
    longint t_first;
    longint t0;
    longint t1;
    int accepted;
    int sent;
    int port_sent[M_PORTS];
    int target;
    real rate;
    env.bringup();
    dispatch_fast_links();
    for (int k = 0; k < FAB_NODES; k++) env.fab.node[k].ack_timer = 0;
    node_delay_min = 5;
    node_delay_max = 40;
    start_node_sweep();
    env.evt[0].ready_pct = 100;
    env.inj[0].gap_pct   = 0;

    // distinct flow table entries, so no flow waits on an alias
    for (int k = 0; k < DISPATCH_FLOW_NODES; k++) begin
      for (int j = 0; j < 2; j++) begin
        int c;
        do c = $urandom_range(7); while (used_entry.exists(flow_hash(env.fab.node[k].nid, 3'(c))));
        used_entry[flow_hash(env.fab.node[k].nid, 3'(c))] = 1;
        flow_node[2*k+j] = k;
        flow_cls[2*k+j] = c;
        flow_packets[2*k+j] = 0;
      end
    end

    per_stream = (DISPATCH_RATE_WARM + DISPATCH_RATE_WINDOW) / 2 + 400;
    for (int n = 0; n < per_stream; n++) begin
      for (int s = 0; s < M_STREAMS; s++) begin
        int f;
        f = split ? 2 * $urandom_range(DISPATCH_FLOW_NODES - 1) + s :
            $urandom_range(2 * DISPATCH_FLOW_NODES - 1);
        flow_packets[f]++;
        void'(send_node(0, s, flow_node[f], flow_cls[f], 1, $urandom_range(64, 1)));
      end
    end
    if (split) sharing = "16 of its own on each stream";
    else sharing = "shared by both streams";
    $display("%s: %0d one-beat ordered packets queued on each stream over %0d flows, %s", name,
             per_stream, 2 * DISPATCH_FLOW_NODES, sharing);

    while (sb.all.size() == 0) env.wait_cycles(1);
    t_first = sb.all[0].t_accept;
    t0 = t_first + longint'(DISPATCH_RATE_WARM);
    t1 = t0 + longint'(DISPATCH_RATE_WINDOW);
    while (env.cycle < t1 + 50) env.wait_cycles(10);
    for (int s = 0; s < M_STREAMS; s++)
      need(env.inj[0].queue[s].size() > 0, $sformatf(
           "stream %0d ran out of packets before the end of the window", s));

    accepted = 0;
    sent = 0;
    port_sent = '{0, 0, 0, 0};
    foreach (sb.all[i]) begin
      brg_pkt p;
      p = sb.all[i];
      if (p.t_accept >= t0 && p.t_accept < t1) accepted++;
      if (p.sent && p.t_tx >= t0 && p.t_tx < t1) begin
        sent++;
        port_sent[p.tx_port]++;
      end
    end

    // dispatch, one packet per cycle for both streams together
    target = (DISPATCH_RATE_WINDOW * 996 + 999) / 1000;
    rate   = real'(sent) / real'(DISPATCH_RATE_WINDOW);
    $display(
        "%s: dispatch %0.4f packets per cycle, %0d headers in %0d cycles from cycle %0d (target 0.996, %0d)",
        name, rate, sent, DISPATCH_RATE_WINDOW, t0, target);
    $display("%s: first beats accepted %0.4f per cycle, %0d in the window (target 0.996, %0d)",
             name, real'(accepted) / real'(DISPATCH_RATE_WINDOW), accepted, target);
    for (int q = 0; q < M_PORTS; q++)
      $display(
          "%s: port %0d sent %0.4f packets per cycle",
          name,
          q,
          real'(port_sent[q]) / real'(DISPATCH_RATE_WINDOW)
      );
    need(sent >= target, $sformatf(
         "Performance targets, dispatch: %0.4f packets per cycle with %0d ordered flows, below 0.996",
         rate,
         2 * DISPATCH_FLOW_NODES
         ));
    need(accepted >= target, $sformatf(
         "Performance targets, dispatch: %0d first beats accepted in %0d cycles, below 0.996 per cycle",
         accepted,
         DISPATCH_RATE_WINDOW
         ));

    env.drain(100000);
    foreach (flow_packets[f])
      need(flow_packets[f] > 0, $sformatf(
           "flow %0d (node %0d, class %0d) carried no packet", f, flow_node[f], flow_cls[f]));
    need(sb.delivered == longint'(sb.all.size()) && sb.acked == longint'(sb.all.size()),
         "not every packet delivered and acked");
    finish();
  endtask
