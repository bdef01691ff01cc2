  // response reserve at a request claim
  // While a request claim stands on a port, a response may start there only
  // within the unused part of the port's response reserve, and a response that
  // was in S2 as the claim was set is held to it as well.
  bit spare_watch = 0;
  bit spare_claim_r = 0;
  bit spare_claim_seen = 0;
  int spare_races = 0;

  task automatic spare_sample();
    bit claim;
    int p;
    claim = u_dut.u_dispatch.room_r && !u_dut.u_dispatch.room_rsp_r;
    p = int'(u_dut.u_dispatch.room_port_r);
    if (claim) spare_claim_seen = 1;

    // a response choice just past S2 as the claim appears, with the reserve used up
    if (claim && !spare_claim_r && u_dut.u_dispatch.s3_r.valid &&
        u_dut.u_dispatch.s3_r.desc.rsp &&
        int'(egr_rsp_spare[p]) < int'(u_dut.u_dispatch.s3_r.desc.flits)) begin
      spare_races++;
    end
    spare_claim_r = claim;

    if (claim && egr_alloc_valid[p] && egr_alloc_vc[p] == VC_RSP &&
        int'(egr_alloc_flits[p]) > int'(egr_rsp_spare[p])) begin
      fail($sformatf("response of %0d flits started on port %0d during a request claim, spare %0d",
                     egr_alloc_flits[p], p, egr_rsp_spare[p]));
    end
  endtask

  initial begin
    forever begin
      @(negedge clk);
      #4;
      if (spare_watch && rst_n) spare_sample();
    end
  end

  // One port in a shared egress buffer that frees nothing. One stream floods
  // two-flit responses of class 7 until they hold 130 flits, past the reserve,
  // so that a 65-flit request of class 3 of the other stream finds no room
  // while responses still do. The request waits, claims the room, and the
  // response choice behind it is then in S2. The egress drains once the claim
  // stands and empties before the next phase. Each stream floods in turn.
  task automatic test_room_spare();
    shared_egress = 1;
    for (int p = 0; p < NP; p++) occ[p] = '{default: 0};
    spare_watch = 1;
    for (int phase = 0; phase < 2; phase++) begin
      int busy;
      int n;
      packet long_pkt;

      busy = phase;
      room_setup(1, 0);
      spare_claim_seen = 0;
      n = 0;
      while (occ[0][1] < 130 && n < 2000) begin
        while (host_q[busy].size() < 16) void'(make_packet(busy, 7, 1'b0, 64, 'hF07));
        step();
        n++;
      end

      long_pkt = make_packet(1 - busy, 3, 1'b0, MAX_PAYLOAD_BYTES, 'hF83 + phase);
      n = 0;
      while (!spare_claim_seen && n < 400) begin
        while (host_q[busy].size() < 16) void'(make_packet(busy, 7, 1'b0, 64, 'hF07));
        step();
        n++;
      end
      if (!spare_claim_seen) begin
        fail($sformatf("room_spare phase %0d: no request claim after %0d cycles", phase, n));
      end

      p_drain = 100;
      run_until_done(40000);
      n = 0;
      while (drain_q[0].size() != 0 && n < 1000) begin
        step();
        n++;
      end
      $display("room_spare phase %0d: long packet of stream %0d sent %0d times, %0d cycles from first beat to header",
               phase, long_pkt.stream, long_pkt.seen_egress,
               int'(long_pkt.hdr_cycle - long_pkt.first_cycle));
      if (long_pkt.seen_egress != 1) begin
        fail($sformatf("room_spare phase %0d: long packet sent %0d times", phase,
                       long_pkt.seen_egress));
      end
    end
    spare_watch = 0;
    shared_egress = 0;
    for (int p = 0; p < NP; p++) port_down[p] = 0;

    $display("room_spare: %0d response choices met the setting of a request claim", spare_races);
    if (spare_races == 0) fail("room_spare: no response choice met the setting of a request claim");
  endtask
