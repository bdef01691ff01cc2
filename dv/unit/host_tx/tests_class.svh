  // class map and ordered counts, modelled from the select, drop, rewind and
  // decrement events that dispatch sees; each change is seen by the count from
  // a given cycle, as the Class map section of the unit document gives it
  localparam bit [NUM_CLASSES-1:0] CLASS_MAP_RESET = 8'hF0;

  bit [NUM_CLASSES-1:0] model_map = CLASS_MAP_RESET;
  int cls_count[NUM_CLASSES];
  longint cls_ev_cycle[$];
  int cls_ev_cls[$];
  int cls_ev_delta[$];
  int inflight_pkt[$];
  longint inflight_cycle[$];
  bit sel_ord_now[NUM_CLASSES];

  // writes: presented in wr_at, decided a cycle later, answered a cycle after that
  longint wr_at = -1;
  bit [NUM_CLASSES-1:0] wr_at_map;
  longint wr_decide = -1;
  bit [NUM_CLASSES-1:0] wr_decide_map;
  longint done_due = -1;
  bit [NUM_CLASSES-1:0] done_refused;
  longint last_decide = -1;
  bit [NUM_CLASSES-1:0] last_refused;

  int n_writes = 0;
  int n_applied = 0;
  int n_refused = 0;
  int n_refused_select = 0;  // refused only by an ordered select of the decision cycle
  int n_rewinds = 0;
  // inputs of the cycle before, for the selection rule of unordered heads
  bit prev_id_valid = 0;
  bit [NP-1:0] prev_port_down;
  int prev_room[NP][NUM_DATA_VCS];
  int n_ord_drops = 0;
  int count_most = 0;

  function automatic logic [VC_W-1:0] expected_vc(packet pk);
    if (pk.sel_vc < 0) begin
      fail($sformatf("packet %0d sent without a select", pk.num));
      return '1;
    end
    return (pk.sel_vc != 0) ? VC_RSP : VC_REQ;
  endfunction

  function automatic void class_event(longint from, int c, int delta);
    cls_ev_cycle.push_back(from);
    cls_ev_cls.push_back(c);
    cls_ev_delta.push_back(delta);
  endfunction

  // a decrement presented to dispatch leaves its count at the end of the cycle
  function automatic void class_dec(int c);
    class_event(cyc + 1, c, -1);
  endfunction

  function automatic void class_clear();
    model_map = CLASS_MAP_RESET;
    for (int c = 0; c < NUM_CLASSES; c++) cls_count[c] = 0;
    cls_ev_cycle.delete();
    cls_ev_cls.delete();
    cls_ev_delta.delete();
    inflight_pkt.delete();
    inflight_cycle.delete();
    wr_at = -1;
    wr_decide = -1;
    done_due = -1;
  endfunction

  task automatic drive_class_write();
    class_wr_valid = 1'b0;
    if (wr_at == cyc && rst_n) begin
      class_wr_valid = 1'b1;
      class_wr_map = wr_at_map;
      wr_decide = cyc + 1;
      wr_decide_map = wr_at_map;
    end
  endtask

  task automatic sample_class();
    bit [NUM_CLASSES-1:0] refused;
    packet pk;

    // count changes due in this cycle
    for (int i = cls_ev_cycle.size() - 1; i >= 0; i--) begin
      if (cls_ev_cycle[i] <= cyc) begin
        cls_count[cls_ev_cls[i]] += cls_ev_delta[i];
        cls_ev_cycle.delete(i);
        cls_ev_cls.delete(i);
        cls_ev_delta.delete(i);
      end
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (cls_count[c] < 0) fail($sformatf("model count of class %0d below zero", c));
      if (int'(ord_count[c]) > NUM_PKT_IDS) begin
        fail($sformatf("ordered count of class %0d is %0d, past %0d", c, ord_count[c],
                       NUM_PKT_IDS));
      end
      if (int'(ord_count[c]) != cls_count[c]) begin
        fail($sformatf("ordered count of class %0d is %0d, model %0d", c, ord_count[c],
                       cls_count[c]));
      end
      if (cls_count[c] > count_most) count_most = cls_count[c];
    end
    if (class_map != model_map) begin
      fail($sformatf("class map %02h, model %02h", class_map, model_map));
    end

    // answer of the write decided in the cycle before
    if (class_wr_done) begin
      if (done_due != cyc) begin
        fail("class map write answered without a write");
      end else if (class_wr_refused != done_refused) begin
        fail($sformatf("class map write refused %02h, model %02h", class_wr_refused,
                       done_refused));
      end
    end else if (done_due == cyc) begin
      fail("class map write not answered");
    end

    // selects take the map of this cycle
    for (int c = 0; c < NUM_CLASSES; c++) sel_ord_now[c] = 0;
    for (int s = 0; s < NS; s++) begin
      if (u_dut.u_dispatch.o_pop_valid[s]) begin
        int c;
        int k;
        c = int'(u_dut.u_dispatch.o_pop_cls);
        k = int'(u_dut.u_dispatch.i_head_desc[s][c].cookie);
        if (!by_cookie.exists(k)) begin
          fail($sformatf("select of unknown cookie %0d", k));
          continue;
        end
        pk = by_cookie[k];
        if (int'(pk.cmd.cls) != c || pk.stream != s) begin
          fail($sformatf("packet %0d selected from stream %0d class %0d", pk.num, s, c));
        end
        foreach (inflight_pkt[i]) begin
          if (inflight_pkt[i] == pk.num) fail($sformatf("packet %0d selected twice", pk.num));
        end
        // an ordered head waits while its class holds 4,096; an unordered
        // head needs an ID offered and room on the VC of the map in some port
        // that was up, both in the cycle before, except that a head may go
        // without room once ROOM_GRANTS other heads were selected since its
        // first beat; the count of its VC alone is not kept, because a map
        // write can move a class to the other VC during the wait
        if (pk.cmd.ordered && int'(ord_count[c]) >= NUM_PKT_IDS) begin
          fail($sformatf("ordered packet %0d selected with %0d of its class outstanding", pk.num,
                         ord_count[c]));
        end
        if (!pk.cmd.ordered) begin
          bit room_seen;
          room_seen = 0;
          for (int p = 0; p < NP; p++) begin
            if (!prev_port_down[p] &&
                prev_room[p][model_map[c]] >= (int'(pk.cmd.len) + 63) / 64 + 1) begin
              room_seen = 1;
            end
          end
          if (!room_seen && sel_total - pk.sel_mark - pk.n_sel >= ROOM_GRANTS) begin
            room_seen = 1;
          end
          if (!prev_id_valid || !room_seen) begin
            fail($sformatf("unordered packet %0d selected without %s in the cycle before", pk.num,
                           prev_id_valid ? "room on its VC" : "an ID offered"));
          end
        end
        sel_total++;
        pk.sel_vc = int'(model_map[c]);
        pk.sel_cycle = cyc;
        pk.n_sel++;
        inflight_pkt.push_back(pk.num);
        inflight_cycle.push_back(cyc);
        if (pk.cmd.ordered) begin
          sel_ord_now[c] = 1;
          class_event(cyc + 1, c, 1);
        end
      end
    end

    // decisions: a send stays counted, a drop leaves the count in the next cycle
    for (int s = 0; s < NS; s++) begin
      if (u_dut.u_dispatch.o_start_valid[s]) begin
        int k;
        int found;
        k = int'(u_dut.u_dispatch.o_start.desc.cookie);
        found = -1;
        foreach (inflight_pkt[i]) begin
          if (inflight_pkt[i] == k) found = i;
        end
        if (found < 0) begin
          fail($sformatf("decision on cookie %0d, which is not selected", k));
          continue;
        end
        pk = pkts[k];
        inflight_pkt.delete(found);
        inflight_cycle.delete(found);
        if (u_dut.u_dispatch.o_start.drop && pk.cmd.ordered) begin
          n_ord_drops++;
          class_event(cyc + 1, int'(pk.cmd.cls), -1);
        end
      end
    end

    // a rewind puts back every choice of its class and stream still in the pipeline
    if (u_dut.u_dispatch.o_rewind_valid != '0) begin
      int c;
      c = int'(u_dut.u_dispatch.o_rewind_cls);
      n_rewinds++;
      for (int i = inflight_pkt.size() - 1; i >= 0; i--) begin
        pk = pkts[inflight_pkt[i]];
        if (int'(pk.cmd.cls) == c && u_dut.u_dispatch.o_rewind_valid[pk.stream] &&
            inflight_cycle[i] < cyc) begin
          if (pk.cmd.ordered) class_event(cyc + 1, c, -1);
          inflight_pkt.delete(i);
          inflight_cycle.delete(i);
        end
      end
    end
    foreach (inflight_cycle[i]) begin
      if (inflight_cycle[i] < cyc - 4) begin
        fail($sformatf("packet %0d selected in cycle %0d neither decided nor put back",
                       inflight_pkt[i], inflight_cycle[i]));
        inflight_cycle[i] = cyc;
      end
    end

    prev_id_valid = id_valid;
    prev_port_down = port_down;
    for (int p = 0; p < NP; p++) begin
      for (int v = 0; v < NUM_DATA_VCS; v++) prev_room[p][v] = int'(egr_room[p][v]);
    end

    // the write: a class that changes is refused while its count or an
    // ordered select of this cycle holds it
    if (wr_decide == cyc) begin
      refused = '0;
      n_writes++;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (wr_decide_map[c] != model_map[c]) begin
          if (cls_count[c] != 0 || sel_ord_now[c]) begin
            refused[c] = 1;
            n_refused++;
            if (cls_count[c] == 0) n_refused_select++;
          end else begin
            model_map[c] = wr_decide_map[c];
            n_applied++;
          end
        end
      end
      done_due = cyc + 1;
      done_refused = refused;
      last_decide = cyc;
      last_refused = refused;
    end
  endtask

  function automatic void class_final();
    $display("class map: %0d writes, %0d classes applied, %0d refused (%0d by a select alone)",
             n_writes, n_applied, n_refused, n_refused_select);
    $display("class map: %0d rewinds, %0d ordered drops, count at most %0d", n_rewinds, n_ord_drops,
             count_most);
  endfunction

  // a write presented now and answered two cycles later
  task automatic class_write(bit [NUM_CLASSES-1:0] map);
    wr_at = cyc;
    wr_at_map = map;
    repeat (3) step();
  endtask

  task automatic set_class_map(bit [NUM_CLASSES-1:0] map);
    class_write(map);
    if (model_map != map || class_map != map) begin
      fail($sformatf("class map %02h after writing %02h on an idle block", class_map, map));
    end
  endtask

  // wait until nothing of the test is left and every count is zero; the packets
  // still out are acked in turn and random acks stop, so none is acked twice
  task automatic class_drain(int limit);
    int n;
    run_until_done(limit);
    p_ack = 0;
    ack_now.delete();
    foreach (outstanding[i]) ack_now.push_back(outstanding[i]);
    n = 0;
    while (n < limit && (outstanding.size() != 0 || ack_now.size() != 0 ||
                         cls_ev_cycle.size() != 0 || ord_count != '0)) begin
      step();
      n++;
    end
    if (ord_count != '0) fail("ordered counts not back to zero after every ack");
  endtask

  // An ordered packet A of class 3, the next ordered packet B of its flow and
  // an unordered packet U of the class, with a write that moves class 3 decided
  // in one cycle from two before to three after the select of A. Before the
  // select the count is zero and the write is applied, so A, B and U take the
  // new VC. In the cycle of the select the select counts, and after it A is
  // outstanding, so the write is refused and all three keep the old VC.
  task automatic test_class_vc_select();
    int cls;
    longint delta;
    longint start;
    packet a;
    packet b;
    packet u;
    p_gap = 0;
    p_id = 100;
    p_evt_ready = 100;
    p_drain = 100;
    p_mismatch = 0;
    p_bad = 0;
    p_ack = 0;
    cls = 3;

    // select latency of an ordered packet on an idle block
    hold_host[0] = 1;
    a = make_packet(0, cls, 1, 1024, 'h120);
    step();
    start = cyc;
    hold_host[0] = 0;
    class_drain(2000);
    delta = a.sel_cycle - start;
    $display("class_vc_select: ordered select %0d cycles after the first beat is offered", delta);
    if (a.n_sel != 1) fail("calibration packet selected more than once");

    for (longint d = -2; d <= 3; d++) begin
      int old_bit;
      int new_bit;
      bit applied;
      old_bit = int'(model_map[cls]);
      new_bit = 1 - old_bit;
      hold_host[0] = 1;
      a = make_packet(0, cls, 1, 1024, 'h120);
      b = make_packet(0, cls, 1, 64, 'h120);
      u = make_packet(0, cls, 0, 128, 'h121);
      start = cyc + 4;
      if (start + delta + d - 1 <= cyc) fail("write cannot be presented before the select");
      wr_at = start + delta + d - 1;
      wr_at_map = model_map;
      wr_at_map[cls] = !model_map[cls];
      while (cyc < start) step();
      hold_host[0] = 0;
      run_until_done(4000);
      if (last_decide != start + delta + d - 1 + 1) fail("write not decided");
      if (last_decide - a.sel_cycle != longint'(d)) begin
        fail($sformatf("write decided %0d cycles after the select, not %0d",
                       last_decide - a.sel_cycle, d));
      end
      applied = (d < 0);
      if (last_refused[cls] == applied) begin
        fail($sformatf("write %0d cycles from the select %s", d, applied ? "refused" : "applied"));
      end
      if (int'(class_map[cls]) != (applied ? new_bit : old_bit)) begin
        fail($sformatf("class 3 on map bit %0d after a write %0d cycles from the select",
                       class_map[cls], d));
      end
      if (a.sel_vc != (applied ? new_bit : old_bit) || a.out_vc != int'(expected_vc(a))) begin
        fail($sformatf("offset %0d: A on vc %0d", d, a.out_vc));
      end
      if (b.sel_vc != (applied ? new_bit : old_bit) || b.out_vc != int'(expected_vc(b))) begin
        fail($sformatf("offset %0d: B on vc %0d", d, b.out_vc));
      end
      if (u.sel_vc != (applied ? new_bit : old_bit) || u.out_vc != int'(expected_vc(u))) begin
        fail($sformatf("offset %0d: U on vc %0d", d, u.out_vc));
      end
      $display("class_vc_select: offset %0d %s, A, B and U on vc %0d", d,
               last_refused[cls] ? "refused" : "applied", a.out_vc);
      class_drain(4000);
    end
  endtask

  // random writes under ordered and unordered traffic with drops, timeouts and
  // rewinds; every count, answer and VC is checked against the model
  task automatic test_class_vc_random();
    int n;
    p_ordered = 60;
    p_ack = 15;
    p_timeout = 100;
    p_resume = 20;
    p_port_flip = 2;
    n_dst = 3;
    gen_random(n_pkts);
    n = 0;
    while (!all_done() && n < 200000) begin
      if (cyc > wr_at + 3 && rnd(100) < 10) begin
        bit [NUM_CLASSES-1:0] m;
        m = model_map;
        for (int k = 0; k < 1 + rnd(3); k++) m[rnd(NUM_CLASSES)] ^= 1'b1;
        wr_at = cyc;
        wr_at_map = m;
      end
      step();
      n++;
    end
    for (int p = 0; p < NP; p++) port_down[p] = 0;
    run_until_done(200000);
    class_drain(20000);
    if (n_applied < 10 || n_refused < 10 || n_refused_select == 0 || n_rewinds == 0) begin
      fail($sformatf("cases not reached: %0d applied, %0d refused, %0d by a select, %0d rewinds",
                     n_applied, n_refused, n_refused_select, n_rewinds));
    end
  endtask

  // Class 2 fills to 4,096 ordered packets outstanding with IDs offered in
  // every cycle; its next ordered heads wait there, a write that moves it is
  // refused, and every packet goes once the acks come back.
  task automatic test_class_vc_full();
    int cls;
    int n_sent;
    int n;
    bit [NUM_CLASSES-1:0] m;
    p_gap = 0;
    p_id = 100;
    p_evt_ready = 100;
    p_drain = 100;
    p_mismatch = 0;
    p_bad = 0;
    p_ack = 0;
    cls = 2;
    for (int i = 0; i < NUM_PKT_IDS + 6; i++) void'(make_packet(i % NS, cls, 1, 0, 'h140 + i % 4));
    n = 0;
    while (n < 40000 && !(int'(ord_count[cls]) == NUM_PKT_IDS && outstanding.size() == NUM_PKT_IDS))
    begin
      step();
      n++;
    end
    repeat (200) step();
    n_sent = 0;
    foreach (pkts[i]) if (pkts[i].seen_take != 0) n_sent++;
    $display("class_vc_full: %0d of %0d ordered packets sent, count %0d", n_sent, pkts.size(),
             ord_count[cls]);
    if (int'(ord_count[cls]) != NUM_PKT_IDS || n_sent != NUM_PKT_IDS) begin
      fail($sformatf("class %0d holds %0d with %0d packets sent, not %0d", cls, ord_count[cls],
                     n_sent, NUM_PKT_IDS));
    end
    m = model_map;
    m[cls] = !m[cls];
    class_write(m);
    if (!last_refused[cls]) fail("write applied to a class with 4,096 ordered packets out");
    ack_now.delete();
    foreach (outstanding[i]) ack_now.push_back(outstanding[i]);
    class_drain(40000);
  endtask
