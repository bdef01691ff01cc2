  // dispatch fairness and rate
  localparam int WAIT_BOUND = 2;
  localparam int RATE_PER_MILLE = 996;

  function automatic void full_rate_setup(int cap);
    p_gap = 0;
    p_id = 100;
    p_evt_ready = 100;
    p_drain = 100;
    p_mismatch = 0;
    p_bad = 0;
    room_cap = cap;
    for (int p = 0; p < NP; p++) begin
      for (int v = 0; v < NUM_DATA_VCS; v++) room[p][v] = room_cap;
    end
  endfunction

  // One port is up and one stream keeps it busy with maximum packets, with more
  // queued behind them. The egress takes a flit in every cycle and shows the
  // room of a request VC, 127 flits, so that each packet is decided as its room
  // returns. A packet of the other stream may wait for the packet it finds on
  // the port and one more decided before it, never longer.
  task automatic test_starve_port();
    full_rate_setup(127);
    p_ack = 100;
    for (int phase = 0; phase < 8; phase++) begin
      int busy;
      int port;
      bit busy_ordered;
      bit wait_ordered;
      int wait_cls;
      int ahead;
      packet waiting;
      int first;

      busy = phase % 2;
      port = (phase * 3) % NP;
      busy_ordered = phase[2];
      wait_ordered = phase[1];
      wait_cls = (phase >= 6) ? 5 : 0;
      for (int p = 0; p < NP; p++) port_down[p] = (p != port);
      first = pkts.size();
      for (int i = 0; i < 24; i++) begin
        void'(make_packet(busy, 0, busy_ordered, MAX_PAYLOAD_BYTES, 'h900 + phase));
      end
      repeat (400) step();
      waiting = make_packet(1 - busy, wait_cls, wait_ordered, MAX_PAYLOAD_BYTES, 'h910 + phase);
      run_until_done(40000);

      ahead = 0;
      for (int i = first; i < first + 24; i++) begin
        if (pkts[i].hdr_cycle > waiting.first_cycle && pkts[i].hdr_cycle < waiting.hdr_cycle) begin
          ahead++;
        end
      end
      $display("starve_port: phase %0d, port %0d, %0d packets of stream %0d ahead of it", phase,
               port, ahead, busy);
      if (waiting.seen_egress != 1 || ahead > WAIT_BOUND) begin
        fail($sformatf("packet of stream %0d waited behind %0d packets of stream %0d on port %0d",
                       1 - busy, ahead, busy, port));
      end
    end
    for (int p = 0; p < NP; p++) port_down[p] = 0;
  endtask

  // Both streams at full host rate in one-beat ordered packets, each for one of
  // 32 flows that both streams share, over 16 destinations with two classes
  // each. The fabric acks a packet 5 to 40 cycles after it arrives, which is
  // taken as 8 cycles after its take.
  task automatic test_ordered_flows();
    int flow_nid[32];
    int flow_cls[32];
    int window;

    full_rate_setup(250);
    p_ack = 0;
    ack_delay = 13;
    ack_spread = 35;
    for (int n = 0; n < 16; n++) begin
      int c0;
      c0 = rnd(NUM_CLASSES);
      flow_nid[2*n] = 'h800 + n;
      flow_cls[2*n] = c0;
      flow_nid[2*n+1] = 'h800 + n;
      flow_cls[2*n+1] = (c0 + 1 + rnd(NUM_CLASSES - 1)) % NUM_CLASSES;
    end
    for (int i = 0; i < 3000; i++) begin
      for (int s = 0; s < NS; s++) begin
        int k;
        k = rnd(32);
        void'(make_packet(s, flow_cls[k], 1'b1, 1 + rnd(64), flow_nid[k]));
      end
    end
    window = 3000;
    window_start = cyc + 2000;
    window_end = window_start + longint'(window);
    run_until_done(40000);
    $display("ordered_flows: %0d dispatches in %0d cycles", takes_in_window, window);
    if (takes_in_window * 1000 < window * RATE_PER_MILLE) begin
      fail($sformatf("ordered dispatch rate %0d per %0d cycles", takes_in_window, window));
    end
  endtask

  // Room waits. Flooding heads of two flits take every pair of flits that the
  // egress frees, and a packet of 65 flits on the same VC must still leave. Its
  // head counts ROOM_GRANTS selections of other heads on its VC before it is
  // selected without room, fails and claims the room of its port. From its
  // first beat to the claim, at most two more heads are selected before it
  // shows as a head, and at most four from the select of its ready choice, or
  // from the rewind of a ready ordered one, to its failure in S3, because the
  // choices of one stream are two cycles apart. Once the claim stands no other
  // head starts on the port with its VC. A rewind of the flooding class that a
  // failure forces reselects the same packets, so it adds none.
  localparam int ROOM_BOUND = ROOM_GRANTS + 6;

  // flood one class of one stream with two-flit packets until the long packet
  // leaves, keeping at least 16 queued at the host
  task automatic room_flood(int stream, int cls, bit ordered, packet long_pkt, int limit);
    int n;
    n = 0;
    while (n < limit && (long_pkt == null || long_pkt.seen_egress == 0)) begin
      while (host_q[stream].size() < 16) begin
        void'(make_packet(stream, cls, ordered, 64, 'hA00 + cls));
      end
      step();
      n++;
    end
  endtask

  // packets of other heads that left on the long packet's port between its
  // first beat and its header
  function automatic int room_ahead(packet long_pkt, int first);
    int ahead;
    ahead = 0;
    for (int i = first; i < pkts.size(); i++) begin
      if (pkts[i].stream == long_pkt.stream && pkts[i].cmd.cls == long_pkt.cmd.cls) continue;
      if (pkts[i].seen_egress != 0 && pkts[i].port == long_pkt.port &&
          pkts[i].hdr_cycle > long_pkt.first_cycle && pkts[i].hdr_cycle < long_pkt.hdr_cycle) begin
        ahead++;
      end
    end
    return ahead;
  endfunction

  function automatic void room_setup(int ports, int drain);
    full_rate_setup(127);
    p_drain = drain;
    p_ack = 100;
    for (int p = 0; p < NP; p++) port_down[p] = (p >= ports);
  endfunction

  function automatic void room_check(string name, packet long_pkt, int first);
    int ahead;
    ahead = room_ahead(long_pkt, first);
    $display("%s: long packet of stream %0d class %0d waited %0d cycles behind %0d packets on port %0d",
             name, long_pkt.stream, long_pkt.cmd.cls, int'(long_pkt.hdr_cycle - long_pkt.first_cycle),
             ahead, long_pkt.port);
    if (long_pkt.seen_egress != 1 || ahead > ROOM_BOUND) begin
      fail($sformatf("%s: long packet of stream %0d sent %0d times after %0d packets on port %0d",
                     name, long_pkt.stream, long_pkt.seen_egress, ahead, long_pkt.port));
    end
  endfunction

  // One port up and drained in 68 of 100 cycles, or four ports drained in 5 of
  // 100, each stream in turn flooding unordered class 0 while the other offers
  // one unordered 65-flit packet of class 0.
  task automatic test_room_starve();
    for (int phase = 0; phase < 4; phase++) begin
      int busy;
      int first;
      packet long_pkt;

      busy = phase % 2;
      if (phase < 2) room_setup(1, 68);
      else room_setup(NP, 5);
      first = pkts.size();
      room_flood(busy, 0, 1'b0, null, 1000);
      long_pkt = make_packet(1 - busy, 0, 1'b0, MAX_PAYLOAD_BYTES, 'hA80 + phase);
      room_flood(busy, 0, 1'b0, long_pkt, 20000);
      run_until_done(40000);
      room_check($sformatf("room_starve phase %0d", phase), long_pkt, first);
    end
    for (int p = 0; p < NP; p++) port_down[p] = 0;
  endtask

  // The long packet is ordered and pinned to the only port by a short packet of
  // its flow that is not acked during the phase; the flood is unordered or
  // ordered on class 1, which shares the request VC.
  task automatic test_room_ordered();
    ack_delay = 100000;
    for (int phase = 0; phase < 4; phase++) begin
      int busy;
      int first;
      int flood_cls;
      packet pin_pkt;
      packet long_pkt;

      busy = phase % 2;
      flood_cls = phase[1] ? 1 : 0;
      room_setup(1, 68);
      first = pkts.size();
      room_flood(busy, flood_cls, phase[1], null, 1000);
      pin_pkt = make_packet(1 - busy, 0, 1'b1, 64, 'hB80 + phase);
      long_pkt = make_packet(1 - busy, 0, 1'b1, MAX_PAYLOAD_BYTES, 'hB80 + phase);
      room_flood(busy, flood_cls, phase[1], long_pkt, 20000);
      run_until_done(40000);
      if (pin_pkt.seen_egress != 1 || pin_pkt.port != long_pkt.port) begin
        fail($sformatf("room_ordered: pinning packet on port %0d, long packet on %0d",
                       pin_pkt.port, long_pkt.port));
      end
      room_check($sformatf("room_ordered phase %0d", phase), long_pkt, first);
    end
    for (int p = 0; p < NP; p++) port_down[p] = 0;
  endtask

  // One stream floods class 7 and offers one 65-flit packet of class 6, both
  // on the response VC, whose pool leaves the flood its room bit while the long
  // packet holds its space. The host stops the flood until the long packet is
  // accepted, and then floods again.
  task automatic test_room_class();
    for (int phase = 0; phase < 2; phase++) begin
      int busy;
      int first;
      int n;
      packet long_pkt;

      busy = phase;
      room_setup(1, 68);
      first = pkts.size();
      room_flood(busy, 7, 1'b0, null, 1000);
      long_pkt = make_packet(busy, 6, 1'b0, MAX_PAYLOAD_BYTES, 'hC80 + phase);
      n = 0;
      while (long_pkt.first_cycle == 0 && n < 5000) begin
        step();
        n++;
      end
      if (long_pkt.first_cycle == 0) fail("room_class: long packet not accepted");
      room_flood(busy, 7, 1'b0, long_pkt, 20000);
      run_until_done(40000);
      room_check($sformatf("room_class phase %0d", phase), long_pkt, first);
    end
    for (int p = 0; p < NP; p++) port_down[p] = 0;
  endtask

  // Room waits in a shared egress buffer, one port drained in 68 of 100 cycles.
  // A 65-flit request of class 3 waits while one stream floods two-flit
  // requests of class 0 and responses of class 7, or responses alone.
  // Responses beyond the reserve take the request room, so while the request
  // claim stands a response starts on the port only within the unused part of
  // the reserve. The request must leave behind at most ROOM_BOUND packets of
  // other heads, counted on both VCs before its claim. During the claim the
  // responses that start hold at most the reserve and the response flits that
  // the egress sent in the meantime.
  task automatic test_room_response();
    shared_egress = 1;
    for (int p = 0; p < NP; p++) occ[p] = '{default: 0};
    for (int phase = 0; phase < 3; phase++) begin
      int busy;
      int first;
      int n;
      int req_ahead;
      int rsp_ahead;
      int rsp_sent;
      int rsp_bound;
      packet long_pkt;

      busy = (phase == 1) ? 0 : 1;
      room_setup(1, 68);
      first = pkts.size();
      n = 0;
      long_pkt = null;
      while (n < 21000 && (long_pkt == null || long_pkt.seen_egress == 0)) begin
        int queued_req;
        int queued_rsp;
        queued_req = 0;
        queued_rsp = 0;
        foreach (host_q[busy][i]) begin
          if (int'(pkts[host_q[busy][i]].cmd.cls) == 0) queued_req++;
          if (int'(pkts[host_q[busy][i]].cmd.cls) == 7) queued_rsp++;
        end
        if (phase != 2) begin
          for (int i = queued_req; i < 16; i++) void'(make_packet(busy, 0, 1'b0, 64, 'hE00));
        end
        for (int i = queued_rsp; i < 16; i++) void'(make_packet(busy, 7, 1'b0, 64, 'hE07));
        if (n == 1000) long_pkt = make_packet(1 - busy, 3, 1'b0, MAX_PAYLOAD_BYTES, 'hE83 + phase);
        step();
        n++;
      end
      run_until_done(40000);

      req_ahead = 0;
      rsp_ahead = 0;
      for (int i = first; i < pkts.size(); i++) begin
        if (pkts[i].num == long_pkt.num) continue;
        if (pkts[i].seen_egress != 0 && pkts[i].port == long_pkt.port &&
            pkts[i].hdr_cycle > long_pkt.first_cycle && pkts[i].hdr_cycle < long_pkt.hdr_cycle) begin
          if (class_map[pkts[i].cmd.cls]) rsp_ahead++;
          else req_ahead++;
        end
      end
      rsp_sent = 0;
      foreach (rsp_drain_cyc[long_pkt.port][i]) begin
        if (rsp_drain_cyc[long_pkt.port][i] > long_pkt.first_cycle &&
            rsp_drain_cyc[long_pkt.port][i] < long_pkt.hdr_cycle) begin
          rsp_sent++;
        end
      end
      rsp_bound = ROOM_BOUND + (EGRESS_RSP_RESERVE + rsp_sent) / 2;
      $display("room_response phase %0d: long packet of stream %0d waited %0d cycles behind %0d requests and %0d responses (bounds %0d requests, %0d in all)",
               phase, long_pkt.stream, int'(long_pkt.hdr_cycle - long_pkt.first_cycle), req_ahead,
               rsp_ahead, ROOM_BOUND, rsp_bound);
      if (long_pkt.seen_egress != 1) begin
        fail($sformatf("room_response phase %0d: long packet sent %0d times", phase,
                       long_pkt.seen_egress));
      end else if (req_ahead > ROOM_BOUND || req_ahead + rsp_ahead > rsp_bound) begin
        fail($sformatf("room_response phase %0d: long packet behind %0d requests and %0d responses",
                       phase, req_ahead, rsp_ahead));
      end
    end
    shared_egress = 0;
    for (int p = 0; p < NP; p++) port_down[p] = 0;
  endtask

  // One port is up and both streams send packets of one and two flits on all
  // classes, a quarter of them ordered, so that unordered choices of one
  // stream keep meeting the other stream's port claim. Every packet must leave
  // within the phase, and the headers must leave the port in the order of the
  // takes.
  task automatic test_one_port_shared();
    full_rate_setup(250);
    p_ack = 100;
    ack_delay = 6;
    for (int phase = 0; phase < NP; phase++) begin
      int mismatch;
      for (int p = 0; p < NP; p++) begin
        port_down[p] = (p != phase);
        take_seq[p].delete();
        hdr_seq[p].delete();
      end
      for (int i = 0; i < 300; i++) begin
        for (int s = 0; s < NS; s++) begin
          void'(make_packet(s, rnd(NUM_CLASSES), rnd(4) == 0, 64 * rnd(2), 'h600 + rnd(4)));
        end
      end
      run_until_done(40000);
      mismatch = 0;
      if (take_seq[phase].size() != hdr_seq[phase].size()) begin
        fail($sformatf("one_port_shared: port %0d took %0d packets and sent %0d headers", phase,
                       take_seq[phase].size(), hdr_seq[phase].size()));
      end else begin
        foreach (take_seq[phase][i]) begin
          if (take_seq[phase][i] != hdr_seq[phase][i]) mismatch++;
        end
      end
      $display("one_port_shared: port %0d, %0d packets", phase, hdr_seq[phase].size());
      if (mismatch != 0) begin
        fail($sformatf("one_port_shared: %0d headers on port %0d out of take order", mismatch,
                       phase));
      end
    end
    for (int p = 0; p < NP; p++) port_down[p] = 0;
  endtask

  // port write merges, cycles in which both engines wrote a port and the most
  // flits held back
  int merge_both[NP];
  int merge_held_max[NP];

  for (genvar p = 0; p < NP; p++) begin : g_merge_probe
    always @(posedge clk) begin
      if (rst_n) begin
        if (u_dut.g_port[p].u_merge.both) merge_both[p]++;
        if (int'(u_dut.g_port[p].u_merge.o_count) > merge_held_max[p]) begin
          merge_held_max[p] = int'(u_dut.g_port[p].u_merge.o_count);
        end
      end
    end
  end

  // One port is up and both streams write it with packets of one and two
  // flits, a quarter of them ordered, so that an idle engine often reads its
  // header beside the other engine's last flit. The headers must leave the port
  // in the order of the takes, and the packets whole, which the egress monitor
  // checks. Each stream has four classes of its own.
  task automatic test_merge_port();
    string name;
    name = "merge_port";
    full_rate_setup(250);
    p_ack = 100;
    ack_delay = 6;
    for (int phase = 0; phase < NP; phase++) begin
      int both_before;
      int mismatch;
      for (int p = 0; p < NP; p++) begin
        port_down[p] = (p != phase);
        take_seq[p].delete();
        hdr_seq[p].delete();
      end
      both_before = merge_both[phase];
      for (int i = 0; i < 300; i++) begin
        for (int s = 0; s < NS; s++) begin
          int cls;
          cls = s * (NUM_CLASSES / NS) + rnd(NUM_CLASSES / NS);
          void'(make_packet(s, cls, rnd(4) == 0, 64 * rnd(2), 'h600 + rnd(4)));
        end
      end
      run_until_done(40000);
      mismatch = 0;
      if (take_seq[phase].size() != hdr_seq[phase].size()) begin
        fail($sformatf("%s: port %0d took %0d packets and sent %0d headers", name, phase,
                       take_seq[phase].size(), hdr_seq[phase].size()));
      end else begin
        foreach (take_seq[phase][i]) begin
          if (take_seq[phase][i] != hdr_seq[phase][i]) mismatch++;
        end
      end
      $display("%s: port %0d, %0d packets, %0d cycles with both engines, %0d held at most", name,
               phase, hdr_seq[phase].size(), merge_both[phase] - both_before,
               merge_held_max[phase]);
      if (mismatch != 0) begin
        fail($sformatf("%s: %0d headers on port %0d out of take order", name, mismatch, phase));
      end
      if (merge_both[phase] == both_before) begin
        fail($sformatf("%s: both engines never wrote port %0d in one cycle", name, phase));
      end
    end
    for (int p = 0; p < NP; p++) port_down[p] = 0;
  endtask
