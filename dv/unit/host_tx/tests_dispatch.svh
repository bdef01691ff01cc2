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
