  // ejection, egress and port choice tests

  // complete packets wait at B with both streams held, then drain under tready patterns
  task eject_tready();
    bit [15:0] patterns[6] = '{16'h5555, 16'h00FF, 16'h1111, 16'hB5C3, 16'h7FFF, 16'h8001};
    brg_rate_monitor mon;
    int ports[$];
    int expect_packets;
    int pick[M_STREAMS];
    env.bringup();
    mon = new(env.vif[1], sb, 1, name);
    fork
      mon.run();
    join_none
    rate_setup(1, 16'd80, 96);
    for (int round = 0; round < 2; round++) begin
      env.ej[1].mode = '{1, 1};
      env.wait_cycles(800);
      ports = '{0, 1, 2, 3};
      rate_load(0, ports, 150, 1, 40);
      expect_packets = 0;
      for (int i = 0; i < sb.all.size(); i++) if (sb.all[i].src == 0) expect_packets++;
      rate_settle(mon, 1, expect_packets);
      pick[0] = $urandom_range(5);
      do pick[1] = $urandom_range(5); while (pick[1] == pick[0]);
      $display("%s: round %0d, %0d packets held at B, tready patterns %h and %h", name, round,
               mon.complete, patterns[pick[0]], patterns[pick[1]]);
      mon.arm();
      for (int s = 0; s < M_STREAMS; s++) env.ej[1].pattern[s] = patterns[pick[s]];
      env.ej[1].mode = '{3, 3};
      env.drain(80000);
      rate_judge(mon);
    end
    finish();
  endtask

  function void set_hints(int s, int hints[M_PORTS]);
    for (int p = 0; p < M_PORTS; p++) env.fab.link[s][p].hint = 8'(hints[p]);
  endfunction

  // unordered packets of A to B, one every gap cycles, short enough that no port fills
  task paced_batch(int count, int gap, int max_len, output brg_pkt batch[$]);
    batch.delete();
    for (int n = 0; n < count; n++) begin
      batch.push_back(env.send(0, n % 2, 1, $urandom_range(7), 0, $urandom_range(max_len)));
      env.wait_cycles(gap);
    end
  endtask

  task wait_sent(brg_pkt batch[$], int limit);
    int n;
    bit all_sent;
    n = 0;
    do begin
      all_sent = 1;
      foreach (batch[i]) if (!batch[i].sent) all_sent = 0;
      if (!all_sent) env.wait_cycles(20);
      n += 20;
    end while (!all_sent && n < limit);
  endtask

  function void count_ports(brg_pkt batch[$], output int used[M_PORTS], output int unsent);
    used = '{default: 0};
    unsent = 0;
    foreach (batch[i]) begin
      if (batch[i].sent) used[batch[i].tx_port]++;
      else unsent++;
    end
  endfunction

  function string ports_text(int used[M_PORTS]);
    return $sformatf("%0d %0d %0d %0d", used[0], used[1], used[2], used[3]);
  endfunction

  // each term of the port cost decides the choice once its weight makes it dominate
  task adapt_cost();
    brg_pkt batch[$];
    brg_pkt big;
    int used[M_PORTS];
    int unsent;
    int hints[M_PORTS];
    env.bringup();

    // hint term: 255 << 15 outweighs any depth and deficit, so the hinted port is never taken
    env.write_ok(0, R_ADAPT_WEIGHT, 32'hF00);
    for (int h = 0; h < M_PORTS; h++) begin
      hints = '{default: 0};
      hints[h] = 255;
      set_hints(0, hints);
      env.wait_cycles(200);
      paced_batch(24, 40, 1024, batch);
      wait_sent(batch, 5000);
      count_ports(batch, used, unsent);
      $display("adapt_cost: hint 255 on port %0d, packets per port %s", h, ports_text(used));
      need(unsent == 0, $sformatf("hint on port %0d: %0d packets not sent", h, unsent));
      need(used[h] == 0, $sformatf("hint on port %0d: the port took %0d packets", h, used[h]));
      for (int p = 0; p < M_PORTS; p++)
      if (p != h)
        need(used[p] > 0, $sformatf("hint on port %0d: equal port %0d took no packet", h, p));
    end

    // two enabled ports with hints 10 and 200: the lower hint takes every packet
    env.write_ok(0, R_PORT_ENABLE, 32'h3);
    for (int low = 0; low < 2; low++) begin
      hints = '{default: 0};
      hints[low] = 10;
      hints[1-low] = 200;
      set_hints(0, hints);
      env.wait_cycles(200);
      paced_batch(12, 40, 1024, batch);
      wait_sent(batch, 5000);
      count_ports(batch, used, unsent);
      $display("adapt_cost: hints %0d and %0d on ports 0 and 1, packets per port %s", hints[0],
               hints[1], ports_text(used));
      need(unsent == 0 && used[low] == 12,
           $sformatf("hint 10 on port %0d: packets per port %s, %0d unsent", low, ports_text(used),
                     unsent));
    end
    hints = '{default: 0};
    set_hints(0, hints);

    // depth term: a held port with 2 KiB queued loses to an idle one under WQ 8
    env.write_ok(0, R_ADAPT_WEIGHT, 32'h008);
    env.write_ok(0, R_PORT_ENABLE, 32'h1);
    env.fab.link[0][0].tx_hold = 1;
    env.wait_cycles(200);
    big = env.send(0, 0, 1, 0, 0, 2048);
    env.wait_cycles(200);
    env.write_ok(0, R_PORT_ENABLE, 32'h3);
    env.wait_cycles(50);
    paced_batch(12, 80, 1024, batch);
    wait_sent(batch, 5000);
    need(!big.sent, "the packet behind the held port left before the release");
    env.fab.link[0][0].tx_hold = 0;
    batch.push_back(big);
    wait_sent(batch, 5000);
    void'(batch.pop_back());
    count_ports(batch, used, unsent);
    $display("adapt_cost: port 0 held with 33 flits, packets per port %s, held packet on port %0d",
             ports_text(used), big.tx_port);
    need(big.sent && big.tx_port == 0, "the packet queued on the held port did not leave on it");
    need(unsent == 0 && used[1] == 12, $sformatf(
         "port 0 held with 33 flits: packets per port %s, %0d unsent", ports_text(used), unsent));

    env.write_ok(0, R_ADAPT_WEIGHT, 32'h201);
    env.write_ok(0, R_PORT_ENABLE, 32'hF);
    env.drain(60000);
    need(sb.delivered == longint'(sb.all.size()) && sb.acked == longint'(sb.all.size()),
         "not every packet delivered and acked");
    finish();
  endtask

  task read_port_counter(int i, int p, bit [15:0] offset, output int value);
    bit [31:0] data;
    env.read_ok(i, port_reg(p, int'(offset)), data);
    value = int'(data);
  endtask

  // packets and ack records queued behind a port are discarded when its link drops
  task egress_down_queued();
    int held;
    int open_port;
    brg_pkt queued[$];
    brg_pkt from_b[$];
    brg_pkt cut[$];
    brg_pkt fresh[$];
    int discard_before[M_PORTS];
    int discard_after[M_PORTS];
    int tx_before;
    int tx_after;
    int timed_out;
    int acked;
    int ok;
    bit seen;
    held = 1;
    open_port = 2;
    env.timeout_ticks = 4;
    env.bringup();
    sb.allow_timeout = 1;
    sb.allow_loss = 1;
    env.fab.avoid_down = 1;
    for (int p = 0; p < M_PORTS; p++) read_port_counter(0, p, PC_DISCARD, discard_before[p]);
    read_port_counter(0, held, PC_TX_PKT, tx_before);

    // A has one port, which the fabric does not take flits from; B's packets make ack records
    env.write_ok(0, R_PORT_ENABLE, 32'(1 << held));
    env.fab.link[0][held].tx_hold = 1;
    env.wait_cycles(100);
    for (int n = 0; n < 16; n++) from_b.push_back(env.send(1, n % 2, 0, $urandom_range(7), 0, 0));
    for (int n = 0; n < 8; n++)
    queued.push_back(env.send(0, n % 2, 1, n < 6 ? n % 4 : 4 + n % 4, 0, 1024));
    env.wait_cycles(1500);
    foreach (queued[i]) need(!queued[i].sent, "a packet left the held port");
    foreach (from_b[i]) need(from_b[i].delivered, "a packet of B was not delivered at A");
    foreach (from_b[i]) need(from_b[i].outcome == OUT_NONE, "a packet of B was acked by a held port");

    env.fab.set_link(0, held, 0, env.cycle);
    $display("egress_down_queued: A port %0d down at cycle %0d with 8 packets queued", held,
             env.cycle);
    env.wait_cycles(100);
    env.fab.link[0][held].tx_hold = 0;

    // a 4 KiB request on the only enabled port, sent at a tenth of the line rate, loses its
    // link after 20 flits, when the two requests behind it on the stream are queued too
    env.write_ok(0, R_PORT_ENABLE, 32'(1 << open_port));
    env.fab.link[0][open_port].duty = 294;
    env.wait_cycles(50);
    cut.push_back(env.send(0, 0, 1, 0, 0, 4096));
    cut.push_back(env.send(0, 0, 1, 1, 0, 512));
    cut.push_back(env.send(0, 0, 1, 2, 0, 512));
    seen = 0;
    for (int n = 0; n < 3000 && !seen; n++) begin
      env.wait_cycles(1);
      if (env.fab.link[0][open_port].open[0] != null &&
          env.fab.link[0][open_port].open[0].flits.size() >= 20)
        seen = 1;
    end
    need(seen, "the 4 KiB request was never seen in mid-packet");
    need(cut[1].complete && cut[2].complete, "the requests behind the 4 KiB one were not accepted");
    env.fab.set_link(0, open_port, 0, env.cycle);
    env.fab.link[0][open_port].duty = 2000;
    cut[0].expect_timeout = 1;
    $display("egress_down_queued: A port %0d down at cycle %0d in mid-packet", open_port, env.cycle);

    // every discarded packet and every pair of a lost ack record times out
    env.write_ok(0, R_PORT_ENABLE, 32'hF);
    env.wait_cycles(5 * 1024 + 4096 + 1000);
    timed_out = 0;
    foreach (queued[i]) if (queued[i].outcome == OUT_TIMEOUT && queued[i].discarded) timed_out++;
    need(timed_out == 8, $sformatf("%0d of 8 queued packets timed out as discarded", timed_out));
    need(cut[0].outcome == OUT_TIMEOUT && !cut[0].delivered,
         "the packet cut by the link down was delivered or not timed out");
    for (int i = 1; i < 3; i++)
    need(cut[i].outcome == OUT_TIMEOUT && cut[i].discarded && !cut[i].sent,
         "a packet queued behind the cut one was sent or not timed out");
    timed_out = 0;
    acked = 0;
    foreach (from_b[i]) begin
      if (from_b[i].outcome == OUT_TIMEOUT) timed_out++;
      if (from_b[i].outcome == OUT_ACK) acked++;
    end
    $display("egress_down_queued: of 16 packets of B, %0d acked and %0d timed out", acked,
             timed_out);
    need(timed_out > 0, "no ack record of the dropped port was lost");
    need(timed_out + acked == 16, "a packet of B neither acked nor timed out");

    for (int p = 0; p < M_PORTS; p++) read_port_counter(0, p, PC_DISCARD, discard_after[p]);
    read_port_counter(0, held, PC_TX_PKT, tx_after);
    $display("egress_down_queued: DISCARD of A %0d %0d %0d %0d", discard_after[0] - discard_before[0],
             discard_after[1] - discard_before[1], discard_after[2] - discard_before[2],
             discard_after[3] - discard_before[3]);
    for (int p = 0; p < M_PORTS; p++)
    need(discard_after[p] - discard_before[p] == (p == held ? 8 : p == open_port ? 3 : 0), $sformatf(
         "port %0d DISCARD rose by %0d", p, discard_after[p] - discard_before[p]));
    need(tx_after == tx_before, $sformatf("port %0d TX_PKT rose by %0d with nothing sent", held,
                                          tx_after - tx_before));

    // both links come back through INIT and carry traffic again
    env.fab.set_link(0, held, 1, env.cycle);
    env.fab.set_link(0, open_port, 1, env.cycle);
    env.wait_ports(0, 4'hF);
    env.fab.avoid_down = 0;
    for (int n = 0; n < 120; n++) begin
      fresh.push_back(env.send(n % 2, (n / 2) % 2, 1 - n % 2, $urandom_range(7), 0, random_len()));
      if (n % 20 == 19) env.wait_cycles(200);
    end
    env.drain(100000);
    ok = 0;
    foreach (fresh[i]) if (fresh[i].delivered && fresh[i].outcome == OUT_ACK) ok++;
    need(ok == 120, $sformatf("%0d of 120 packets after link-up delivered and acked", ok));
    for (int p = 0; p < M_PORTS; p++) begin
      int used;
      used = 0;
      foreach (fresh[i]) if (fresh[i].src == 0 && fresh[i].sent && fresh[i].tx_port == p) used++;
      need(used > 0, $sformatf("port %0d of A carried no packet after link-up", p));
    end
    finish();
  endtask

  // ack records take only ports whose record queue has room, and are never lost
  task ack_room();
    brg_pkt batch[$];
    int tx_ack_held[M_PORTS];
    int tx_ack_after[M_PORTS];
    int port3_before;
    int port3_after;
    int pairs_open;
    int acked_in_hold;
    longint t_end;
    longint interleaved_before;
    longint interleaved;
    longint ack_flits_before;
    longint ack_flits;
    env.bringup();

    // B's ports 0 to 2 are held, so their ack record queues fill and port 3 takes the rest.
    // Data toward B is kept on port 3, because a held port also holds its credit returns.
    env.fab.force_port[1] = 3;
    read_port_counter(1, 3, PC_TX_ACK, port3_before);
    for (int p = 0; p < 3; p++) env.fab.link[1][p].tx_hold = 1;
    env.wait_cycles(50);
    for (int n = 0; n < 600; n++) begin
      void'(env.send(0, n % 2, 1, $urandom_range(7), 0, $urandom_range(64)));
      if (n % 4 == 3) env.wait_cycles(25);
    end
    env.wait_cycles(1500);
    t_end = env.cycle;
    read_port_counter(1, 3, PC_TX_ACK, port3_after);
    pairs_open = 0;
    acked_in_hold = 0;
    foreach (sb.all[i]) begin
      if (sb.all[i].delivered && sb.all[i].t_eject < t_end - 1000 && sb.all[i].outcome == OUT_NONE)
        pairs_open++;
      if (sb.all[i].outcome == OUT_ACK) acked_in_hold++;
    end
    $display("ack_room: %0d packets acked during the hold, %0d delivered and not acked, %0d ack flits on port 3",
             acked_in_hold, pairs_open, port3_after - port3_before);
    need(port3_after > port3_before, "no ack flit left on the free port during the hold");
    need(pairs_open <= 3 * 12 * 8, $sformatf(
         "%0d delivered packets unacked, more than 12 ack flits of 8 pairs per held port",
         pairs_open));

    // the held ports are taken out of the choice and let go: at most 8 records and 4 flits each
    env.write_ok(1, R_PORT_ENABLE, 32'h8);
    env.wait_cycles(50);
    for (int p = 0; p < 3; p++) read_port_counter(1, p, PC_TX_ACK, tx_ack_held[p]);
    for (int p = 0; p < 3; p++) env.fab.link[1][p].tx_hold = 0;
    env.wait_cycles(400);
    for (int p = 0; p < 3; p++) begin
      read_port_counter(1, p, PC_TX_ACK, tx_ack_after[p]);
      $display("ack_room: B port %0d sent %0d ack flits after its release", p,
               tx_ack_after[p] - tx_ack_held[p]);
      need(tx_ack_after[p] - tx_ack_held[p] <= 12, $sformatf(
           "B port %0d held %0d ack flits, above 8 records and 4 output entries", p,
           tx_ack_after[p] - tx_ack_held[p]));
    end
    env.write_ok(1, R_PORT_ENABLE, 32'hF);
    env.drain(60000);
    need(sb.acked == longint'(sb.all.size()), "not every packet acked after the hold");
    env.fab.force_port[1] = -1;

    // every port of B held: records wait for room and none is lost
    for (int p = 0; p < M_PORTS; p++) env.fab.link[1][p].tx_hold = 1;
    paced_batch(100, 20, 256, batch);
    env.wait_cycles(3000);
    for (int p = 0; p < M_PORTS; p++) env.fab.link[1][p].tx_hold = 0;
    env.drain(60000);
    need(sb.acked == longint'(sb.all.size()), "not every packet acked after every port was held");

    // B has one port, backlogged with 4 KiB requests, while A's packets arrive: ack flits go
    // ahead of data, so they arrive inside an open request rather than at packet boundaries
    env.write_ok(1, R_PORT_ENABLE, 32'h1);
    env.wait_cycles(50);
    ack_flits_before = env.fab.link[1][0].acks_from_dut;
    interleaved_before = env.fab.link[1][0].acks_inside_packet;
    for (int n = 0; n < 48; n++) void'(env.send(1, n % 2, 0, $urandom_range(3), 0, 4096));
    env.wait_cycles(200);
    for (int n = 0; n < 200; n++) begin
      void'(env.send(0, n % 2, 1, $urandom_range(7), 0, $urandom_range(64)));
      env.wait_cycles(6);
    end
    env.wait_cycles(300);
    ack_flits = env.fab.link[1][0].acks_from_dut - ack_flits_before;
    interleaved = env.fab.link[1][0].acks_inside_packet - interleaved_before;
    $display("ack_room: %0d of %0d ack flits of B port 0 inside an open request", interleaved,
             ack_flits);
    need(ack_flits > 0 && 2 * interleaved >= ack_flits, $sformatf(
         "%0d of %0d ack flits of B port 0 inside an open request", interleaved, ack_flits));
    env.write_ok(1, R_PORT_ENABLE, 32'hF);
    env.drain(60000);
    need(sb.delivered == longint'(sb.all.size()) && sb.acked == longint'(sb.all.size()),
         "not every packet delivered and acked");
    finish();
  endtask
