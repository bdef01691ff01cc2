  // lookup kinds, from the result and the dispatch's own updates of the two
  // cycles that the result leaves out
  localparam int LK_FROZEN = 0;
  localparam int LK_PIN_DOWN = 1;
  localparam int LK_SEND_PIN = 2;
  localparam int LK_SEND_ANY = 3;

  bit lk_have;
  int lk_flow;
  int lk_kind;
  int lk_port;
  longint lk_req;
  bit lk_prev_have;
  int lk_prev_flow;
  int lk_prev_kind;
  bit upd_prev_valid;
  int upd_prev_flow;
  bit upd_prev_send;
  bit upd_prev_freeze;
  int upd_prev_port;
  longint take_prev_cycle = -1;
  int take_prev_flow;
  int take_prev_port;
  longint frozen_lk_q[int][$];  // per flow, frozen lookups not yet tied to a drop
  longint pin_drop_q[int][$];  // per flow, decision cycles of freezes not yet tied to an event
  int race_lookups = 0;
  int missed_resumes = 0;  // frozen results whose flow was resumed after the request
  int race_codes[int];
  int race_flows[$];
  int race_resume_rate = 0;  // per mille per cycle
  bit race_react = 0;  // resume a flow 1 to 12 cycles after its pin-down drop event

  function automatic string kind_name(int kind);
    case (kind)
      LK_FROZEN: return "frozen";
      LK_PIN_DOWN: return "pinned to a down port";
      LK_SEND_PIN: return "pinned to an up port";
      default: return "free";
    endcase
  endfunction

  function automatic void drop_older(int f, longint upto);
    if (!frozen_lk_q.exists(f)) return;
    while (frozen_lk_q[f].size() > 0 && frozen_lk_q[f][0] <= upto) begin
      void'(frozen_lk_q[f].pop_front());
    end
  endfunction

  function automatic void schedule_resume(int f, longint at, bit repin);
    resume_flow_q.push_back(f);
    resume_cycle_q.push_back(at);
    resume_repin_q.push_back(repin);
  endfunction

  // every lookup result is classified, and every send, freeze and drop event
  // must come from a lookup of its flow whose kind allows it
  task automatic race_sample();
    int f;

    // lookup of this cycle
    lk_prev_have = lk_have;
    lk_prev_flow = lk_flow;
    lk_prev_kind = lk_kind;
    lk_have = 0;
    if (flow_lk_res_valid) begin
      bit frozen;
      bit busy;
      int port;
      f = lk_res_flow;
      frozen = flow_lk_frozen;
      busy = flow_lk_busy;
      port = int'(flow_lk_port);
      if (upd_prev_valid && upd_prev_flow == f) begin
        if (upd_prev_freeze) frozen = 1;
        if (upd_prev_send) begin
          busy = 1;
          port = upd_prev_port;
        end
      end
      if (flow_upd_valid && int'(flow_upd_flow) == f) begin
        if (flow_upd_freeze) frozen = 1;
        if (flow_upd_send) begin
          busy = 1;
          port = int'(flow_upd_port);
        end
      end
      lk_have = 1;
      lk_flow = f;
      lk_port = port;
      lk_req  = cyc - 2;
      if (frozen) lk_kind = LK_FROZEN;
      else if (!busy) lk_kind = LK_SEND_ANY;
      else if (port_down[port]) lk_kind = LK_PIN_DOWN;
      else lk_kind = LK_SEND_PIN;
      race_lookups++;
      if (flow_lk_frozen && resume_seen.exists(f) && resume_seen[f] > lk_req) missed_resumes++;
    end

    // send
    if (id_take && by_cookie.exists(int'(id_rec.cookie))) begin
      packet pk;
      pk = by_cookie[int'(id_rec.cookie)];
      if (pk.cmd.ordered) begin
        f = int'(flow_hash(pk.cmd.dst_nid, pk.cmd.cls));
        if (!lk_have || lk_flow != f) begin
          fail($sformatf("ordered packet %0d sent without a lookup of its flow", pk.num));
        end else if (lk_kind == LK_FROZEN || lk_kind == LK_PIN_DOWN) begin
          fail($sformatf(
               "packet %0d sent on a lookup that shows flow %0d %s", pk.num, f, kind_name(lk_kind)
               ));
        end else if (lk_kind == LK_SEND_PIN && pk.port != lk_port) begin
          fail($sformatf(
               "packet %0d sent on port %0d, its flow is pinned to %0d", pk.num, pk.port, lk_port));
        end
        pk.decide_cycle = cyc;
      end
    end

    // update of this cycle against the decision of the previous one
    if (flow_upd_valid) begin
      f = int'(flow_upd_flow);
      if (flow_upd_freeze) begin
        if (!lk_prev_have || lk_prev_flow != f) begin
          fail($sformatf("flow %0d frozen without a lookup of it in the previous cycle", f));
        end else if (lk_prev_kind != LK_PIN_DOWN) begin
          fail($sformatf("flow %0d frozen on a lookup that shows it %s", f, kind_name(lk_prev_kind)
               ));
        end
        pin_drop_q[f].push_back(cyc - 1);
      end
      if (flow_upd_send && !(take_prev_cycle == cyc - 1 && take_prev_flow == f &&
                             take_prev_port == int'(flow_upd_port))) begin
        fail($sformatf(
             "send update of flow %0d on port %0d without that send in the previous cycle",
             f,
             flow_upd_port
             ));
      end
      if (flow_upd_send && flow_upd_freeze) fail($sformatf("flow %0d sent and frozen at once", f));
    end

    if (lk_have && lk_kind == LK_FROZEN) frozen_lk_q[lk_flow].push_back(cyc);

    take_prev_cycle = -1;
    if (id_take && by_cookie.exists(
            int'(id_rec.cookie)
        ) && by_cookie[int'(id_rec.cookie)].cmd.ordered) begin
      packet pk;
      pk = by_cookie[int'(id_rec.cookie)];
      take_prev_cycle = cyc;
      take_prev_flow = int'(flow_hash(pk.cmd.dst_nid, pk.cmd.cls));
      take_prev_port = pk.port;
    end
    upd_prev_valid  = flow_upd_valid;
    upd_prev_flow   = int'(flow_upd_flow);
    upd_prev_send   = flow_upd_send;
    upd_prev_freeze = flow_upd_freeze;
    upd_prev_port   = int'(flow_upd_port);

    // drop events
    if (evt_valid && evt_ready && evt.kind == EVT_ERROR) begin
      evt_error_t e;
      e = evt_error_t'(evt.body);
      if ((e.code == ERR_FROZEN_DROP || e.code == ERR_PIN_DOWN_DROP) && by_cookie.exists(
              int'(e.cookie)
          )) begin
        packet pk;
        pk = by_cookie[int'(e.cookie)];
        f  = int'(flow_hash(pk.cmd.dst_nid, pk.cmd.cls));
        if (e.detail != 32'(pk.cmd.dst_nid)) begin
          fail($sformatf("drop event of packet %0d with detail %0h", pk.num, e.detail));
        end
        pk.drop_code = int'(e.code);
        if (race_codes.exists(int'(e.code))) race_codes[int'(e.code)]++;
        else race_codes[int'(e.code)] = 1;
        if (e.code == ERR_FROZEN_DROP) begin
          // Ordered packets of a class are decided in first-beat order, and
          // the drop events leave in decision order, so the earlier packets
          // of the class are decided by now. Frozen lookups before them were
          // of failed or killed choices.
          longint bound;
          bound = pk.first_cycle - 1;
          foreach (pkts[i]) begin
            if (pkts[i].cmd.ordered && pkts[i].cmd.cls == pk.cmd.cls && pkts[i].order < pk.order &&
                !pkts[i].abandoned && pkts[i].decide_cycle > bound) begin
              bound = pkts[i].decide_cycle;
            end
          end
          drop_older(f, bound);
          if (!frozen_lk_q.exists(f) || frozen_lk_q[f].size() == 0) begin
            fail($sformatf("FROZEN_DROP of packet %0d with no frozen lookup", pk.num));
          end else begin
            pk.decide_cycle = frozen_lk_q[f].pop_front();
          end
        end else begin
          if (!pin_drop_q.exists(f) || pin_drop_q[f].size() == 0) begin
            fail($sformatf("PIN_DOWN_DROP of packet %0d with no freeze of flow %0d", pk.num, f));
          end else begin
            longint decided;
            decided = pin_drop_q[f].pop_front();
            if (decided < pk.first_cycle) begin
              fail($sformatf(
                   "freeze of flow %0d decided in cycle %0d has no PIN_DOWN_DROP", f, decided));
            end
            pk.decide_cycle = decided;
          end
          if (race_react) schedule_resume(f, cyc + 1 + longint'(rnd(12)), rnd(2) == 1);
        end
      end
    end

    // random resumes
    if (race_resume_rate > 0 && race_flows.size() > 0 && rnd(1000) < race_resume_rate) begin
      schedule_resume(race_flows[rnd(race_flows.size())], cyc + 1, rnd(2) == 1);
    end
  endtask

  // freezes left without an event, and decisions of each class in first-beat order
  task automatic race_final();
    foreach (pin_drop_q[f]) begin
      for (int i = 0; i < pin_drop_q[f].size(); i++) begin
        fail($sformatf(
             "freeze of flow %0d decided in cycle %0d has no PIN_DOWN_DROP", f, pin_drop_q[f][i]));
      end
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      int by_cycle[longint];
      int last_order;
      by_cycle.delete();
      last_order = -1;
      foreach (pkts[i]) begin
        packet p;
        p = pkts[i];
        if (p.abandoned || !p.good || !p.cmd.ordered || int'(p.cmd.cls) != c) continue;
        if (p.decide_cycle < 0) begin
          fail($sformatf("ordered packet %0d has no decision", p.num));
        end else if (by_cycle.exists(p.decide_cycle)) begin
          fail($sformatf(
               "packets %0d and %0d decided in cycle %0d",
               by_cycle[p.decide_cycle],
               p.num,
               p.decide_cycle
               ));
        end else begin
          by_cycle[p.decide_cycle] = p.num;
        end
      end
      foreach (by_cycle[t]) begin
        packet p;
        p = pkts[by_cycle[t]];
        if (p.order < last_order) begin
          fail($sformatf("packet %0d of class %0d decided out of first-beat order", p.num, c));
        end
        last_order = p.order;
      end
    end
    $display("resume: %0d lookups, %0d frozen results with a resume after the request",
             race_lookups, missed_resumes);
    for (int code = int'(ERR_FROZEN_DROP); code <= int'(ERR_PIN_DOWN_DROP); code++) begin
      if (!race_codes.exists(code)) race_codes[code] = 0;
    end
    $display("resume: %0d FROZEN_DROP, %0d PIN_DOWN_DROP", race_codes[int'(ERR_FROZEN_DROP)],
             race_codes[int'(ERR_PIN_DOWN_DROP)]);
  endtask

  // directed sweep

  int race_pin = -1;
  longint pin_down_from;
  longint pin_up_from;
  int exp_pin;  // -1 while the flow is free to move
  // flag events of the flow, by the cycle in which the table takes them
  longint exp_freezes[$];  // pin-down drops, forwarded by dispatch
  longint exp_timeouts[$];
  longint exp_resumes[$];
  int race_hist[int];  // resume cycle minus lookup request cycle

  function automatic bit port_up_at(int port, longint at);
    return port != race_pin || at < pin_down_from || at >= pin_up_from;
  endfunction

  function automatic string outcome(packet p);
    if (p.seen_egress != 0) return $sformatf("sent on port %0d", p.port);
    if (p.seen_drop_evt != 0) return $sformatf("dropped with code %0d", p.drop_code);
    return "neither sent nor dropped";
  endfunction

  function automatic bit freeze_in(longint at);
    foreach (exp_freezes[i]) if (exp_freezes[i] == at) return 1;
    return 0;
  endfunction

  // Frozen flag as a lookup requested in the given cycle sees it. A resume
  // is applied before a freeze or timeout of its own cycle.
  function automatic bit frozen_at(longint at);
    longint last_freeze;
    longint last_resume;
    last_freeze = -1;
    last_resume = -1;
    foreach (exp_freezes[i])
    if (exp_freezes[i] <= at && exp_freezes[i] > last_freeze) last_freeze = exp_freezes[i];
    foreach (exp_timeouts[i])
    if (exp_timeouts[i] <= at && exp_timeouts[i] > last_freeze) last_freeze = exp_timeouts[i];
    foreach (exp_resumes[i])
    if (exp_resumes[i] <= at && exp_resumes[i] > last_resume) last_resume = exp_resumes[i];
    return last_freeze >= 0 && last_freeze >= last_resume;
  endfunction

  // A frozen flow drops FROZEN_DROP. Otherwise a busy flow goes to its
  // pinned port while that port is up and drops PIN_DOWN_DROP while it is
  // down, which freezes it, and a free flow takes any port.
  function automatic void expect_outcome(packet p);
    longint req;
    if (p.decide_cycle < 0) begin
      fail($sformatf("packet %0d has no decision (%s)", p.num, outcome(p)));
      return;
    end
    req = p.decide_cycle - 2;
    if (frozen_at(req) || freeze_in(req + 1) || freeze_in(req + 2)) begin
      if (p.seen_drop_evt != 1 || p.drop_code != int'(ERR_FROZEN_DROP)) begin
        fail($sformatf(
             "packet %0d looked up in cycle %0d: FROZEN_DROP expected, %s", p.num, req, outcome(p)
             ));
      end
    end else if (exp_pin < 0) begin
      if (p.seen_egress != 1) begin
        fail($sformatf(
             "packet %0d of a free flow looked up in cycle %0d: send expected, %s",
             p.num,
             req,
             outcome(
                 p
             )
             ));
      end else begin
        exp_pin = p.port;
      end
    end else if (port_up_at(exp_pin, p.decide_cycle)) begin
      if (p.seen_egress != 1 || p.port != exp_pin) begin
        fail($sformatf(
             "packet %0d looked up in cycle %0d: send on port %0d expected, %s",
             p.num,
             req,
             exp_pin,
             outcome(
                 p
             )
             ));
      end
    end else begin
      if (p.seen_drop_evt != 1 || p.drop_code != int'(ERR_PIN_DOWN_DROP)) begin
        fail($sformatf(
             "packet %0d looked up in cycle %0d, port %0d down: PIN_DOWN_DROP expected, %s",
             p.num,
             req,
             exp_pin,
             outcome(
                 p
             )
             ));
      end
      exp_freezes.push_back(p.decide_cycle + 1);
    end
  endfunction

  function automatic string frozen_name(bit frozen);
    if (frozen) return "frozen";
    return "not frozen";
  endfunction

  function automatic void check_flow_state(int f, string when);
    bit frozen;
    bit busy;
    frozen = flow_frozen.exists(f) && flow_frozen[f];
    busy   = fcount(f) != 0 || (flow_kept.exists(f) && flow_kept[f]);
    if (frozen != frozen_at(cyc)) begin
      fail($sformatf(
           "flow %0d %s %s, expected %s", f, frozen_name(frozen), when, frozen_name(frozen_at(cyc))
           ));
    end
    if (exp_pin >= 0 && (!busy || flow_pin[f] != exp_pin)) begin
      fail($sformatf(
           "flow %0d %s pinned to port %0d with %0d out, expected port %0d",
           f,
           when,
           flow_pin.exists(
               f
           ) ? flow_pin[f] : -1,
           fcount(
               f
           ),
           exp_pin
           ));
    end
    if (exp_pin < 0 && busy) begin
      fail($sformatf("flow %0d %s busy with %0d out, expected free", f, when, fcount(f)));
    end
  endfunction

  task automatic settle();
    run_until_done(400);
    repeat (12) step();
  endtask

  // how the flow is frozen before the resume
  localparam int BY_PIN_DOWN = 0;  // a pin-down drop, then a frozen drop
  localparam int BY_TIMEOUT = 1;  // its packet out times out
  localparam int NOT_FROZEN = 2;  // the resume meets the pin-down drop of a race packet

  // port_mode 0: the pinned port is enabled before the resume, 1: in its
  // cycle, 2: left disabled. With acked set, the packet out is acked before
  // the resume.
  task automatic resume_point(int point, int how, int port_mode, bit acked, bit pair, bit repin,
                              int offset);
    int dst;
    int cls;
    int f;
    int first;
    longint start;
    longint resume_at;
    packet p;
    packet race[$];

    dst = 'h800 + point;
    cls = point % NUM_CLASSES;
    f = int'(flow_hash(NID_W'(dst), CLASS_W'(cls)));
    exp_pin = -1;
    exp_freezes.delete();
    exp_timeouts.delete();
    exp_resumes.delete();
    race_pin = -1;
    pin_down_from = 0;
    pin_up_from = 0;
    if (flow_frozen.exists(f) || flow_count.exists(f)) fail($sformatf("flow %0d used twice", f));

    // pin the flow
    p = make_packet(0, cls, 1, 64, dst);
    first = p.num;
    settle();
    expect_outcome(p);
    if (exp_pin < 0) return;
    race_pin = exp_pin;
    if (how == BY_TIMEOUT) begin
      timeout_now[first] = 1;
      ack_now.push_back(first);
      repeat (4) step();
      if (timeout_seen.exists(f)) exp_timeouts.push_back(timeout_seen[f]);
      else fail($sformatf("timeout of packet %0d not presented", first));
    end
    pin_down_from = cyc;
    pin_up_from = 64'h7fff_ffff_ffff_ffff;
    port_down[race_pin] = 1'b1;
    repeat (4) step();
    if (how == BY_PIN_DOWN) begin
      p = make_packet(1, cls, 1, 64, dst);
      settle();
      expect_outcome(p);
      p = make_packet(0, cls, 1, 64, dst);
      settle();
      expect_outcome(p);
    end
    if (acked) begin
      ack_now.push_back(first);
      exp_pin = -1;
      repeat (4) step();
    end
    if (port_mode == 0) begin
      pin_up_from = cyc;
      port_down[race_pin] = 1'b0;
    end
    repeat (10) step();
    check_flow_state(f, "before the resume");

    // packets in the pipeline around the resume
    start = cyc;
    resume_at = start + longint'(offset);
    race.push_back(make_packet(0, cls, 1, 64, dst));
    if (pair) race.push_back(make_packet(1, cls, 1, 64, dst));
    schedule_resume(f, resume_at, repin);
    exp_resumes.push_back(resume_at);
    if (port_mode == 1) begin
      pin_up_from = resume_at;
      while (cyc < resume_at) step();
      port_down[race_pin] = 1'b0;
    end
    settle();
    if (race[0].first_cycle != start) begin
      fail($sformatf(
           "packet %0d offered in cycle %0d on an idle block, accepted in %0d",
           race[0].num,
           start,
           race[0].first_cycle
           ));
    end
    if (pair && race[1].decide_cycle >= 0 && race[1].decide_cycle < race[0].decide_cycle) begin
      race.reverse();
    end
    // a resume with re-pin releases a kept pin with nothing out
    if (repin && how == BY_TIMEOUT) exp_pin = -1;
    foreach (race[i]) begin
      if (race[i].decide_cycle >= 0) begin
        int rel;
        rel = int'(resume_at - (race[i].decide_cycle - 2));
        if (race_hist.exists(rel)) race_hist[rel]++;
        else race_hist[rel] = 1;
      end
      expect_outcome(race[i]);
    end
    check_flow_state(f, "after the resume");

    // further packets
    for (int k = 0; k < 2; k++) begin
      p = make_packet(k, cls, 1, 64, dst);
      settle();
      expect_outcome(p);
    end
    check_flow_state(f, "at the end");
    port_down[race_pin] = 1'b0;
    race_pin = -1;
    repeat (4) step();
  endtask

  // one ordered flow per point, frozen by a pin-down drop or a timeout or
  // about to be, then one packet or a pair on both streams with the resume 0
  // to 8 cycles after their first beats
  task automatic test_resume_race();
    int point;
    p_gap = 0;
    p_id = 100;
    p_evt_ready = 100;
    p_drain = 100;
    p_mismatch = 0;
    p_bad = 0;
    p_ack = 0;
    race_check = 1;
    point = 0;
    for (int acked = 0; acked < 2; acked++) begin
      for (int port_mode = 0; port_mode < 3; port_mode++) begin
        for (int pair = 0; pair < 2; pair++) begin
          for (int offset = 0; offset <= 8; offset++) begin
            resume_point(point, BY_PIN_DOWN, port_mode, acked[0], pair[0], 0, offset);
            point++;
          end
        end
      end
    end
    for (int repin = 0; repin < 2; repin++) begin
      for (int port_mode = 0; port_mode < 3; port_mode += 2) begin
        for (int offset = 0; offset <= 8; offset++) begin
          resume_point(point, BY_TIMEOUT, port_mode, 0, 0, repin[0], offset);
          point++;
        end
      end
    end
    for (int pair = 0; pair < 2; pair++) begin
      for (int offset = 0; offset <= 8; offset++) begin
        resume_point(point, NOT_FROZEN, 2, 0, pair[0], 0, offset);
        point++;
      end
    end
    for (int rel = -16; rel <= 16; rel++) begin
      if (race_hist.exists(rel)) begin
        $display("resume_race: resume %0d cycles after the lookup request: %0d packets", rel,
                 race_hist[rel]);
      end
    end
    for (int rel = 0; rel <= 3; rel++) begin
      if (!race_hist.exists(rel)) begin
        fail($sformatf("no resume came %0d cycles after a lookup request", rel));
      end
    end
  endtask

  // random variant

  // Ordered traffic on six flows and unordered traffic from both streams,
  // while ports are disabled and enabled, packets are acked and time out, and
  // flows are resumed at random and 1 to 12 cycles after each pin-down drop.
  // Last, every port is enabled and every flow resumed with its pin released,
  // and each flow must send again.
  task automatic test_resume_random();
    int dsts[6];
    int classes[6];
    int used[int];
    int last[$];
    p_gap = 20;
    p_id = 95;
    p_evt_ready = 90;
    p_drain = 80;
    p_mismatch = 0;
    p_bad = 0;
    p_ack = 8;
    p_timeout = 30;
    p_port_flip = 4;
    race_check = 1;
    race_react = 1;
    race_resume_rate = 15;
    for (int k = 0; k < 6; k++) begin
      int f;
      do begin
        dsts[k] = 'ha00 + rnd(64);
        classes[k] = rnd(NUM_CLASSES);
        f = int'(flow_hash(NID_W'(dsts[k]), CLASS_W'(classes[k])));
      end while (used.exists(
          f
      ));
      used[f] = 1;
      race_flows.push_back(f);
    end
    for (int i = 0; i < 700; i++) begin
      int k;
      k = rnd(6);
      if (rnd(100) < 80) void'(make_packet(rnd(NS), classes[k], 1, 1 + rnd(200), dsts[k]));
      else void'(make_packet(rnd(NS), rnd(NUM_CLASSES), 0, 1 + rnd(200), 'hb00 + rnd(4)));
    end
    run_until_done(100000);
    if (missed_resumes == 0) fail("no resume came between a lookup request and its result");

    p_port_flip = 0;
    p_timeout = 0;
    race_react = 0;
    race_resume_rate = 0;
    port_down = '0;
    repeat (20) step();
    foreach (race_flows[k]) schedule_resume(race_flows[k], cyc, 1);
    repeat (20) step();
    for (int k = 0; k < 6; k++) begin
      for (int s = 0; s < NS; s++) begin
        packet p;
        p = make_packet(s, classes[k], 1, 64, dsts[k]);
        last.push_back(p.num);
      end
    end
    run_until_done(20000);
    foreach (last[i]) begin
      if (pkts[last[i]].seen_egress != 1) begin
        fail($sformatf("packet %0d after the last resume %s", last[i], outcome(pkts[last[i]])));
      end
    end
  endtask
