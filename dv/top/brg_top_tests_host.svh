  // ack flits of the remote nodes toward A, held per node or given a random delay each
  bit node_hold[FAB_NODES];
  int node_delay_min;
  int node_delay_max;
  longint pair_ready[longint];

  function void note_pairs(brg_fab_pkt a);
    ack_t rec;
    rec = ack_unpack(a.flits[0][255:0]);
    for (int j = 0; j < int'(rec.count) && j < 8; j++)
    pair_ready[sb.id_key(0, rec.pkt_id[j], rec.gen[j])] = a.t_ready;
  endfunction

  // a node's ack flit is seen once, marked by its from_port, which routing no longer needs
  function void node_ack_sweep();
    foreach (env.fab.delay_q[i]) begin
      brg_fab_pkt a;
      a = env.fab.delay_q[i];
      if (!a.is_ack || a.to_side != 0 || a.from_side < 2 || a.from_port < 0) continue;
      a.from_port = -1;
      if (node_delay_max > 0)
        a.t_ready = env.cycle + longint'($urandom_range(node_delay_max, node_delay_min));
      if (node_hold[a.from_side-2]) a.t_ready = HOLD_CYCLE;
      else note_pairs(a);
    end
  endfunction

  task start_node_sweep();
    fork
      forever begin
        env.wait_cycles(1);
        node_ack_sweep();
      end
    join_none
  endtask

  function int node_held(int k);
    int n;
    n = 0;
    foreach (env.fab.delay_q[i])
    if (env.fab.delay_q[i].from_side == 2 + k && env.fab.delay_q[i].t_ready == HOLD_CYCLE) n++;
    return n;
  endfunction

  // let the oldest n held ack flits of node k go
  function int node_release(int k, int n);
    int pairs;
    ack_t rec;
    pairs = 0;
    foreach (env.fab.delay_q[i]) begin
      brg_fab_pkt a;
      a = env.fab.delay_q[i];
      if (n == 0) break;
      if (a.from_side != 2 + k || a.t_ready != HOLD_CYCLE) continue;
      a.t_ready = env.cycle + 1;
      note_pairs(a);
      rec = ack_unpack(a.flits[0][255:0]);
      pairs += int'(rec.count);
      n--;
    end
    return pairs;
  endfunction

  task wait_resolved(brg_pkt p, int limit);
    int n;
    n = 0;
    while (n < limit && !p.sent && p.outcome == OUT_NONE) begin
      env.wait_cycles(10);
      n += 10;
    end
  endtask

  task wait_outcome(brg_pkt ps[$], int limit);
    int n;
    int open;
    n = 0;
    do begin
      open = 0;
      foreach (ps[i]) if (ps[i].outcome == OUT_NONE) open++;
      if (open == 0) break;
      env.wait_cycles(20);
      n += 20;
    end while (n < limit);
  endtask

  task wait_acked(brg_pkt ps[$], int limit);
    int n;
    int open;
    n = 0;
    do begin
      open = 0;
      foreach (ps[i]) if (ps[i].outcome != OUT_ACK) open++;
      if (open == 0) break;
      env.wait_cycles(20);
      n += 20;
    end while (n < limit);
  endtask

  task sum_port_counter(int i, bit [15:0] offset, output longint sum);
    bit [31:0] data;
    sum = 0;
    for (int p = 0; p < M_PORTS; p++) begin
      env.read_ok(i, port_reg(p, int'(offset)), data);
      sum += longint'(data);
    end
  endtask

  // ordered flows of A whose flow table entries share a count word (lanes 0 to 3) and a
  // flag word, and an alias of lane 0; flow f goes to remote node f + 1 with class 0
  localparam int OW_FLOWS = 8;
  bit [19:0] ow_nid[OW_FLOWS] = '{
      20'h03403, 20'h03402, 20'h03401, 20'h03400, 20'h03404, 20'h03407, 20'h0341F, 20'h11411
  };
  brg_pkt ow_last[OW_FLOWS];
  brg_pkt ow_probes[$];
  brg_pkt ow_fresh[$];
  bit ow_stop;
  bit probe_serial[int];

  // the port of the newest packet sent on the flow table entry of flow f
  function int ow_pin(int f);
    brg_pkt last;
    bit [11:0] entry;
    entry = flow_hash(ow_nid[f], 0);
    last  = null;
    foreach (sb.all[i]) begin
      brg_pkt p;
      p = sb.all[i];
      if (p.src == 0 && p.sent && p.cmd.ordered && flow_hash(p.cmd.dst_nid, p.cmd.cls) == entry &&
          (last == null || p.t_tx > last.t_tx))
        last = p;
    end
    return (last == null) ? -1 : last.tx_port;
  endfunction

  function brg_pkt ow_send(int f, int stream, int len = 0);
    brg_pkt p;
    p = send_node(0, stream, f + 1, 0, 1, len);
    ow_last[f] = p;
    return p;
  endfunction

  // packets on every flow of the flag word but lane 2, until ow_stop
  task ow_background();
    int others[7] = '{0, 1, 3, 4, 5, 6, 7};
    while (!ow_stop) begin
      ow_fresh.push_back(ow_send(others[$urandom_range(6)], $urandom_range(1), $urandom_range(64)));
      env.wait_cycles($urandom_range(12));
    end
  endtask

  task ow_resume(int f, bit repin);
    env.post_cmd(0, RC_RESUME_FLOW, 0, 24'(ow_nid[f]), 32'd0, 0, 0, 0, repin);
    env.wait_cycles(100);
  endtask

  // one packet of flow f with port `port` disabled (-1: none). want 0: sent on another port
  // than `port`; want -2: sent on port `on`; otherwise the drop code
  task ow_probe(int f, int port, int want, string what, int on = -1);
    brg_pkt p;
    if (port >= 0) begin
      env.write_ok(0, R_PORT_ENABLE, 32'hF & ~(32'(1) << port));
      env.wait_cycles(40);
    end
    p = ow_send(f, $urandom_range(1));
    ow_probes.push_back(p);
    wait_resolved(p, 4000);
    if (want == 0)
      need(p.sent && p.tx_port != port, $sformatf(
           "%s: flow %0d with port %0d disabled: sent %0d on port %0d, outcome %0d code %0d",
           what, f, port, p.sent, p.tx_port, p.outcome, p.drop_code));
    else if (want == -2)
      need(p.sent && p.tx_port == on, $sformatf(
           "%s: flow %0d: sent %0d on port %0d, expected port %0d, outcome %0d code %0d",
           what, f, p.sent, p.tx_port, on, p.outcome, p.drop_code));
    else
      need(p.outcome == OUT_DROP && p.drop_code == 8'(want), $sformatf(
           "%s: flow %0d with port %0d disabled: sent %0d on port %0d, outcome %0d code %0d, expected drop code %0d",
           what, f, port, p.sent, p.tx_port, p.outcome, p.drop_code, want));
    $display("ord_word: %s: flow %0d, port %0d disabled, sent %0d port %0d, outcome %0d code %0d",
             what, f, port, p.sent, p.tx_port, p.outcome, p.drop_code);
    if (port >= 0) begin
      env.write_ok(0, R_PORT_ENABLE, 32'hF);
      env.wait_cycles(40);
    end
  endtask

  task ord_word();
    int held[5] = '{3, 1, 2, 5, 2};
    int flows[5] = '{0, 1, 2, 3, 7};
    int free_pairs[5] = '{3, 1, 1, 5, 0};
    brg_pkt all_ow[$];
    brg_pkt side[$];
    brg_pkt timed[$];
    brg_pkt after[$];
    brg_pkt single;
    bit [31:0] stale0;
    bit [31:0] stale;
    int kept;
    int waited;
    longint t_change;

    for (int f = 0; f < OW_FLOWS; f++) begin
      env.fab.node[f+1].nid = ow_nid[f];
      env.fab.node[f+1].ack_timer = 0;
      env.fab.node[f+1].duty = 2944;
    end
    for (int f = 0; f < 4; f++)
      need(flow_hash(ow_nid[f], 0) == 12'h400 + 12'(f), $sformatf("flow %0d is not lane %0d", f, f));
    need(flow_hash(ow_nid[7], 0) == flow_hash(ow_nid[0], 0), "flow 7 does not alias flow 0");
    for (int f = 4; f < OW_FLOWS; f++)
      need(flow_hash(ow_nid[f], 0) >> 5 == 12'h400 >> 5, $sformatf(
           "flow %0d is outside the flag word", f));
    env.bringup();
    env.evt[0].ready_pct = 100;
    env.inj[0].gap_pct = 0;
    start_node_sweep();

    // every flow on both streams, acks after 4 to 300 cycles
    node_delay_min = 4;
    node_delay_max = 300;
    for (int n = 0; n < 800; n++) begin
      all_ow.push_back(ow_send($urandom_range(OW_FLOWS - 1), $urandom_range(1),
                               ($urandom_range(3) == 0) ? $urandom_range(256) : $urandom_range(64)));
      if (n % 16 == 15)
        while (env.inj[0].queue[0].size() > 8 || env.inj[0].queue[1].size() > 8) env.wait_cycles(1);
      if (n % 100 == 99) env.wait_cycles($urandom_range(400));
    end
    env.drain(200000);
    foreach (all_ow[i])
      need(all_ow[i].outcome == OUT_ACK, $sformatf("%s not acked", all_ow[i].describe()));
    $display("ord_word: %0d packets of the eight flows acked", all_ow.size());

    // counts left in lanes 0 (through its alias) and 2, lanes 1 and 3 emptied
    sb.allow_drop = 1;
    node_delay_max = 0;
    env.fab.node_ack_delay = 40;
    foreach (flows[i]) node_hold[flows[i]+1] = 1;
    for (int r = 0; r < 5; r++)
      foreach (flows[i]) if (r < held[i]) side.push_back(ow_send(flows[i], (r + i) % 2));
    waited = 0;
    while (waited < 20000) begin
      int n;
      n = 0;
      foreach (flows[i]) n += node_held(flows[i] + 1);
      if (n == side.size()) break;
      env.wait_cycles(50);
      waited += 50;
    end
    foreach (flows[i])
      need(node_held(flows[i] + 1) == held[i], $sformatf(
           "flow %0d: %0d acks held, expected %0d", flows[i], node_held(flows[i] + 1), held[i]));
    foreach (flows[i]) void'(node_release(flows[i] + 1, free_pairs[i]));
    env.wait_cycles(1500);
    ow_probe(1, ow_pin(1), 0, "lane 1 at count zero");
    ow_probe(3, ow_pin(3), 0, "lane 3 at count zero");
    ow_probe(0, ow_pin(0), int'(ERR_PIN_DOWN_DROP), "lane 0 with two packets of its alias out");
    ow_probe(7, -1, int'(ERR_FROZEN_DROP), "alias of lane 0 after its pin-down drop");
    ow_probe(2, ow_pin(2), int'(ERR_PIN_DOWN_DROP), "lane 2 with one packet out");
    ow_probe(1, ow_pin(1), int'(ERR_PIN_DOWN_DROP), "lane 1 with its probe out");
    ow_probe(3, -1, -2, "lane 3 with its probe out, next to frozen lane 2", ow_pin(3));

    // resume the frozen lanes and let every ack go; every lane is then idle and free to move
    ow_resume(0, 0);
    ow_resume(1, 0);
    ow_resume(2, 0);
    foreach (flows[i]) begin
      node_hold[flows[i]+1] = 0;
      void'(node_release(flows[i] + 1, 100));
    end
    env.drain(60000);
    foreach (flows[i]) ow_probe(flows[i], ow_pin(flows[i]), 0, "idle after resume");
    env.drain(60000);

    // one timeout of lane 2 alone, then one packet on every other flow of the flag word
    sb.allow_timeout = 1;
    node_hold[3] = 1;
    single = ow_send(2, 0, 64);
    single.expect_timeout = 1;
    waited = 0;
    while (node_held(3) < 1 && waited < 5000) begin
      env.wait_cycles(50);
      waited += 50;
    end
    env.write_ok(0, R_TIMEOUT, 2);
    waited = 0;
    while (single.outcome == OUT_NONE && waited < 12000) begin
      env.wait_cycles(50);
      waited += 50;
    end
    need(single.outcome == OUT_TIMEOUT, $sformatf("%s did not time out", single.describe()));
    env.write_ok(0, R_TIMEOUT, 64);
    $display("ord_word: lane 2 timed out alone at cycle %0d (id %0d gen %0d, port %0d)",
             single.t_outcome, single.pkt_id, single.gen, single.tx_port);
    env.wait_cycles(200);
    for (int f = 0; f < OW_FLOWS; f++) if (f != 2) after.push_back(ow_send(f, f % 2, 0));
    wait_outcome(after, 5000);
    foreach (after[i])
      need(after[i].outcome == OUT_ACK, $sformatf(
           "%s (flow table entry %h) after the timeout of entry %h: outcome %0d code %0d at cycle %0d, sent %0d",
           after[i].describe(), flow_hash(after[i].cmd.dst_nid, 0), flow_hash(ow_nid[2], 0),
           after[i].outcome, after[i].drop_code, after[i].t_outcome, after[i].sent));
    node_hold[3] = 0;
    void'(node_release(3, 1));
    env.wait_cycles(1000);
    for (int f = 0; f < OW_FLOWS; f++) ow_resume(f, 1);

    // lane 2 times out with TIMEOUT lowered to 2 while the other flows run
    env.read_ok(0, R_STALE_ACK, stale0);
    node_hold[3] = 1;
    for (int n = 0; n < 3; n++) begin
      timed.push_back(ow_send(2, n % 2, 64));
      timed[n].expect_timeout = 1;
    end
    sb.allow_timeout = 1;
    waited = 0;
    while (node_held(3) < 3 && waited < 5000) begin
      env.wait_cycles(50);
      waited += 50;
    end
    need(node_held(3) == 3, "the acks of the lane 2 packets were not held");
    node_delay_min = 4;
    node_delay_max = 300;
    ow_stop = 0;
    fork
      ow_background();
    join_none
    env.wait_cycles(500);
    env.write_ok(0, R_TIMEOUT, 2);
    t_change = env.cycle;
    waited = 0;
    while (waited < 12000 && (timed[0].outcome == OUT_NONE || timed[1].outcome == OUT_NONE ||
                              timed[2].outcome == OUT_NONE)) begin
      env.wait_cycles(50);
      waited += 50;
    end
    foreach (timed[i]) begin
      need(timed[i].outcome == OUT_TIMEOUT, $sformatf("%s did not time out", timed[i].describe()));
      need(timed[i].t_outcome - timed[i].t_accept >= 2 * M_TICK_CYCLES, $sformatf(
           "%s timed out %0d cycles after its first beat, below 2 ticks", timed[i].describe(),
           timed[i].t_outcome - timed[i].t_accept));
      need(timed[i].t_outcome <= t_change + 3 * M_TICK_CYCLES + 4096 + 64, $sformatf(
           "%s timed out %0d cycles after TIMEOUT was set to 2, bound %0d",
           timed[i].describe(), timed[i].t_outcome - t_change, 3 * M_TICK_CYCLES + 4096 + 64));
    end
    $display("ord_word: lane 2 timed out %0d cycles after TIMEOUT was lowered",
             timed[2].t_outcome - t_change);
    env.wait_cycles(1000);
    ow_stop = 1;
    env.wait_cycles(20);
    env.write_ok(0, R_TIMEOUT, 64);
    wait_acked(ow_fresh, 60000);
    foreach (ow_fresh[i])
      need(ow_fresh[i].outcome == OUT_ACK, $sformatf(
           "%s, on a neighbour of the lane that timed out: outcome %0d code %0d at cycle %0d",
           ow_fresh[i].describe(), ow_fresh[i].outcome, ow_fresh[i].drop_code, ow_fresh[i].t_outcome));
    $display("ord_word: %0d packets of the other flows acked meanwhile", ow_fresh.size());

    // frozen and kept: the late acks are stale, and the kept pin holds at count zero
    kept = timed[0].tx_port;
    ow_probe(2, -1, int'(ERR_FROZEN_DROP), "lane 2 after its timeout");
    node_hold[3] = 0;
    void'(node_release(3, 3));
    env.wait_cycles(1500);
    env.read_ok(0, R_STALE_ACK, stale);
    need(stale - stale0 == 3, $sformatf("STALE_ACK rose by %0d after three late acks",
                                        stale - stale0));
    ow_resume(2, 0);
    ow_probe(2, kept, int'(ERR_PIN_DOWN_DROP), "lane 2 resumed without re-pin, kept port down");
    ow_resume(2, 0);
    ow_probe(2, -1, -2, "lane 2 resumed without re-pin", kept);
    env.drain(60000);
    ow_resume(2, 1);
    ow_probe(2, kept, 0, "lane 2 resumed with re-pin");
    ow_probe(1, ow_pin(1), 0, "lane 1 beside the kept lane");
    ow_probe(3, ow_pin(3), 0, "lane 3 beside the kept lane");
    env.drain(60000);

    // probes were checked one by one; every other packet but the lane 2 timeouts is acked
    foreach (ow_probes[i]) probe_serial[ow_probes[i].serial] = 1;
    foreach (sb.all[i]) begin
      brg_pkt p;
      p = sb.all[i];
      if (probe_serial.exists(p.serial) || p.expect_timeout) continue;
      need(p.outcome == OUT_ACK && p.delivered, $sformatf("%s not delivered and acked", p.describe()));
    end
    finish();
  endtask

  // ack flits forged by the fabric toward A: a count above 8, pairs acked before, a
  // repeated pair, a wrong generation, an ID never handed out, and a count of zero
  int af_stale;
  bit af_live[longint];

  function bit [15:0] af_pair(brg_pkt p, int gen_add = 0);
    return {p.pkt_id, 4'(p.gen + 4'(gen_add))};
  endfunction

  function void af_forge(int node, int count, bit [15:0] pairs[$]);
    bit [255:0] v;
    brg_fab_pkt a;
    v = '0;
    v[171:152] = sb.nid[0];
    v[151:132] = env.fab.node[node].nid;
    v[131:128] = 4'(count);
    foreach (pairs[i]) v[16*i+:16] = pairs[i];
    a = new();
    a.flits.push_back(with_crc(v));
    a.vc = VC_ACK;
    a.is_ack = 1;
    a.from_side = 2 + node;
    a.from_port = -1;
    a.to_side = 0;
    a.to_port = $urandom_range(M_PORTS - 1);
    a.t_ready = env.cycle + 1;
    env.fab.delay_q.push_back(a);
    // the tracker takes at most eight pairs, in order
    for (int i = 0; i < count && i < 8; i++) begin
      longint k;
      k = sb.id_key(0, pairs[i][15:4], pairs[i][3:0]);
      if (af_live.exists(k)) af_live.delete(k);
      else af_stale++;
    end
  endfunction

  task af_check(brg_pkt q[$], string what);
    bit [31:0] stale;
    env.wait_cycles(400);
    env.read_ok(0, R_STALE_ACK, stale);
    need(int'(stale) == af_stale, $sformatf("%s: STALE_ACK %0d, expected %0d", what, stale,
                                            af_stale));
    foreach (q[i]) begin
      bit live;
      live = af_live.exists(sb.id_key(0, q[i].pkt_id, q[i].gen));
      need(live == (q[i].outcome == OUT_NONE), $sformatf(
           "%s: %s (id %0d gen %0d) outcome %0d, expected %s", what, q[i].describe(), q[i].pkt_id,
           q[i].gen, q[i].outcome, live ? "open" : "acked"));
    end
    $display("ack_forged: %s: STALE_ACK %0d, %0d packets acked", what, stale, sb.acked);
  endtask

  task ack_forged();
    localparam int NODE = 5;
    brg_pkt q[$];
    brg_pkt rest[$];
    brg_pkt victim;
    bit [15:0] pairs[$];
    longint rx0;
    longint rx1;
    longint rx2;
    longint rx3;
    longint tx;
    bit [31:0] data;
    int waited;

    env.bringup();
    env.evt[0].ready_pct = 100;
    env.fab.node[NODE].ack_timer = 0;
    node_hold[NODE] = 1;
    start_node_sweep();
    af_stale = 0;
    sum_port_counter(0, PC_RX_ACK, rx0);
    for (int n = 0; n < 20; n++) q.push_back(send_node(0, n % 2, NODE, n % 8, 0, 64 * (n % 3)));
    waited = 0;
    while (node_held(NODE) < 20 && waited < 20000) begin
      env.wait_cycles(50);
      waited += 50;
    end
    need(node_held(NODE) == 20, $sformatf("%0d of 20 acks held", node_held(NODE)));
    foreach (q[i]) af_live[sb.id_key(0, q[i].pkt_id, q[i].gen)] = 1;
    victim = null;
    foreach (q[i]) if (q[i].pkt_id == 0 && q[i].gen == 0) victim = q[i];
    foreach (q[i]) if (q[i] != victim) rest.push_back(q[i]);
    if (victim == null) victim = rest.pop_back();
    $display("ack_forged: the packet with ID 0 and generation 0 %s", (victim.pkt_id == 0 &&
             victim.gen == 0) ? "is held for the zero count" : "was not sent");

    // eight live pairs under a count of 12
    pairs.delete();
    for (int i = 0; i < 8; i++) pairs.push_back(af_pair(rest[i]));
    af_forge(NODE, 12, pairs);
    af_check(q, "count 12 with eight live pairs");

    // four pairs acked before, then four live ones
    pairs.delete();
    for (int i = 0; i < 4; i++) pairs.push_back(af_pair(rest[i]));
    for (int i = 8; i < 12; i++) pairs.push_back(af_pair(rest[i]));
    af_forge(NODE, 8, pairs);
    af_check(q, "four stale and four live pairs");
    sum_port_counter(0, PC_RX_ACK, rx1);
    need(rx1 - rx0 == 2, $sformatf("RX_ACK of A rose by %0d for two ack flits", rx1 - rx0));

    // a count of zero names nothing, not even ID 0 generation 0
    pairs.delete();
    af_forge(NODE, 0, pairs);
    af_check(q, "count 0");
    sum_port_counter(0, PC_RX_ACK, rx2);
    $display("ack_forged: RX_ACK of A rose by %0d for the flit with count 0", rx2 - rx1);

    // count 15: live pairs, a repeat inside the flit, a wrong generation, an ID never used
    pairs.delete();
    pairs.push_back(af_pair(rest[12]));
    pairs.push_back(af_pair(rest[13]));
    pairs.push_back(af_pair(rest[12]));
    pairs.push_back(af_pair(rest[15], 1));
    pairs.push_back(af_pair(victim));
    pairs.push_back({12'd4095, 4'd0});
    pairs.push_back(af_pair(rest[14]));
    pairs.push_back(af_pair(rest[16]));
    need(!af_live.exists(sb.id_key(0, 12'd4095, 4'd0)), "ID 4095 was handed out");
    af_forge(NODE, 15, pairs);
    af_check(q, "count 15 with a repeat, a wrong generation and an unused ID");
    sum_port_counter(0, PC_RX_ACK, rx3);
    need(rx3 - rx2 == 1, $sformatf("RX_ACK of A rose by %0d for one ack flit", rx3 - rx2));

    // the node's own acks: each pair is live once
    for (int i = 0; i < 20; i++) begin
      foreach (env.fab.delay_q[k]) begin
        ack_t rec;
        longint key;
        if (env.fab.delay_q[k].from_side != 2 + NODE || env.fab.delay_q[k].t_ready != HOLD_CYCLE)
          continue;
        rec = ack_unpack(env.fab.delay_q[k].flits[0][255:0]);
        key = sb.id_key(0, rec.pkt_id[0], rec.gen[0]);
        if (af_live.exists(key)) af_live.delete(key);
        else af_stale++;
        break;
      end
      void'(node_release(NODE, 1));
    end
    node_hold[NODE] = 0;
    af_check(q, "the node's own acks");
    sum_port_counter(0, PC_RX_ACK, rx0);
    need(rx0 - rx3 == 20, $sformatf("RX_ACK of A rose by %0d for 20 ack flits", rx0 - rx3));
    sum_port_counter(0, PC_TX_PKT, tx);
    need(tx == 20, $sformatf("TX_PKT of A is %0d after 20 packets", tx));
    env.read_ok(0, R_ID_STATUS, data);
    need(data == 32'h1000, $sformatf("ID_STATUS %h at rest", data));
    need(af_stale == 24, $sformatf("the stimulus gave %0d stale pairs, 24 planned", af_stale));
    env.drain(20000);
    need(sb.acked == 20, $sformatf("%0d of 20 packets acked", sb.acked));
    finish();
  endtask

  // TIMEOUT of A, value k written between tr_start[k] and tr_end[k]; entry 0 is bring-up
  int tr_value[$];
  longint tr_start[$];
  longint tr_end[$];

  task tr_write(int ticks);
    tr_start.push_back(env.cycle);
    env.write_ok(0, R_TIMEOUT, ticks);
    tr_end.push_back(env.cycle);
    tr_value.push_back(ticks);
  endtask

  // lowest and highest TIMEOUT in effect in [t0, t1], and the end of the last write in it
  function void tr_range(longint t0, longint t1, output int lo, output int hi,
                         output longint changed);
    lo = 1 << 30;
    hi = 0;
    changed = 0;
    foreach (tr_value[k]) begin
      longint from;
      longint last_cycle;
      from  = tr_start[k];
      last_cycle = (k + 1 < tr_value.size()) ? tr_end[k+1] : 64'h7FFF_FFFF_FFFF;
      if (from > t1 || last_cycle < t0) continue;
      if (tr_value[k] < lo) lo = tr_value[k];
      if (tr_value[k] > hi) hi = tr_value[k];
      if (k > 0 && tr_end[k] >= t0 && tr_start[k] <= t1) changed = tr_end[k];
    end
  endfunction

  // ack delays drawn around the current timeout: 40% well inside it, the rest from a tick
  // before it to past the detection bound
  function void tr_sweep();
    foreach (env.fab.delay_q[i]) begin
      brg_fab_pkt a;
      int t;
      a = env.fab.delay_q[i];
      if (!a.is_ack || a.to_side != 0 || a.from_side < 2 || a.from_port < 0) continue;
      a.from_port = -1;
      t = tr_value[tr_value.size()-1] * M_TICK_CYCLES;
      if ($urandom_range(9) < 4) a.t_ready = env.cycle + longint'($urandom_range(1500, 50));
      else a.t_ready = env.cycle + longint'($urandom_range(t + 5200, t - 1024));
      note_pairs(a);
    end
  endfunction

  // unordered packets of A whose acks come back around the timeout, with TIMEOUT changed
  // under traffic, so that acks and timeouts meet on IDs that are reused
  task timeout_race();
    int values[4] = '{3, 2, 4, 3};
    int lo;
    int hi;
    longint changed;
    longint bound;
    longint ready;
    longint key;
    int early;
    int late_acked;
    int race_acked;
    int race_timed;
    int reused;
    int n;
    bit [31:0] data;
    bit [31:0] stale;
    env.timeout_ticks = values[0];
    env.bringup();
    tr_value.push_back(values[0]);
    tr_start.push_back(0);
    tr_end.push_back(0);
    env.evt[0].ready_pct = 100;
    env.inj[0].gap_pct = 0;
    sb.allow_timeout = 1;
    for (int k = 1; k < FAB_NODES; k++) env.fab.node[k].duty = 2944;
    fork
      forever begin
        env.wait_cycles(1);
        tr_sweep();
      end
    join_none

    n = 0;
    for (int phase = 0; phase < 4; phase++) begin
      if (phase > 0) tr_write(values[phase]);
      $display("timeout_race: phase %0d, TIMEOUT %0d from cycle %0d", phase, values[phase],
               env.cycle);
      for (int k = 0; k < 1300; k++) begin
        void'(send_node(0, k % 2, 1 + $urandom_range(FAB_NODES - 2), $urandom_range(7), 0,
                        $urandom_range(128)));
        n++;
        env.wait_cycles($urandom_range(14));
      end
    end
    env.drain(200000);
    env.wait_cycles(500);

    early = 0;
    late_acked = 0;
    race_acked = 0;
    race_timed = 0;
    reused = 0;
    foreach (sb.all[i]) begin
      brg_pkt p;
      p = sb.all[i];
      if (!p.sent) continue;
      if (p.gen != 0) reused++;
      key = sb.id_key(0, p.pkt_id, p.gen);
      ready = pair_ready.exists(key) ? pair_ready[key] : 0;
      if (p.outcome == OUT_TIMEOUT) begin
        tr_range(p.t_accept, p.t_outcome, lo, hi, changed);
        bound = (longint'(hi) + 1) * M_TICK_CYCLES + 4096 + 64;
        need(p.t_outcome - p.t_accept >= longint'(lo) * M_TICK_CYCLES, $sformatf(
             "%s timed out %0d cycles after its first beat, TIMEOUT at least %0d",
             p.describe(), p.t_outcome - p.t_accept, lo));
        need(p.t_outcome - ((p.t_tx > changed) ? p.t_tx : changed) <= bound, $sformatf(
             "%s timed out at cycle %0d, header sent at %0d, TIMEOUT at most %0d, last written at %0d",
             p.describe(), p.t_outcome, p.t_tx, hi, changed));
        if (ready != 0 && ready + 300 < p.t_accept + longint'(lo) * M_TICK_CYCLES) early++;
        if (ready != 0 && ready - p.t_tx <= bound) race_timed++;
        p.expect_timeout = 1;
      end else if (p.outcome == OUT_ACK && ready != 0) begin
        tr_range(p.t_tx, ready, lo, hi, changed);
        bound = (longint'(hi) + 1) * M_TICK_CYCLES + 4096 + 64;
        if (ready - ((p.t_tx > changed) ? p.t_tx : changed) > bound) late_acked++;
        tr_range(p.t_accept, ready, lo, hi, changed);
        if (ready - p.t_accept >= longint'(lo) * M_TICK_CYCLES) race_acked++;
      end
    end
    env.read_ok(0, R_STALE_ACK, stale);
    env.read_ok(0, R_ID_STATUS, data);
    $display(
        "timeout_race: %0d packets, %0d acked, %0d timed out, STALE_ACK %0d, %0d sent on a reused ID",
        n, sb.acked, sb.timeouts, stale, reused);
    $display("timeout_race: %0d acked with the ack ready after the timeout, %0d timed out with it ready before the bound",
             race_acked, race_timed);
    need(early == 0, $sformatf("%0d packets timed out although their acks arrived in time", early));
    need(late_acked == 0, $sformatf(
         "%0d packets acked although their acks came after the detection bound", late_acked));
    need(longint'(stale) == sb.timeouts, $sformatf(
         "STALE_ACK %0d, expected one late ack for each of the %0d timeouts", stale, sb.timeouts));
    need(data == 32'h1000, $sformatf("ID_STATUS %h at rest", data));
    need(sb.acked + sb.timeouts == longint'(n), "not every packet acked or timed out");
    need(sb.timeouts >= 200 && sb.acked >= 2000, "too few timeouts or acks");
    need(race_acked >= 20 && race_timed >= 20, "too few acks and timeouts in the race window");
    need(reused >= 500, "too few packets on reused IDs");
    finish();
  endtask

  // register values of each instance, value k written between its start and end cycles
  typedef struct {
    int value;
    longint start;
    longint done;
  } reg_hist_t;
  reg_hist_t pe_hist[2][$];
  reg_hist_t at_hist[2][$];

  typedef struct {
    int inst;
    bit [11:0] entry;
    longint start;
    longint done;
  } resume_t;
  resume_t cfg_resumes[$];
  bit cfg_run;

  task hist_write(int i, bit [15:0] addr, int value, ref reg_hist_t hist[$]);
    reg_hist_t h;
    h.start = env.cycle;
    env.write_ok(i, addr, value);
    h.done  = env.cycle;
    h.value = value;
    hist.push_back(h);
  endtask

  // values in effect in [t0, t1]: their AND, OR, lowest and highest
  function void hist_range(reg_hist_t hist[$], longint t0, longint t1, output int all_and,
                           output int all_or, output int lo, output int hi);
    all_and = -1;
    all_or = 0;
    lo = 1 << 30;
    hi = 0;
    foreach (hist[k]) begin
      longint last_cycle;
      last_cycle = (k + 1 < hist.size()) ? hist[k+1].done : 64'h7FFF_FFFF_FFFF;
      if (hist[k].start > t1 || last_cycle < t0) continue;
      all_and &= hist[k].value;
      all_or |= hist[k].value;
      if (hist[k].value < lo) lo = hist[k].value;
      if (hist[k].value > hi) hi = hist[k].value;
    end
  endfunction

  function int cfg_len();
    case ($urandom_range(9))
      0, 1, 2, 3, 4, 5: return $urandom_range(256);
      6, 7, 8: return $urandom_range(1024, 257);
      default: return 4096;
    endcase
  endfunction

  // DATA and messages for disabled contexts, ordered only on classes whose VC stays
  function brg_pkt cfg_packet(int src, int stream);
    send_t c;
    int cls;
    cls = $urandom_range(7);
    c = env.cmd_of(1 - src, cls, (cls inside {0, 1, 4, 5}) && $urandom_range(9) < 3, cfg_len());
    c.tag = 32'(sb.serial_next);
    c.rank = 24'($urandom);
    c.ctx = 16'($urandom_range(255));
    if ($urandom_range(9) < 3) c.opcode = OPC_MSG;
    return env.send_cmd(src, stream, c);
  endfunction

  task cfg_gen(int src, int stream);
    while (cfg_run) begin
      if (env.inj[src].queue[stream].size() < 4) void'(cfg_packet(src, stream));
      env.wait_cycles($urandom_range(24));
    end
  endtask

  task cfg_resume_all();
    resume_t r;
    for (int i = 0; i < 2; i++) begin
      foreach (cfg_ordered_cls[c]) begin
        r.inst = i;
        r.entry = flow_hash(sb.nid[1-i], 3'(cfg_ordered_cls[c]));
        r.start = env.cycle;
        env.post_cmd(i, RC_RESUME_FLOW, 0, 24'(sb.nid[1-i]), 32'(cfg_ordered_cls[c]));
        while (env.cmd[i].queue.size() > 0 || env.cmd[i].valid) env.wait_cycles(1);
        r.done = env.cycle;
        cfg_resumes.push_back(r);
      end
    end
  endtask
  int cfg_ordered_cls[4] = '{0, 1, 4, 5};

  // the packets, resumes and PORT_ENABLE writes around a drop, for its failure message
  function void cfg_drop_history(brg_pkt p);
    int shown;
    shown = 0;
    for (int k = sb.all.size() - 1; k >= 0 && shown < 12; k--) begin
      brg_pkt q;
      q = sb.all[k];
      if (q.src != p.src || !q.cmd.ordered || sb.entry_key(q) != sb.entry_key(p) ||
          q.t_accept > p.t_outcome)
        continue;
      $display("  entry packet %s: accepted %0d, sent %0d at %0d on port %0d, outcome %0d code %0d at %0d",
               q.describe(), q.t_accept, q.sent, q.t_tx, q.tx_port, q.outcome, q.drop_code,
               q.t_outcome);
      shown++;
    end
    foreach (cfg_resumes[r])
    if (cfg_resumes[r].inst == p.src && cfg_resumes[r].entry == flow_hash(p.cmd.dst_nid, p.cmd.cls) &&
        cfg_resumes[r].done + 5000 > p.t_outcome && cfg_resumes[r].start < p.t_outcome + 1000)
      $display("  resume of the entry presented %0d, taken by %0d", cfg_resumes[r].start,
               cfg_resumes[r].done);
    foreach (pe_hist[p.src][k])
    if (pe_hist[p.src][k].done + 5000 > p.t_outcome && pe_hist[p.src][k].start < p.t_outcome + 1000)
      $display("  PORT_ENABLE %h written %0d to %0d", pe_hist[p.src][k].value,
               pe_hist[p.src][k].start, pe_hist[p.src][k].done);
  endfunction

  // a pin-down drop needs its pinned port disabled and its flow busy; a frozen drop an
  // earlier pin-down drop of its entry with no resume after it
  function void cfg_check_drops(output int pin_downs, output int frozen);
    int frozen_shown;
    frozen_shown = 0;
    pin_downs = 0;
    frozen = 0;
    foreach (sb.all[i]) begin
      brg_pkt p;
      brg_pkt last;
      bit busy;
      bit legal;
      int all_and;
      int all_or;
      int lo;
      int hi;
      p = sb.all[i];
      if (p.outcome != OUT_DROP || p.bad()) continue;
      if (p.drop_code == ERR_PIN_DOWN_DROP) begin
        pin_downs++;
        last = null;
        busy = 0;
        // ordered packets of an entry are dispatched in first-beat order, so those
        // accepted before the drop and sent were dispatched before it
        foreach (sb.all[k]) begin
          brg_pkt q;
          q = sb.all[k];
          if (q.src != p.src || !q.cmd.ordered || !q.sent || q.t_accept > p.t_accept ||
              (q.t_accept == p.t_accept && q.stream > p.stream) ||
              sb.entry_key(q) != sb.entry_key(p))
            continue;
          if (last == null || q.t_accept > last.t_accept ||
              (q.t_accept == last.t_accept && q.stream > last.stream))
            last = q;
          if (q.outcome == OUT_NONE || q.t_outcome >= p.t_outcome - 64) busy = 1;
        end
        need(last != null && busy, $sformatf(
             "%s dropped PIN_DOWN_DROP at cycle %0d with every earlier packet of its flow acked",
             p.describe(), p.t_outcome));
        if (last == null || !busy) cfg_drop_history(p);
        if (last == null) continue;
        hist_range(pe_hist[p.src], p.t_outcome - 300, p.t_outcome, all_and, all_or, lo, hi);
        need(!all_and[last.tx_port], $sformatf(
             "%s dropped PIN_DOWN_DROP at cycle %0d, its pinned port %0d enabled throughout",
             p.describe(), p.t_outcome, last.tx_port));
        if (all_and[last.tx_port]) cfg_drop_history(p);
      end else if (p.drop_code == ERR_FROZEN_DROP) begin
        frozen++;
        legal = 0;
        foreach (sb.all[k]) begin
          brg_pkt d;
          bit cleared;
          d = sb.all[k];
          if (d.src != p.src || d.outcome != OUT_DROP || d.drop_code != ERR_PIN_DOWN_DROP ||
              d.t_outcome > p.t_outcome + 300 || sb.entry_key(d) != sb.entry_key(p))
            continue;
          cleared = 0;
          foreach (cfg_resumes[r])
          if (cfg_resumes[r].inst == p.src &&
              cfg_resumes[r].entry == flow_hash(p.cmd.dst_nid, p.cmd.cls) &&
              cfg_resumes[r].start > d.t_outcome && cfg_resumes[r].done + 40 < p.t_outcome)
            cleared = 1;
          if (!cleared) legal = 1;
        end
        need(legal, $sformatf("%s dropped FROZEN_DROP at cycle %0d with its flow not frozen",
                              p.describe(), p.t_outcome));
        if (!legal && frozen_shown++ < 2) cfg_drop_history(p);
      end
    end
  endfunction

  // each ack flit: not before ACK_TIMER cycles after its first delivery unless full, and
  // every pair within ACK_TIMER plus 100 cycles of its delivery
  function void cfg_check_ack_timer(output int flits, output int by_timer);
    flits = 0;
    by_timer = 0;
    foreach (sb.ack_log_cycle[k]) begin
      ack_t a;
      int r;
      int src;
      longint first;
      longint cyc;
      int all_and;
      int all_or;
      int lo;
      int hi;
      a = sb.ack_log_rec[k];
      r = sb.ack_log_inst[k];
      cyc = sb.ack_log_cycle[k];
      src = sb.side_of(a.dst_nid);
      if (src < 0 || src > 1) continue;
      flits++;
      first = cyc;
      for (int j = 0; j < int'(a.count) && j < 8; j++) begin
        longint key;
        brg_pkt p;
        key = sb.id_key(src, a.pkt_id[j], a.gen[j]);
        if (!sb.sent_by_id.exists(key)) continue;
        p = sb.sent_by_id[key];
        if (p.t_eject < first) first = p.t_eject;
        hist_range(at_hist[r], p.t_eject, cyc, all_and, all_or, lo, hi);
        need(cyc - p.t_eject <= longint'(hi) + 100, $sformatf(
             "inst %0d acked %s at cycle %0d, %0d cycles after its delivery, ACK_TIMER at most %0d",
             r, p.describe(), cyc, cyc - p.t_eject, hi));
      end
      if (a.count < 8) begin
        hist_range(at_hist[r], first, cyc, all_and, all_or, lo, hi);
        by_timer++;
        need(cyc - first >= longint'(lo), $sformatf(
             "inst %0d sent an ack flit of %0d pairs at cycle %0d, %0d cycles after its first delivery, ACK_TIMER at least %0d",
             r, a.count, cyc, cyc - first, lo));
      end
    end
  endfunction

  // CLASS_VC, ADAPT_WEIGHT, PORT_ENABLE and ACK_TIMER of both instances rewritten while both
  // send to each other, then the interrupt causes of the events taken
  task cfg_traffic();
    int timers[7] = '{0, 1, 4, 16, 64, 200, 700};
    bit [31:0] data;
    bit [31:0] cause;
    int pin_downs;
    int frozen;
    int flits;
    int by_timer;
    int vc_used[2];
    longint tx_ack[2];
    longint rx_ack[2];
    longint logged[2];
    int ev_before[2];
    send_t c;
    bit bad_sent;

    env.bringup();
    sb.keep_ack_log = 1;
    sb.allow_drop = 1;
    for (int i = 0; i < 2; i++) begin
      reg_hist_t h;
      h.value = 32'hF;
      h.start = 0;
      h.done = 0;
      pe_hist[i].push_back(h);
      h.value = 32'h40;
      at_hist[i].push_back(h);
      env.inj[i].gap_pct = 10;
      env.ej[i].mode[0] = 0;
      env.ej[i].mode[1] = 0;
      env.ej[i].ready_pct = 70;
      env.evt[i].ready_pct = 100;
    end
    cfg_run = 1;
    fork
      cfg_gen(0, 0);
      cfg_gen(0, 1);
      cfg_gen(1, 0);
      cfg_gen(1, 1);
    join_none

    for (int phase = 0; phase < 8; phase++) begin
      for (int i = 0; i < 2; i++) begin
        bit [7:0] vc;
        bit [3:0] enable;
        vc = 8'hF0;
        vc[2] = 1'($urandom);
        vc[3] = 1'($urandom);
        vc[6] = 1'($urandom);
        vc[7] = 1'($urandom);
        env.write_ok(i, R_CLASS_VC, 32'(vc));
        env.write_ok(i, R_ADAPT_WEIGHT, $urandom & 32'hFFF);
        enable = ($urandom_range(1) == 0) ? 4'hF : 4'($urandom_range(14, 1));
        hist_write(i, R_PORT_ENABLE, int'(enable), pe_hist[i]);
        hist_write(i, R_ACK_TIMER, timers[$urandom_range(6)], at_hist[i]);
        $display("cfg_traffic: phase %0d inst %0d CLASS_VC %h PORT_ENABLE %h ACK_TIMER %0d", phase,
                 i, vc, enable, at_hist[i][at_hist[i].size()-1].value);
      end
      env.wait_cycles($urandom_range(3000, 2000));
      cfg_resume_all();
    end
    cfg_run = 0;
    for (int i = 0; i < 2; i++) hist_write(i, R_PORT_ENABLE, 32'hF, pe_hist[i]);
    env.wait_cycles(100);
    cfg_resume_all();
    env.drain(200000);
    env.wait_cycles(1000);

    cfg_check_drops(pin_downs, frozen);
    cfg_check_ack_timer(flits, by_timer);
    vc_used = '{0, 0};
    foreach (sb.all[i])
      if (sb.all[i].sent && sb.all[i].cmd.cls inside {2, 3, 6, 7}) vc_used[sb.all[i].tx_vc]++;
    $display(
        "cfg_traffic: %0d packets, %0d PIN_DOWN_DROP and %0d FROZEN_DROP, %0d ack flits (%0d below eight pairs), switched classes %0d on VC 0 and %0d on VC 1",
        sb.all.size(), pin_downs, frozen, flits, by_timer, vc_used[0], vc_used[1]);
    need(vc_used[0] > 50 && vc_used[1] > 50, "the switched classes did not use both VCs");
    need(pin_downs > 0, "no PIN_DOWN_DROP");
    need(by_timer > 50, "too few ack flits sent by the timer");
    foreach (sb.all[i]) begin
      brg_pkt p;
      p = sb.all[i];
      if (p.outcome != OUT_DROP)
        need(p.outcome == OUT_ACK && p.delivered, $sformatf("%s not delivered and acked",
                                                            p.describe()));
    end

    // room in full at rest, and the port counters
    for (int i = 0; i < 2; i++)
      need(env.vif[i].inj_room == '1, $sformatf("inst %0d o_inj_room %h at rest", i,
                                                env.vif[i].inj_room));
    soak_counters();
    logged = '{0, 0};
    foreach (sb.ack_log_inst[k]) logged[sb.ack_log_inst[k]]++;
    for (int i = 0; i < 2; i++) begin
      sum_port_counter(i, PC_TX_ACK, tx_ack[i]);
      sum_port_counter(i, PC_RX_ACK, rx_ack[i]);
    end
    for (int i = 0; i < 2; i++)
      need(tx_ack[i] == logged[i] && rx_ack[i] == logged[1-i], $sformatf(
           "inst %0d TX_ACK %0d RX_ACK %0d, ack flits sent %0d and received %0d", i, tx_ack[i],
           rx_ack[i], logged[i], logged[1-i]));

    // Whether an instance drops a packet PIN_DOWN_DROP depends on the seed, so an instance
    // that has taken no ERROR event sends a packet with a bad opcode.
    bad_sent = 0;
    for (int i = 0; i < 2; i++) begin
      if (sb.ev_count[i][int'(EV_ERROR)] > 0) continue;
      $display("cfg_traffic: inst %0d has taken no ERROR event and sends a bad opcode", i);
      c = env.cmd_of(1 - i, 0, 0, 128, 3'd5);
      void'(env.send_cmd(i, 0, c));
      bad_sent = 1;
    end
    if (bad_sent) begin
      env.drain(10000);
      env.wait_cycles(100);
    end

    // every cause of an event taken, each enable alone, and write one to clear
    for (int i = 0; i < 2; i++) begin
      env.read_ok(i, R_IRQ_CAUSE, cause);
      need(cause == cause_seen(i), $sformatf("inst %0d IRQ_CAUSE %h, events taken give %h", i,
                                             cause, cause_seen(i)));
      need(cause[int'(EV_ACK)] && cause[int'(EV_PORT_UP)] && cause[int'(EV_ERROR)], $sformatf(
           "inst %0d: IRQ_CAUSE %h lacks ACK, PORT_UP or ERROR", i, cause));
      for (int b = 0; b < 16; b++) begin
        if (b == 13 || b == 14) continue;
        env.write_ok(i, R_IRQ_ENABLE, 32'(1) << b);
        env.wait_cycles(3);
        need(env.vif[i].irq == cause[b], $sformatf("inst %0d: o_irq %0d with IRQ_ENABLE bit %0d alone, IRQ_CAUSE %h",
                                                   i, env.vif[i].irq, b, cause));
      end
      env.write_ok(i, R_IRQ_ENABLE, 32'h9FFF);
      for (int b = 0; b < 13; b++) begin
        if (!cause[b]) continue;
        env.write_ok(i, R_IRQ_CAUSE, 32'(1) << b);
        env.read_ok(i, R_IRQ_CAUSE, data);
        cause[b] = 0;
        need(data == cause, $sformatf("inst %0d: IRQ_CAUSE %h after clearing bit %0d, expected %h",
                                      i, data, b, cause));
        env.wait_cycles(3);
        need(env.vif[i].irq == (cause != 0), $sformatf("inst %0d: o_irq %0d with IRQ_CAUSE %h", i,
                                                       env.vif[i].irq, cause));
      end
      env.write_ok(i, R_IRQ_ENABLE, 0);
    end

    // a link of A goes down and up with its event types disabled: no event and no cause
    for (int i = 0; i < 2; i++) ev_before[i] = sb.ev_count[0][int'(EV_PORT_DOWN)+i];
    env.write_ok(0, R_EVENT_ENABLE, 32'h1FFF & ~(32'h3 << EV_PORT_DOWN));
    env.fab.set_link(0, 3, 0, env.cycle);
    env.wait_cycles(300);
    env.fab.set_link(0, 3, 1, env.cycle);
    env.wait_ports(0, 4'hF);
    env.wait_cycles(300);
    env.read_ok(0, R_IRQ_CAUSE, cause);
    need(cause == 0 && sb.ev_count[0][EV_PORT_DOWN] == ev_before[0] &&
         sb.ev_count[0][EV_PORT_UP] == ev_before[1], $sformatf(
         "port events disabled: IRQ_CAUSE %h, %0d PORT_DOWN and %0d PORT_UP taken", cause,
         sb.ev_count[0][EV_PORT_DOWN] - ev_before[0], sb.ev_count[0][EV_PORT_UP] - ev_before[1]));
    env.write_ok(0, R_EVENT_ENABLE, 32'h1FFF);
    env.fab.set_link(0, 3, 0, env.cycle);
    env.wait_cycles(300);
    env.fab.set_link(0, 3, 1, env.cycle);
    env.wait_ports(0, 4'hF);
    env.wait_cycles(300);
    env.read_ok(0, R_IRQ_CAUSE, cause);
    need(cause == ((32'(1) << EV_PORT_DOWN) | (32'(1) << EV_PORT_UP)) &&
         sb.ev_count[0][EV_PORT_DOWN] == ev_before[0] + 1 &&
         sb.ev_count[0][EV_PORT_UP] == ev_before[1] + 1, $sformatf(
         "port events enabled: IRQ_CAUSE %h, %0d PORT_DOWN and %0d PORT_UP taken", cause,
         sb.ev_count[0][EV_PORT_DOWN] - ev_before[0], sb.ev_count[0][EV_PORT_UP] - ev_before[1]));

    // traffic after the flap
    for (int n = 0; n < 40; n++) void'(cfg_packet(n % 2, (n / 2) % 2));
    env.drain(100000);
    finish();
  endtask

  // RESUME_FLOW taken while packets of the frozen flow keep being dropped FROZEN_DROP
  bit rr_on;
  brg_pkt rr_pkts[$];

  task rr_gen(int k, int gap);
    int s;
    s = 0;
    while (rr_on) begin
      rr_pkts.push_back(send_node(0, s, k, 2, 1, $urandom_range(64)));
      s = 1 - s;
      env.wait_cycles($urandom_range(gap, 1));
    end
  endtask

  task resume_race();
    localparam int NODE = 9;
    brg_pkt q;
    brg_pkt d;
    brg_pkt sent_ok[$];
    int pin;
    int late_drops;
    int around;
    int bad_trials;
    longint t_res;
    longint t_en;
    bit refrozen;
    int refreezes;
    env.bringup();
    env.evt[0].ready_pct = 100;
    env.inj[0].gap_pct = 0;
    env.fab.node[NODE].ack_timer = 0;
    sb.allow_drop = 1;
    start_node_sweep();
    around = 0;
    bad_trials = 0;
    refreezes = 0;
    for (int trial = 0; trial < 48; trial++) begin
      int dropped;
      int first_bad;

      // pin the flow with one packet whose ack is held, then freeze it by a pin-down drop
      node_hold[NODE] = 1;
      q = send_node(0, trial % 2, NODE, 2, 1, 0);
      wait_resolved(q, 4000);
      pin = q.tx_port;
      env.write_ok(0, R_PORT_ENABLE, 32'hF & ~(32'(1) << pin));
      env.wait_cycles(40);
      d = send_node(0, 1 - trial % 2, NODE, 2, 1, 0);
      wait_resolved(d, 4000);
      need(d.outcome == OUT_DROP && d.drop_code == ERR_PIN_DOWN_DROP, $sformatf(
           "trial %0d: %s with its pinned port %0d disabled: outcome %0d code %0d", trial,
           d.describe(), pin, d.outcome, d.drop_code));

      // packets every 1 to 4 cycles while the port comes back and the resume is taken
      rr_pkts.delete();
      rr_on = 1;
      fork
        rr_gen(NODE, 1 + trial % 4);
      join_none
      // odd trials take the resume while the pinned port is still disabled
      env.wait_cycles($urandom_range(80, 20));
      if (trial % 2 == 0) begin
        env.write_ok(0, R_PORT_ENABLE, 32'hF);
        t_en = env.cycle;
        env.wait_cycles($urandom_range(40));
      end
      env.post_cmd(0, RC_RESUME_FLOW, 0, 24'(env.fab.node[NODE].nid), 32'd2);
      while (env.cmd[0].queue.size() > 0 || env.cmd[0].valid) env.wait_cycles(1);
      t_res = env.cycle;
      if (trial % 2 == 1) begin
        env.wait_cycles($urandom_range(40));
        env.write_ok(0, R_PORT_ENABLE, 32'hF);
        t_en = env.cycle;
      end
      env.wait_cycles(150);
      rr_on = 0;
      env.wait_cycles(20);
      foreach (rr_pkts[i]) wait_resolved(rr_pkts[i], 4000);

      // a pin-down drop after the resume freezes the flow again; without one, every packet
      // accepted 40 cycles after both the resume and the enable is sent on the pin
      dropped = 0;
      first_bad = -1;
      refrozen = 0;
      foreach (rr_pkts[i])
      if (rr_pkts[i].outcome == OUT_DROP && rr_pkts[i].drop_code == ERR_PIN_DOWN_DROP) refrozen = 1;
      if (refrozen) refreezes++;
      foreach (rr_pkts[i]) begin
        if (rr_pkts[i].outcome == OUT_DROP && rr_pkts[i].t_accept + 20 >= t_res &&
            rr_pkts[i].t_accept <= t_res + 20)
          around++;
        if (refrozen || rr_pkts[i].t_accept <= t_res + 40 || rr_pkts[i].t_accept <= t_en + 40)
          continue;
        if (rr_pkts[i].sent) sent_ok.push_back(rr_pkts[i]);
        else begin
          dropped++;
          if (first_bad < 0) first_bad = i;
        end
      end
      if (dropped > 0) begin
        bad_trials++;
        $display("resume_race: trial %0d, resume taken at cycle %0d, port enabled at %0d: %0d later packets dropped, the first %s code %0d at %0d",
                 trial, t_res, t_en, dropped, rr_pkts[first_bad].describe(),
                 rr_pkts[first_bad].drop_code, rr_pkts[first_bad].t_outcome);
        foreach (rr_pkts[i])
        if (rr_pkts[i].t_accept + 60 >= t_res && rr_pkts[i].t_accept <= t_res + 60)
          $display("  %s accepted %0d: sent %0d at %0d, outcome %0d code %0d at %0d",
                   rr_pkts[i].describe(), rr_pkts[i].t_accept, rr_pkts[i].sent, rr_pkts[i].t_tx,
                   rr_pkts[i].outcome, rr_pkts[i].drop_code, rr_pkts[i].t_outcome);
      end
      need(dropped == 0, $sformatf(
           "trial %0d: %0d packets accepted over 40 cycles after RESUME_FLOW was taken were dropped",
           trial, dropped));

      // a resume with the port enabled and every ack let go, so the next trial pins afresh
      env.post_cmd(0, RC_RESUME_FLOW, 0, 24'(env.fab.node[NODE].nid), 32'd2);
      env.wait_cycles(100);
      node_hold[NODE] = 0;
      void'(node_release(NODE, 1000));
      env.wait_cycles(300);
    end
    env.drain(60000);
    $display("resume_race: %0d trials, %0d with drops after the resume, %0d frozen again by a pin-down drop, %0d drops within 20 cycles of a resume, %0d packets sent after a resume",
             48, bad_trials, refreezes, around, sent_ok.size());
    need(around >= 48, "too few FROZEN_DROPs around the resumes");
    foreach (sent_ok[i])
      need(sent_ok[i].outcome == OUT_ACK, $sformatf("%s not acked", sent_ok[i].describe()));
    finish();
  endtask
