  // ejection drain of one-beat packets from many remote nodes

  localparam longint DRAIN_LATENCY = 10;

  bit [19:0] drain_nids[$];
  int drain_stream[longint];
  bit [255:0] drain_fields[longint];
  longint drain_arrived[longint];
  int drain_delivered[longint];
  int drain_acked[longint];
  longint drain_arrivals[M_STREAMS][$];
  int drain_taken[M_STREAMS];
  longint drain_idle[M_STREAMS];
  longint drain_beats[M_STREAMS];
  longint drain_ready[M_STREAMS];
  longint drain_last[M_STREAMS];
  int drain_stray;
  int drain_early;
  int drain_bad_beat;
  int drain_early_acks;
  int drain_ack_flits;
  bit drain_released;

  function longint drain_key(bit [19:0] nid, bit [11:0] pkt_id, bit [3:0] gen);
    return (longint'(nid) << 16) | (longint'(pkt_id) << 4) | longint'(gen);
  endfunction

  // host stream of a packet: parity of {src_nid, cls}
  function int drain_stream_of(bit [19:0] nid, bit [2:0] cls);
    return int'(^{nid, cls});
  endfunction

  function bit drain_sender(bit [19:0] nid);
    foreach (drain_nids[k]) if (drain_nids[k] == nid) return 1;
    return 0;
  endfunction

  // the fabric's sixteen nodes, then node IDs no instance or node holds
  function void drain_pick_nids(int senders);
    bit [19:0] nid;
    drain_nids.delete();
    for (int k = 0; k < senders && k < FAB_NODES; k++) drain_nids.push_back(env.fab.node[k].nid);
    nid = 20'h04000;
    while (drain_nids.size() < senders) begin
      nid += 20'h0A7;
      if (env.fab.side_of(nid) < 0 && !drain_sender(nid)) drain_nids.push_back(nid);
    end
  endfunction

  function void drain_forge(int p, int sender, bit [11:0] pkt_id, bit [3:0] gen);
    hdr_t h;
    brg_fab_pkt f;
    longint key;
    h.dst_nid = sb.nid[1];
    h.src_nid = drain_nids[sender];
    h.cls = 3'($urandom_range(7));
    h.ordered = 0;
    h.opcode = OPC_DATA;
    h.ctx = 16'($urandom);
    h.rank = 24'($urandom);
    h.tag = $urandom;
    h.len = 0;
    h.pkt_id = pkt_id;
    h.gen = gen;
    f = new();
    f.flits.push_back(with_crc(hdr_pack(h)));
    f.vc = h.cls < 4 ? VC_REQ : VC_RSP;
    f.is_ack = 0;
    f.from_side = 2 + sender % FAB_NODES;
    f.from_port = -1;
    f.to_side = 1;
    f.to_port = p;
    f.t_ready = env.cycle + 1;
    env.fab.delay_q.push_back(f);
    key = drain_key(h.src_nid, pkt_id, gen);
    drain_stream[key] = drain_stream_of(h.src_nid, h.cls);
    drain_fields[key] = f.flits[0][255:0];
  endfunction

  // arrivals at the ports of B, beats on its streams and its ack flits, cycle by cycle
  task drain_watch();
    forever begin
      @(posedge env.vif[1].clk);

      // arrivals
      for (int p = 0; p < M_PORTS; p++) begin
        side_t sd;
        hdr_t h;
        longint key;
        if (!(env.vif[1].link_up[p] && env.vif[1].rx_valid[p])) continue;
        sd = side_unpack(env.vif[1].rx_side[p*6+:6]);
        if (sd.ctrl || int'(sd.vc) == VC_ACK || !sd.head) continue;
        h = hdr_unpack(env.vif[1].rx_data[p*512+:256]);
        if (!drain_sender(h.src_nid)) continue;
        key = drain_key(h.src_nid, h.pkt_id, h.gen);
        if (!sd.tail || !drain_stream.exists(key) || drain_arrived.exists(key)) begin
          drain_stray++;
          sb.fail($sformatf("%s: port %0d took id %0d/%0d of node %h unexpected", name, p,
                            h.pkt_id, h.gen, h.src_nid));
          continue;
        end
        drain_arrived[key] = env.cycle;
        drain_arrivals[drain_stream[key]].push_back(env.cycle);
      end

      // beats and idle cycles
      for (int s = 0; s < M_STREAMS; s++) begin
        bit ready;
        bit taken;
        int waiting;
        ready = env.vif[1].ej_tready[s];
        taken = env.vif[1].ej_tvalid[s] && ready;
        if (ready && drain_released && drain_ready[s] < 0) drain_ready[s] = env.cycle;
        waiting = 0;
        foreach (drain_arrivals[s][k])
        if (drain_arrivals[s][k] + DRAIN_LATENCY <= env.cycle) waiting++;
        waiting -= drain_taken[s];
        if (ready && !taken && waiting > 0) begin
          drain_idle[s]++;
          if (drain_idle[s] <= 8)
            $display("%s: stream %0d idle at cycle %0d with %0d packets waiting", name, s,
                     env.cycle, waiting);
        end
        if (!taken) continue;
        drain_beats[s]++;
        drain_last[s] = env.cycle;
        if (!drain_released) drain_early++;
        drain_check_beat(s);
      end

      // ack flits toward the senders
      for (int p = 0; p < M_PORTS; p++) begin
        side_t sd;
        ack_t  a;
        if (!(env.vif[1].link_up[p] && env.vif[1].tx_ready[p] && env.vif[1].tx_valid[p])) continue;
        sd = side_unpack(env.vif[1].tx_side[p*6+:6]);
        if (sd.ctrl || int'(sd.vc) != VC_ACK) continue;
        a = ack_unpack(env.vif[1].tx_data[p*512+:256]);
        if (!drain_sender(a.dst_nid)) continue;
        drain_ack_flits++;
        if (a.src_nid != sb.nid[1] || a.count < 1 || a.count > 8)
          sb.fail($sformatf("%s: ack flit to %h with src_nid %h count %0d", name, a.dst_nid,
                            a.src_nid, a.count));
        for (int k = 0; k < a.count && k < 8; k++) begin
          longint key;
          key = drain_key(a.dst_nid, a.pkt_id[k], a.gen[k]);
          if (!drain_stream.exists(key)) begin
            sb.fail($sformatf("%s: ack to %h names id %0d/%0d, never sent", name, a.dst_nid,
                              a.pkt_id[k], a.gen[k]));
            continue;
          end
          if (!drain_delivered.exists(key)) drain_early_acks++;
          if (!drain_acked.exists(key)) drain_acked[key] = 0;
          drain_acked[key]++;
        end
      end
    end
  endtask

  // a taken beat must be the whole of one packet of a sender, on the stream of its hash
  function void drain_check_beat(int s);
    bit [511:0] beat;
    hdr_t h;
    longint key;
    beat = env.vif[1].ej_tdata[s*512+:512];
    h = hdr_unpack(beat[255:0]);
    if (!drain_sender(h.src_nid)) begin
      drain_bad_beat++;
      sb.fail($sformatf("%s: stream %0d beat from node %h, no sender", name, s, h.src_nid));
      return;
    end
    key = drain_key(h.src_nid, h.pkt_id, h.gen);
    if (!drain_stream.exists(key)) begin
      drain_bad_beat++;
      sb.fail($sformatf("%s: stream %0d delivered id %0d/%0d of node %h, never sent", name, s,
                        h.pkt_id, h.gen, h.src_nid));
      return;
    end
    if (!drain_delivered.exists(key)) drain_delivered[key] = 0;
    drain_delivered[key]++;
    drain_taken[s]++;
    if (drain_stream[key] != s || beat[255:0] != drain_fields[key] || beat[511:256] != '0 ||
        env.vif[1].ej_tkeep[s*64+:64] != '1 || !env.vif[1].ej_tlast[s] ||
        env.vif[1].ej_tuser[s]) begin
      drain_bad_beat++;
      sb.fail($sformatf(
              "%s: id %0d/%0d of node %h on stream %0d (expected %0d), tlast %0d tuser %0d, header beat %s",
              name,
              h.pkt_id,
              h.gen,
              h.src_nid,
              s,
              drain_stream[key],
              env.vif[1].ej_tlast[s],
              env.vif[1].ej_tuser[s],
              beat[255:0] == drain_fields[key] && beat[511:256] == '0 ? "as sent" : "changed"
              ));
    end
  endfunction

  function int drain_count_once(int table_of[longint]);
    int n;
    n = 0;
    foreach (drain_stream[k]) if (table_of.exists(k) && table_of[k] == 1) n++;
    return n;
  endfunction

  // both streams of B held while one-beat packets of many nodes arrive on the four ports, then
  // tready high on both in every cycle: no stream idles while one of its packets waits
  task eject_drain_nodes(int senders, int packets);
    int order[$];
    int per_stream[M_STREAMS];
    int per_port[M_PORTS];
    int waited;
    int delivered_once;
    int acked_once;

    env.bringup();
    sb.remote_senders = 1;
    for (int s = 0; s < 2; s++) for (int p = 0; p < M_PORTS; p++) env.fab.link[s][p].duty = 2944;
    env.evt[1].ready_pct = 100;
    for (int s = 0; s < M_STREAMS; s++) begin
      drain_ready[s] = -1;
      drain_last[s]  = -1;
    end
    env.ej[1].mode = '{1, 1};
    fork
      drain_watch();
    join_none
    env.wait_cycles(100);

    // every sender on every port, in an order drawn from the seed
    drain_pick_nids(senders);
    for (int n = 0; n < packets; n++) order.push_back(n);
    for (int n = packets - 1; n > 0; n--) begin
      int j;
      int keep;
      j = $urandom_range(n);
      keep = order[n];
      order[n] = order[j];
      order[j] = keep;
    end
    per_port = '{default: 0};
    foreach (order[i]) begin
      int n;
      int p;
      n = order[i];
      p = (n + n / senders) % M_PORTS;
      per_port[p]++;
      drain_forge(p, n % senders, 12'(n), 4'($urandom));
    end
    per_stream = '{0, 0};
    foreach (drain_stream[k]) per_stream[drain_stream[k]]++;

    waited = 0;
    while (drain_arrived.size() < packets && waited < 5000) begin
      env.wait_cycles(10);
      waited += 10;
    end
    need(drain_arrived.size() == packets, $sformatf("%0d of %0d packets arrived at B",
                                                    drain_arrived.size(), packets));
    env.wait_cycles(300);
    $display("%s: %0d one-beat packets from %0d nodes held at B, ports %0d %0d %0d %0d, streams %0d and %0d",
             name, drain_arrived.size(), senders, per_port[0], per_port[1], per_port[2],
             per_port[3], per_stream[0], per_stream[1]);
    need(per_stream[0] > 0 && per_stream[1] > 0, "a stream has no packet");
    need(drain_early == 0, $sformatf("%0d beats taken while tready was low", drain_early));

    // tready high on both streams from one cycle on
    drain_released = 1;
    env.ej[1].mode = '{2, 2};
    waited = 0;
    while ((drain_delivered.size() < packets || drain_acked.size() < packets) && waited < 6000)
    begin
      env.wait_cycles(10);
      waited += 10;
    end
    env.wait_cycles(200);

    for (int s = 0; s < M_STREAMS; s++) begin
      longint window;
      window = drain_last[s] < 0 || drain_ready[s] < 0 ? 0 : drain_last[s] - drain_ready[s] + 1;
      $display("%s: stream %0d took %0d beats in %0d cycles from the release, %0d idle with a packet waiting",
               name, s, drain_beats[s], window, drain_idle[s]);
      need(drain_beats[s] == longint'(per_stream[s]), $sformatf(
           "stream %0d took %0d beats for %0d packets", s, drain_beats[s], per_stream[s]));
      need(drain_idle[s] == 0, $sformatf(
           "stream %0d idle in %0d cycles with tready high and a complete packet waiting", s,
           drain_idle[s]));
    end

    // each packet delivered once, then acked once to its node
    delivered_once = drain_count_once(drain_delivered);
    acked_once = drain_count_once(drain_acked);
    $display("%s: %0d of %0d delivered once, %0d acked once in %0d ack flits, %0d acks before delivery",
             name, delivered_once, packets, acked_once, drain_ack_flits, drain_early_acks);
    need(delivered_once == packets && drain_delivered.size() == packets, $sformatf(
         "%0d of %0d packets delivered exactly once", delivered_once, packets));
    need(acked_once == packets && drain_acked.size() == packets, $sformatf(
         "%0d of %0d packets acked exactly once", acked_once, packets));
    need(drain_stray == 0 && drain_bad_beat == 0 && drain_early_acks == 0, $sformatf(
         "%0d stray arrivals, %0d wrong beats, %0d acks before delivery", drain_stray,
         drain_bad_beat, drain_early_acks));

    env.drain(20000);
    finish();
  endtask
