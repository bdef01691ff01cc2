  // Room waits under review. The bound is the one of the Ordering and dispatch
  // section of the interface document: a packet that finds no room waits for at
  // most 14 packets of other classes or of the other stream on its VC.
  localparam int REVIEW_BOUND = 14;

  // keep at least 16 two-flit unordered packets of each flooding class queued
  // at the host until every packet of the list has left, or until the limit
  task automatic review_flood(int streams[$], int classes[$], packet wait_for[$], int limit);
    int n;
    n = 0;
    while (n < limit) begin
      bit left;
      left = 1;
      foreach (wait_for[i]) if (wait_for[i].seen_egress == 0) left = 0;
      if (left && wait_for.size() != 0) break;
      foreach (streams[k]) begin
        int queued;
        queued = 0;
        foreach (host_q[streams[k]][i]) begin
          if (int'(pkts[host_q[streams[k]][i]].cmd.cls) == classes[k]) queued++;
        end
        for (int i = queued; i < 16; i++) begin
          void'(make_packet(streams[k], classes[k], 1'b0, 64, 'hD00 + classes[k]));
        end
      end
      step();
      n++;
    end
  endtask

  // packets of other heads that left on the long packet's port between its
  // first beat and its header, on the VC that the long packet left on
  function automatic int review_ahead(packet long_pkt, int first);
    int ahead;
    ahead = 0;
    for (int i = first; i < pkts.size(); i++) begin
      if (pkts[i].stream == long_pkt.stream && pkts[i].cmd.cls == long_pkt.cmd.cls) continue;
      if (pkts[i].seen_egress != 0 && pkts[i].port == long_pkt.port &&
          pkts[i].sel_vc == long_pkt.sel_vc && pkts[i].hdr_cycle > long_pkt.first_cycle &&
          pkts[i].hdr_cycle < long_pkt.hdr_cycle) begin
        ahead++;
      end
    end
    return ahead;
  endfunction

  function automatic void review_check(string name, packet long_pkt, int first, int bound);
    int ahead;
    ahead = review_ahead(long_pkt, first);
    $display("%s: packet %0d of stream %0d class %0d sent %0d times, %0d cycles from first beat to header, %0d packets ahead on port %0d",
             name, long_pkt.num, long_pkt.stream, long_pkt.cmd.cls, long_pkt.seen_egress,
             int'(long_pkt.hdr_cycle - long_pkt.first_cycle), ahead, long_pkt.port);
    if (long_pkt.seen_egress != 1) begin
      fail($sformatf("%s: packet %0d of stream %0d class %0d never left", name, long_pkt.num,
                     long_pkt.stream, long_pkt.cmd.cls));
    end else if (ahead > bound) begin
      fail($sformatf("%s: packet %0d of stream %0d class %0d left behind %0d packets, bound %0d",
                     name, long_pkt.num, long_pkt.stream, long_pkt.cmd.cls, ahead, bound));
    end
  endfunction

  // One port drained in 20 of 100 cycles. Stream 1 floods class 0 while stream
  // 0 offers three 65-flit unordered packets of classes 1, 3 and 4, all on the
  // request VC. Each must leave behind at most 14 packets of other heads on
  // its VC.
  task automatic test_room_review_serial();
    int first;
    packet longs[$];
    int streams[$];
    int classes[$];

    room_setup(1, 20);
    streams = '{1};
    classes = '{0};
    first = pkts.size();
    review_flood(streams, classes, longs, 1000);
    longs.push_back(make_packet(0, 1, 1'b0, MAX_PAYLOAD_BYTES, 'hD81));
    longs.push_back(make_packet(0, 3, 1'b0, MAX_PAYLOAD_BYTES, 'hD83));
    longs.push_back(make_packet(0, 4, 1'b0, MAX_PAYLOAD_BYTES, 'hD84));
    review_flood(streams, classes, longs, 30000);
    run_until_done(40000);
    foreach (longs[i]) review_check("room_review_serial", longs[i], first, REVIEW_BOUND);
    for (int p = 0; p < NP; p++) port_down[p] = 0;
  endtask

  // One port drained in 68 of 100 cycles. Stream 1 floods class 0 on the
  // request VC and class 7 on the response VC, stream 0 offers one 65-flit
  // unordered packet of class 3. Once class 3 holds the room claim, a map write
  // moves class 3 to the response VC. The long packet must still leave, and
  // class 0 must keep leaving on the port while it waits.
  task automatic test_room_review_remap();
    int first;
    int n;
    longint moved;
    int flood_after;
    packet longs[$];
    packet none[$];
    int streams[$];
    int classes[$];

    room_setup(1, 68);
    streams = '{1, 1};
    classes = '{0, 7};
    first = pkts.size();
    review_flood(streams, classes, none, 1000);
    longs.push_back(make_packet(0, 3, 1'b0, MAX_PAYLOAD_BYTES, 'hD93));
    n = 0;
    while (n < 5000 && longs[0].seen_egress == 0 &&
           !(u_dut.u_dispatch.room_r && u_dut.u_dispatch.room_cls_r == CLASS_W'(3))) begin
      review_flood(streams, classes, none, 1);
      n++;
    end
    if (longs[0].seen_egress != 0) begin
      fail("room_review_remap: long packet left before its class held the room claim");
    end
    class_write(8'b1100_1100);
    moved = cyc;
    $display("room_review_remap: class 3 moved to the response VC at cycle %0d, map %02h", moved,
             class_map);
    review_flood(streams, classes, longs, 20000);
    review_flood(streams, classes, none, 2000);
    flood_after = 0;
    for (int i = first; i < pkts.size(); i++) begin
      if (pkts[i].stream == 1 && pkts[i].cmd.cls == 0 && pkts[i].seen_egress != 0 &&
          pkts[i].hdr_cycle > moved + 1000) begin
        flood_after++;
      end
    end
    $display("room_review_remap: %0d packets of stream 1 class 0 left from 1,000 cycles after the move",
             flood_after);
    if (flood_after == 0) begin
      fail("room_review_remap: class 0 stopped on the port after class 3 moved VC");
    end
    if (longs[0].seen_egress == 0) begin
      fail("room_review_remap: long packet not sent within 20,000 cycles of flooding");
    end
    run_until_done(40000);
    review_check("room_review_remap", longs[0], first, 1 << 30);
    set_class_map(8'b1100_0100);
    for (int p = 0; p < NP; p++) port_down[p] = 0;
  endtask

  // One port drained in 68 of 100 cycles. A first phase leaves the last room
  // claim with stream 0. Then both streams offer one 65-flit unordered packet
  // of class 0 while stream 0 floods class 1 and stream 1 floods class 3, all
  // on the request VC. The first long packet to leave waits for at most 14
  // packets, the second for one more, the first long packet.
  task automatic test_room_review_pair();
    int first;
    packet longs[$];
    int streams[$];
    int classes[$];

    room_setup(1, 68);
    streams = '{1};
    classes = '{1};
    review_flood(streams, classes, longs, 1000);
    longs.push_back(make_packet(0, 0, 1'b0, MAX_PAYLOAD_BYTES, 'hDA0));
    review_flood(streams, classes, longs, 20000);
    run_until_done(40000);
    review_check("room_review_pair first phase", longs[0], 0, REVIEW_BOUND);
    $display("room_review_pair: last room claim of stream %0d", u_dut.u_dispatch.room_last_r);

    longs.delete();
    streams = '{0, 1};
    classes = '{1, 3};
    first = pkts.size();
    review_flood(streams, classes, longs, 1000);
    longs.push_back(make_packet(0, 0, 1'b0, MAX_PAYLOAD_BYTES, 'hDB0));
    longs.push_back(make_packet(1, 0, 1'b0, MAX_PAYLOAD_BYTES, 'hDB1));
    review_flood(streams, classes, longs, 20000);
    run_until_done(40000);
    if (longs[0].seen_egress != 0 && longs[1].seen_egress != 0) begin
      int later;
      later = (longs[0].hdr_cycle > longs[1].hdr_cycle) ? 0 : 1;
      review_check("room_review_pair", longs[1-later], first, REVIEW_BOUND);
      review_check("room_review_pair", longs[later], first, REVIEW_BOUND + 1);
    end else begin
      review_check("room_review_pair", longs[0], first, REVIEW_BOUND + 1);
      review_check("room_review_pair", longs[1], first, REVIEW_BOUND + 1);
    end
    for (int p = 0; p < NP; p++) port_down[p] = 0;
  endtask
