// faults the fabric applies to one packet or ack flit toward an instance
localparam int FAULT_NONE = 0;
localparam int FAULT_CRC = 1;
localparam int FAULT_NID = 2;
localparam int FAULT_CUT = 3;
localparam int FAULT_ORPHAN = 4;
localparam int FAULT_ACK_NO_HEAD = 5;
localparam int FAULT_ACK_NO_TAIL = 6;

// a packet held by the fabric between two links
class brg_fab_pkt;
  bit [511:0] flits[$];
  int vc;
  bit is_ack;
  bit ordered;
  int from_side;
  int from_port;
  int to_side;
  int to_port;
  longint t_ready;
endclass

// the fabric end of one Bergamo port
class brg_fab_link;
  brg_top_sb sb;
  int side;
  int port;

  // line pacing, in units of 1/2944 flit per cycle
  int duty;
  int tx_acc;
  int rx_acc;
  bit up;
  bit tx_ready;

  // the egress is held (tx_ready low) while the fabric end still sends toward Bergamo
  bit tx_hold;

  // the MAC keeps i_tx_ready high while the link is down
  bit ready_while_down;

  // receive side: credits given to the Bergamo egress
  bit in_wait_ack;
  bit in_init_due;
  bit in_confirm_due;
  bit in_confirmed;
  bit in_init_out;
  bit [3:0] in_seq;
  longint in_init_sent;
  int in_used_rsv[M_VCS];
  int in_used_sh;
  longint ret_time[$];
  int ret_vc[$];
  bit ret_pool[$];
  int pend_rsv[M_VCS];
  int pend_sh;
  longint pend_since;
  longint last_rsv_ret[M_VCS];
  bit quarter;
  int quarter_acc;
  brg_fab_pkt open[M_VCS];
  int rtt;

  // free space the fabric gives in its INIT, and returns held back per VC
  int cap_rsv[M_VCS];
  int cap_sh;
  bit hold_vc[M_VCS];

  // send side: credits from the Bergamo ingress
  bit eg_applied;
  bit eg_confirmed;
  bit [3:0] eg_seq;
  int cr_rsv[M_VCS];
  int cr_sh;
  int init_rsv[M_VCS];
  int init_sh;
  int out_rsv[M_VCS];
  int out_sh;
  bit ack_due;
  bit [3:0] ack_seq;

  // the INIT_ACK and the confirming control flit leave after a random delay
  int answer_delay;
  longint ack_ready;
  longint confirm_ready;

  // INIT of the Bergamo ingress that has not been answered yet
  bit dut_wait;
  bit [3:0] dut_wait_seq;
  bit dut_acked_valid;
  bit [3:0] dut_acked_seq;
  bit dut_first_init;
  brg_fab_pkt q[M_VCS][$];
  int idx[M_VCS];
  int rr;
  bit [7:0] hint;
  bit [7:0] hint_sent;

  // faults
  int overrun;
  bit cut_on_overrun;

  // a packet toward Bergamo cut before its tail stays open there until the next head of its
  // VC, and the flits counted by the fabric as sent toward Bergamo
  bit open_cut[M_VCS];
  bit orphan_open[M_VCS];
  int cut_at[M_VCS];
  brg_pkt cut_pkts[$];
  longint sent_heads;
  longint sent_acks;
  longint sent_crc;
  longint sent_nid;
  longint sent_framing;
  longint heads_from_dut;
  longint acks_from_dut;

  // the Bergamo egress has had no INIT since its link came up or it was reset
  bit strict_init;
  longint data_before_init_ack;
  longint data_before_confirm;
  longint bare_ctrl_while_waiting;
  longint returns_ignored;
  longint repeats_ignored;
  longint fresh_inits;

  // drops inside the INIT handshake: after the fabric sends INIT, after Bergamo's INIT
  // arrives (its INIT_ACK never leaves), or after the fabric sends an INIT_ACK
  bit drop_on_init;
  bit drop_on_dut_init;
  bit drop_on_init_ack;
  bit down_next;

  // INIT repeats and held returns: the next INIT_ACK to Bergamo leaves hold_ack cycles
  // late, INIT_ACKs from Bergamo are lost until the fabric repeats its INIT, and no
  // credit returns while held
  int hold_ack;
  bit lose_init_ack;
  bit hold_returns;
  longint dut_init_last;
  longint dut_repeats;
  longint dut_repeat_gap_min;
  longint dut_repeat_gap_max;
  longint fabric_repeats;
  int drops_in_init[3];
  int rises;
  int falls;

  // statistics
  longint idle_with_credit;
  longint idle_without_credit;
  longint to_dut_blocked;
  longint to_dut_empty;
  longint flits_from_dut;
  longint vc_flits_from_dut[M_VCS];
  longint flits_to_dut;
  longint ctrl_from_dut;
  longint acks_inside_packet;
  longint dropped_uninit;
  longint lost_in_handshake;
  longint inits_from_dut;
  longint restarts;
  longint dut_restarts;
  longint fresh_from_dut;

  function new(brg_top_sb board, int side_index, int port_index);
    sb = board;
    side = side_index;
    port = port_index;
    duty = 2000;
    rtt = 345;
    answer_delay = 48;
    for (int v = 0; v < M_VCS; v++) cap_rsv[v] = M_RSV_CREDITS;
    cap_sh = M_SHARED_CREDITS;
    in_seq = 0;
    dut_first_init = 1;
    clear();
  endfunction

  function void clear();
    in_wait_ack = 0;
    in_init_due = 0;
    in_confirm_due = 0;
    in_confirmed = 0;
    for (int v = 0; v < M_VCS; v++) begin
      in_used_rsv[v] = 0;
      pend_rsv[v] = 0;
      cr_rsv[v] = 0;
      out_rsv[v] = 0;
      init_rsv[v] = 0;
      open[v] = null;
      last_rsv_ret[v] = 0;
    end
    in_used_sh = 0;
    pend_sh = 0;
    cr_sh = 0;
    out_sh = 0;
    init_sh = 0;
    ret_time.delete();
    ret_vc.delete();
    ret_pool.delete();
    eg_applied = 0;
    eg_confirmed = 0;
    eg_seq = 0;
    ack_due = 0;
    dut_wait = 0;
    dut_acked_valid = 0;
  endfunction

  function string name();
    return $sformatf("fabric %s port %0d", side == 0 ? "A" : "B", port);
  endfunction

  // the rest of a packet that was being sent is discarded
  function void abandon_sends();
    for (int v = 0; v < M_VCS; v++) begin
      if (idx[v] > 0) begin
        void'(q[v].pop_front());
        idx[v] = 0;
      end
    end
  endfunction

  function int draw_delay();
    if (answer_delay == 0 || $urandom_range(1) == 0) return 0;
    return $urandom_range(answer_delay, 1);
  endfunction

  function void drop_open();
    for (int v = 0; v < M_VCS; v++) begin
      if (sb.track_lost && open[v] != null && !open[v].is_ack && open[v].from_side < 2)
        sb.on_lost(open[v].from_side, open[v].flits[0]);
      open[v] = null;
    end
  endfunction

  // sequence 0 asks the Bergamo end to start over, a fresh INIT uses 1 to 15
  function void start_init(bit fresh);
    bit [3:0] previous;
    previous = in_seq;
    if (fresh) begin
      do in_seq = 4'($urandom_range(15, 1)); while (in_seq == previous);
      fresh_inits++;
    end else begin
      in_seq = 0;
    end
    in_init_due = 1;
    in_wait_ack = 1;
    in_confirm_due = 0;
    in_confirmed = 0;
    in_init_out = 0;
    drop_open();
  endfunction

  function void link_down();
    if (up) falls++;
    up = 0;
    down_next = 0;
    sb.discard_possible[side] = 1;
    abandon_sends();
    clear();
    dut_first_init = 1;
  endfunction

  function void link_up(longint cycle);
    if (!up) rises++;
    up = 1;
    start_init(0);
    strict_init = 1;
  endfunction

  // a fresh INIT of the fabric end with the free space it gives now
  function void reinit();
    start_init(1);
  endfunction

  // the fabric end restarts: the Bergamo egress keeps its old credits until our INIT arrives
  function void restart(longint cycle);
    restarts++;
    abandon_sends();
    clear();
    start_init(0);
    strict_init = 0;
  endfunction

  // the instance is reset: its egress has no credits and its ingress starts over
  function void peer_reset();
    strict_init = 1;
    in_confirmed = 0;
    dut_wait = 0;
    dut_acked_valid = 0;
    dut_first_init = 1;
  endfunction

  function void take_ctrl(bit [511:0] flit, side_t sd, longint cycle);
    ctrl_t c;
    bit waiting;
    ctrl_from_dut++;
    c = ctrl_unpack(flit);
    if (flit[511:54] != '0) sb.fail($sformatf("%s: control flit reserved bits set", name()));
    if (sd.vc != 0 || sd.head || sd.tail || sd.pool)
      sb.fail($sformatf("%s: control flit sideband vc/head/tail/pool not zero", name()));
    if (c.hint != 0) sb.fail($sformatf("%s: Bergamo sent a nonzero hint %0d", name(), c.hint));
    sb.checks++;

    waiting = in_wait_ack;

    // the Bergamo ingress puts its INIT on every control flit until the INIT_ACK reaches it
    if (!c.init && dut_wait) begin
      bare_ctrl_while_waiting++;
      sb.fail($sformatf(
              "%s: control flit without INIT while Bergamo waits for the INIT_ACK of sequence %0d",
              name(),
              dut_wait_seq
              ));
    end

    if (c.init) begin
      inits_from_dut++;

      // a repeat of the INIT still waiting for its INIT_ACK, about 1,024 cycles on
      if (dut_wait && c.init_seq == dut_wait_seq) begin
        if (cycle - dut_init_last >= 1000) begin
          if (dut_repeats == 0 || cycle - dut_init_last < dut_repeat_gap_min)
            dut_repeat_gap_min = cycle - dut_init_last;
          if (cycle - dut_init_last > dut_repeat_gap_max) dut_repeat_gap_max = cycle - dut_init_last;
          dut_repeats++;
          dut_init_last = cycle;
        end
      end else begin
        dut_init_last = cycle;
      end
      if (dut_first_init && c.init_seq != 0)
        sb.fail($sformatf(
                "%s: first INIT after link-up or reset has sequence %0d, not 0", name(), c.init_seq
                ));
      dut_first_init = 0;
      if (dut_wait && c.init_seq != dut_wait_seq)
        sb.fail($sformatf(
                "%s: INIT sequence changed from %0d to %0d while waiting for its INIT_ACK",
                name(),
                dut_wait_seq,
                c.init_seq
                ));
      if (!(dut_acked_valid && dut_acked_seq == c.init_seq)) begin
        dut_wait = 1;
        dut_wait_seq = c.init_seq;
      end
      for (int v = 0; v < M_VCS; v++)
      if (int'(c.ret_rsv[v]) > M_RSV_CREDITS)
        sb.fail($sformatf("%s: INIT reserved %0d on VC %0d above 16", name(), int'(c.ret_rsv[v]), v
                ));
      if (int'(c.ret_shared) > M_SHARED_CREDITS)
        sb.fail($sformatf("%s: INIT shared %0d above 208", name(), int'(c.ret_shared)));

      // every INIT is answered, a repeat of the last one applied changes nothing
      if (!ack_due) begin
        ack_ready = cycle + longint'(draw_delay()) + longint'(hold_ack);
        hold_ack  = 0;
      end
      ack_due = 1;
      ack_seq = c.init_seq;
      if (eg_applied && c.init_seq != 0 && c.init_seq == eg_seq) begin
        repeats_ignored++;
      end else begin
        if (c.init_seq != 0) fresh_from_dut++;
        abandon_sends();
        for (int v = 0; v < M_VCS; v++) begin
          cr_rsv[v]   = int'(c.ret_rsv[v]);
          init_rsv[v] = int'(c.ret_rsv[v]);
          out_rsv[v]  = M_RSV_CREDITS - int'(c.ret_rsv[v]);
        end
        cr_sh = int'(c.ret_shared);
        init_sh = int'(c.ret_shared);
        out_sh = M_SHARED_CREDITS - int'(c.ret_shared);
        eg_applied = 1;
        eg_confirmed = 0;
        eg_seq = c.init_seq;
      end

      // sequence 0: the instance restarted, so the fabric ingress starts over too
      if (c.init_seq == 0) begin
        dut_restarts++;
        drop_open();
        if (!waiting) begin
          start_init(1);
        end
      end

      if (drop_on_dut_init) begin
        drop_on_dut_init = 0;
        down_next = 1;
        drops_in_init[1]++;
      end
    end else if (!eg_applied) begin
      for (int v = 0; v < M_VCS; v++) if (c.ret_rsv[v] != 0) returns_ignored++;
      if (c.ret_shared != 0) returns_ignored++;
    end else begin
      eg_confirmed = 1;
      for (int v = 0; v < M_VCS; v++) begin
        if (int'(c.ret_rsv[v]) != 0) begin
          out_rsv[v] -= int'(c.ret_rsv[v]);
          cr_rsv[v] += int'(c.ret_rsv[v]);
          if (out_rsv[v] < 0)
            sb.fail($sformatf(
                    "%s: %0d reserved credits of VC %0d returned beyond those spent",
                    name(),
                    -out_rsv[v],
                    v
                    ));
        end
      end
      if (int'(c.ret_shared) != 0) begin
        out_sh -= int'(c.ret_shared);
        cr_sh += int'(c.ret_shared);
        if (out_sh < 0)
          sb.fail($sformatf("%s: %0d shared credits returned beyond those spent", name(), -out_sh));
      end
    end

    // Every control flit of the fabric carries its INIT while it waits, so Bergamo
    // answers the INIT again with each one. All those INIT_ACKs are lost, so that the
    // repeat after 1,024 cycles is certain whatever the answer delays.
    if (c.init_ack && lose_init_ack && in_wait_ack && in_init_out && c.init_ack_seq == in_seq)
      c.init_ack = 0;

    // the INIT_ACK is confirmed by the next control flit without INIT
    if (c.init_ack && in_wait_ack && in_init_out && c.init_ack_seq == in_seq) begin
      in_wait_ack = 0;
      in_init_due = 0;
      in_confirm_due = 1;
      confirm_ready = cycle + longint'(draw_delay());
      drop_open();
    end
  endfunction

  // Bergamo sent the flit before our INIT reached it, so the handshake drops it. It is
  // checked as sent, and its packet, or the packets its ack pairs name, must time out.
  function void lose_in_handshake(bit [511:0] flit, int v, longint cycle);
    ack_t  a;
    int    dst;
    string when;
    if (v == VC_ACK) begin
      sb.on_tx_ack(side, port, flit, cycle);
      a   = ack_unpack(flit[255:0]);
      dst = sb.side_of(a.dst_nid);
      if (dst == 0 || dst == 1) sb.on_ack_lost(dst, flit);
    end else begin
      sb.on_tx_header(side, port, flit, v, cycle);
      sb.on_lost(side, flit);
    end
    lost_in_handshake++;
    when = "before our INIT left";
    if (in_init_out) when = $sformatf("%0d cycles after our INIT", cycle - in_init_sent);
    $display("%s: %s on VC %0d lost in the handshake at cycle %0d, %s", name(),
             v == VC_ACK ? "ack flit" : "head flit", v, cycle, when);
  endfunction

  function void take_data(brg_top_fabric fab, bit [511:0] flit, side_t sd, longint cycle);
    int v;
    flits_from_dut++;
    v = int'(sd.vc);
    if (v < M_VCS) vc_flits_from_dut[v]++;
    if (v == VC_ACK) acks_from_dut++;
    else if (sd.head) heads_from_dut++;
    if (v == VC_ACK && (open[0] != null || open[1] != null)) acks_inside_packet++;
    if (v >= M_VCS) begin
      sb.fail($sformatf("%s: data flit on VC %0d", name(), v));
      return;
    end
    // before the confirming control flit only flits sent under the old credit view may arrive
    if (!in_confirmed) begin
      if (strict_init) begin
        data_before_init_ack++;
        sb.fail(
            $sformatf(
            "%s: data flit on VC %0d from an egress with no INIT since link-up or reset", name(), v
            ));
      end else if (!in_wait_ack) begin
        data_before_confirm++;
        sb.fail($sformatf(
                "%s: data flit on VC %0d after the INIT_ACK of sequence %0d and before the confirming control flit",
                name(),
                v,
                in_seq
                ));
      end else if (sb.track_lost && sd.head) begin
        lose_in_handshake(flit, v, cycle);
      end
      dropped_uninit++;
      return;
    end

    // credit check against own accounting
    if (sd.pool == 0) begin
      if (in_used_rsv[v] >= cap_rsv[v])
        sb.fail($sformatf("%s: reserved credit overrun on VC %0d (%0d given)", name(), v,
                          cap_rsv[v]));
      in_used_rsv[v]++;
    end else begin
      if (in_used_sh >= cap_sh)
        sb.fail($sformatf("%s: shared credit overrun (%0d given)", name(), cap_sh));
      if (in_used_rsv[v] < cap_rsv[v] && cycle - last_rsv_ret[v] > 32)
        sb.fail($sformatf(
                "%s: shared credit spent with %0d reserved credits of VC %0d left",
                name(),
                cap_rsv[v] - in_used_rsv[v],
                v
                ));
      in_used_sh++;
    end
    sb.checks++;
    ret_time.push_back(cycle + longint'(rtt));
    ret_vc.push_back(v);
    ret_pool.push_back(sd.pool);

    // packet framing per VC
    if (sd.head) begin
      if (open[v] != null)
        sb.fail($sformatf("%s: head flit inside an open packet on VC %0d", name(), v));
      open[v] = new();
      open[v].vc = v;
      open[v].is_ack = (v == VC_ACK);
      open[v].from_side = side;
      open[v].from_port = port;
      if (flit[511:288] != '0)
        sb.fail($sformatf("%s: header flit bits above 287 not zero", name()));
      if (!crc_ok(flit))
        sb.fail($sformatf("%s: header CRC wrong on a flit sent by Bergamo", name()));
      if (v == VC_ACK) begin
        if (!sd.tail) sb.fail($sformatf("%s: ack flit without tail", name()));
        sb.on_tx_ack(side, port, flit, cycle);
      end else begin
        open[v].ordered = flit[104];
        sb.on_tx_header(side, port, flit, v, cycle);
      end
    end else if (open[v] == null) begin
      sb.fail($sformatf("%s: body flit without a head on VC %0d", name(), v));
      return;
    end
    open[v].flits.push_back(flit);
    if (open[v].flits.size() > M_MAX_PAYLOAD_FLITS + 1)
      sb.fail($sformatf("%s: packet longer than 65 flits on VC %0d", name(), v));
    if (sd.tail) begin
      if (v != VC_ACK && open[v].flits.size() != payload_flits(open[v].flits[0][28:16]) + 1)
        sb.fail($sformatf(
                "%s: packet of %0d flits for len %0d",
                name(),
                open[v].flits.size(),
                open[v].flits[0][28:16]
                ));
      fab.route(open[v], cycle);
      open[v] = null;
    end
  endfunction

  function void release_returns(longint cycle);
    int i;
    i = 0;
    while (!hold_returns && i < ret_time.size() && ret_time[i] <= cycle) begin
      if (hold_vc[ret_vc[i]]) begin
        i++;
        continue;
      end
      if (quarter) begin
        if (quarter_acc < 2944) break;
        quarter_acc -= 2944;
      end
      if (pend_rsv[0] == 0 && pend_rsv[1] == 0 && pend_rsv[2] == 0 && pend_sh == 0)
        pend_since = cycle;
      if (ret_pool[i]) pend_sh++;
      else pend_rsv[ret_vc[i]]++;
      ret_time.delete(i);
      ret_vc.delete(i);
      ret_pool.delete(i);
    end
    if (quarter && quarter_acc < 2944) quarter_acc += 500;
  endfunction

  function int pending_returns();
    return pend_rsv[0] + pend_rsv[1] + pend_rsv[2] + pend_sh;
  endfunction

  // control flit when due, else one data flit, else idle
  function bit next_flit(brg_top_fabric fab, longint cycle, output bit [511:0] flit,
                         output bit [5:0] side_bits);
    ctrl_t c;
    side_t sd;
    int pick;
    bit ctrl_due;
    bit ack_now;
    bit flit_overrun_cut;
    int fault;
    int keep;
    int ack_fault;

    flit_overrun_cut = 0;
    if (in_wait_ack && in_init_out && cycle - in_init_sent >= 1024) in_init_due = 1;
    ack_now = ack_due && cycle >= ack_ready;
    ctrl_due = in_init_due || ack_now || (in_confirm_due && cycle >= confirm_ready) ||
        pending_returns() >= 16 ||
        (pending_returns() > 0 && cycle - pend_since >= 8) || hint != hint_sent;
    if (ctrl_due) begin
      c.init = 0;
      c.init_seq = 0;
      c.init_ack = ack_now;
      c.init_ack_seq = ack_now ? ack_seq : 4'd0;
      c.hint = hint;
      c.ret_shared = 0;
      for (int v = 0; v < M_VCS; v++) c.ret_rsv[v] = 0;
      if (in_wait_ack) begin
        // while waiting every control flit carries the INIT, and returns are held
        c.init = 1;
        c.init_seq = in_seq;
        for (int v = 0; v < M_VCS; v++) begin
          c.ret_rsv[v] = 9'(cap_rsv[v]);
          in_used_rsv[v] = 0;
          pend_rsv[v] = 0;
        end
        c.ret_shared = 9'(cap_sh);
        in_used_sh = 0;
        pend_sh = 0;
        ret_time.delete();
        ret_vc.delete();
        ret_pool.delete();
        if (in_init_due) begin
          if (in_init_out) begin
            fabric_repeats++;
            lose_init_ack = 0;
          end
          in_init_due  = 0;
          in_init_out  = 1;
          in_init_sent = cycle;
          if (drop_on_init) begin
            drop_on_init = 0;
            down_next = 1;
            drops_in_init[0]++;
          end
        end
      end else begin
        for (int v = 0; v < M_VCS; v++) begin
          c.ret_rsv[v] = 9'(pend_rsv[v]);
          in_used_rsv[v] -= pend_rsv[v];
          if (pend_rsv[v] > 0) last_rsv_ret[v] = cycle;
          pend_rsv[v] = 0;
        end
        c.ret_shared = 9'(pend_sh);
        in_used_sh -= pend_sh;
        pend_sh = 0;
        if (in_confirm_due) begin
          in_confirm_due = 0;
          in_confirmed = 1;
          strict_init = 0;
        end
      end
      if (ack_now) begin
        if (dut_wait && ack_seq == dut_wait_seq) dut_wait = 0;
        dut_acked_valid = 1;
        dut_acked_seq = ack_seq;
        ack_due = 0;
      end
      if (ack_now && drop_on_init_ack) begin
        drop_on_init_ack = 0;
        down_next = 1;
        drops_in_init[2]++;
      end
      hint_sent = hint;
      flit = '0;
      flit[255:0] = ctrl_pack(c);
      sd = '{ctrl: 1, vc: 0, head: 0, tail: 0, pool: 0};
      side_bits = side_pack(sd);
      return 1;
    end

    if (!eg_applied || !eg_confirmed) return 0;

    // ack VC first, then request and response in turn
    pick = -1;
    if (can_send(VC_ACK)) pick = VC_ACK;
    else if (can_send(rr) && can_send(1 - rr)) pick = rr;
    else if (can_send(0)) pick = 0;
    else if (can_send(1)) pick = 1;
    if (pick < 0) return 0;
    if (pick != VC_ACK) rr = 1 - pick;

    // faults of a marked packet, taken at its head
    fault = FAULT_NONE;
    if (idx[pick] == 0 && pick != VC_ACK) begin
      fault = fab.take_fault(this, q[pick][0], pick, keep);
      if (fault == FAULT_CUT) cut_at[pick] = keep;
      if (fault == FAULT_ORPHAN) begin
        // the head is never sent, its body flits arrive with no packet open
        idx[pick] = 1;
        orphan_open[pick] = 1;
        sb.on_orphan(side, port, pick, q[pick][0].from_side, q[pick][0].flits[0]);
        sent_framing++;
      end
    end

    flit = q[pick][0].flits[idx[pick]];
    sd.ctrl = 0;
    sd.vc = 2'(pick);
    sd.head = (idx[pick] == 0);
    sd.tail = (idx[pick] == q[pick][0].flits.size() - 1);
    if (overrun > 0 && cr_rsv[pick] == 0) begin
      sd.pool = 0;
      overrun--;
      sb.expect_rx_error(side, ERR_OVERRUN, port);
      if (cut_on_overrun && idx[pick] > 0 && !q[pick][0].is_ack) begin
        sb.on_cut(side, port, q[pick][0].from_side, q[pick][0].flits[0]);
        flit_overrun_cut = 1;
      end
    end else if (cr_rsv[pick] > 0) begin
      sd.pool = 0;
      cr_rsv[pick]--;
      out_rsv[pick]++;
    end else begin
      sd.pool = 1;
      cr_sh--;
      out_sh++;
    end
    if (sd.head && !q[pick][0].is_ack) begin
      open_cut[pick] = 0;
      if (fault == FAULT_CRC || (fault == FAULT_NONE && fab.corrupt_crc[side] > 0)) begin
        if (fault == FAULT_NONE) fab.corrupt_crc[side]--;
        flit[256] = !flit[256];
        sb.on_corrupt(flit, side, ERR_HDR_CRC, port, pick);
        sent_crc++;
      end else if (fault == FAULT_NID || (fault == FAULT_NONE && fab.corrupt_nid[side] > 0)) begin
        if (fault == FAULT_NONE) fab.corrupt_nid[side]--;
        sb.on_corrupt(flit, side, ERR_DST_NID, port, pick);
        flit[128] = !flit[128];
        flit = with_crc(flit[255:0]);
        sent_nid++;
      end else begin
        sent_heads++;
      end
    end

    // ack flits with a header fault or without head or tail; their pairs are lost
    if (pick == VC_ACK) begin
      ack_fault = fab.take_ack_fault(side);
      if (ack_fault != FAULT_NONE) sb.on_ack_lost(side, flit);
      case (ack_fault)
        FAULT_CRC: begin
          flit[256] = !flit[256];
          sb.expect_rx_error(side, ERR_HDR_CRC, port, VC_ACK);
          sent_crc++;
        end
        FAULT_NID: begin
          flit[152] = !flit[152];
          flit = with_crc(flit[255:0]);
          sb.expect_rx_error(side, ERR_DST_NID, port, VC_ACK);
          sent_nid++;
        end
        FAULT_ACK_NO_HEAD, FAULT_ACK_NO_TAIL: begin
          if (ack_fault == FAULT_ACK_NO_HEAD) sd.head = 0;
          else sd.tail = 0;
          sb.expect_rx_error(side, ERR_FRAMING, port, VC_ACK);
          sent_framing++;
        end
        default: begin
          sent_acks++;
          sb.on_rx_ack(side, flit, cycle + 1);
        end
      endcase
    end
    if (sd.head && !q[pick][0].is_ack) sb.on_rx_header(side, port, flit, cycle + 1, pick);
    side_bits = side_pack(sd);
    flits_to_dut++;
    idx[pick]++;
    if (cut_at[pick] > 0 && idx[pick] == cut_at[pick] && !flit_overrun_cut) begin
      // the rest of the packet is never sent, and the next head of the VC closes it
      cut_at[pick] = 0;
      open_cut[pick] = 1;
      sb.on_cut(side, port, q[pick][0].from_side, q[pick][0].flits[0], pick);
      sent_framing++;
      void'(q[pick].pop_front());
      idx[pick] = 0;
    end else if (flit_overrun_cut) begin
      // the rest of a packet cut by an overrun is not sent
      void'(q[pick].pop_front());
      idx[pick] = 0;
    end else if (idx[pick] == q[pick][0].flits.size()) begin
      void'(q[pick].pop_front());
      idx[pick] = 0;
      orphan_open[pick] = 0;
    end
    return 1;
  endfunction

  // a restart of the fabric end closes the packets that Bergamo holds open
  function void restart_tracked(longint cycle);
    for (int v = 0; v < VC_ACK; v++) begin
      if (idx[v] > 0 && !orphan_open[v]) begin
        sb.on_cut(side, port, q[v][0].from_side, q[v][0].flits[0], v);
        sent_framing++;
      end
      open_cut[v] = 0;
      orphan_open[v] = 0;
      cut_at[v] = 0;
    end
    drop_open();
    restart(cycle);
  endfunction

  // cut packets of this link that Bergamo has not delivered yet
  function int cuts_waiting();
    int n;
    n = 0;
    foreach (cut_pkts[i]) if (!cut_pkts[i].delivered) n++;
    return n;
  endfunction

  function bit can_send(int v);
    if (q[v].size() == 0) return 0;
    if (overrun > 0) return 1;
    return cr_rsv[v] > 0 || cr_sh > 0;
  endfunction

  function int queued_flits();
    int n;
    n = 0;
    for (int v = 0; v < M_VCS; v++) foreach (q[v][i]) n += q[v][i].flits.size();
    return n;
  endfunction
endclass

// remote endpoints behind the fabric, node 0 being the third node C
localparam int FAB_NODES = 16;


// a remote endpoint: takes packets at its line rate and acks them in coalesced ack flits
class brg_fab_node;
  brg_top_sb sb;
  int index;
  bit [19:0] nid;
  int duty;
  int acc;
  brg_fab_pkt q[$];
  int idx;

  // one open ack record per sender instance
  int ack_timer;
  int ack_count[2];
  bit [11:0] ack_id[2][8];
  bit [3:0] ack_gen[2][8];
  longint ack_since[2];

  // statistics
  longint flits_taken;
  longint packets_taken;
  longint ack_flits;
  longint ack_pairs;

  function new(brg_top_sb board, int node_index, bit [19:0] node_nid);
    sb = board;
    index = node_index;
    nid = node_nid;
    duty = 2000;
    ack_timer = 64;
  endfunction

  function int queued_flits();
    int n;
    n = -idx;
    foreach (q[i]) n += q[i].flits.size();
    return n;
  endfunction

  function int open_pairs();
    return ack_count[0] + ack_count[1];
  endfunction

  // the ack flit leaves toward the sender and arrives after the fabric's ack delay
  function void flush(brg_top_fabric fab, int from, longint cycle);
    brg_fab_pkt a;
    ack_t rec;
    rec.dst_nid = sb.nid[from];
    rec.src_nid = nid;
    rec.count   = 4'(ack_count[from]);
    for (int i = 0; i < 8; i++) begin
      rec.pkt_id[i] = (i < ack_count[from]) ? ack_id[from][i] : '0;
      rec.gen[i] = (i < ack_count[from]) ? ack_gen[from][i] : '0;
    end
    a = new();
    a.flits.push_back(with_crc(ack_pack(rec)));
    a.vc = VC_ACK;
    a.is_ack = 1;
    a.from_side = 2 + index;
    a.to_side = from;
    a.to_port = $urandom_range(M_PORTS - 1);
    a.t_ready = cycle + longint'(fab.node_ack_delay);
    fab.delay_q.push_back(a);
    ack_flits++;
    ack_pairs += longint'(ack_count[from]);
    ack_count[from] = 0;
  endfunction

  function void add_ack(brg_top_fabric fab, int from, bit [511:0] head, longint cycle);
    if (ack_count[from] == 0) ack_since[from] = cycle;
    ack_id[from][ack_count[from]]  = head[15:4];
    ack_gen[from][ack_count[from]] = head[3:0];
    ack_count[from]++;
    if (ack_count[from] == 8) flush(fab, from, cycle);
  endfunction

  // one flit per line slot; a packet is checked and acked once its last flit is taken
  function void step(brg_top_fabric fab, longint cycle);
    for (int from = 0; from < 2; from ++)
    if (ack_count[from] > 0 && cycle - ack_since[from] >= longint'(ack_timer))
      flush(fab, from, cycle);
    acc += duty;
    if (acc < 2944) return;
    if (q.size() == 0) begin
      acc = 2944;
      return;
    end
    acc -= 2944;
    idx++;
    flits_taken++;
    if (idx < q[0].flits.size()) return;
    if (!crc_ok(q[0].flits[0]) || q[0].flits[0][147:128] != nid)
      sb.fail($sformatf(
              "node %0d: header with a wrong CRC or dst_nid %h", index, q[0].flits[0][147:128]));
    sb.on_deliver_node(index, q[0].from_side, q[0].flits, cycle);
    packets_taken++;
    if (index == 0) fab.c_delivered++;
    if (q[0].from_side < 2) add_ack(fab, q[0].from_side, q[0].flits[0], cycle);
    void'(q.pop_front());
    idx = 0;
  endfunction
endclass

// first-hop switches of both instances and the network between them
class brg_top_fabric;
  brg_top_sb sb;
  virtual brg_top_if vif[2];
  brg_fab_link link[2][M_PORTS];
  brg_fab_node node[FAB_NODES];
  brg_fab_pkt delay_q[$];
  int ord_delay;
  int min_delay;
  int max_delay;
  int hint_pct;
  bit [19:0] c_nid;
  longint c_delivered;
  int corrupt_crc[2];
  int corrupt_nid[2];
  int force_port[2];
  int node_ack_delay;

  // faults marked per packet serial or per ack flit toward an instance, or drawn at random
  int fault_kind[int];
  int fault_keep[int];
  int ack_faults[2][$];
  int rand_fault_pct[2];
  int rand_ack_fault_pct[2];
  int faults_skipped;
  int faults_applied[8];

  // cut packets of one link left undelivered, kept below the eight synthetic tails of a port
  int cut_limit;

  // unordered packets and ack flits toward an instance take a port whose link is up
  bit avoid_down;

  function new(virtual brg_top_if vif_a, virtual brg_top_if vif_b, brg_top_sb board);
    sb = board;
    vif[0] = vif_a;
    vif[1] = vif_b;
    for (int s = 0; s < 2; s++) for (int p = 0; p < M_PORTS; p++) link[s][p] = new(sb, s, p);
    ord_delay = 24;
    min_delay = 8;
    max_delay = 120;
    hint_pct = 0;
    c_nid = 20'h01B23;
    force_port = '{-1, -1};
    node_ack_delay = 345;
    cut_limit = 4;
    node[0] = new(sb, 0, c_nid);
    for (int k = 1; k < FAB_NODES; k++) node[k] = new(sb, k, 20'h02000 + 20'(k * 'h135));
  endfunction

  function void on_reset(int s);
    for (int p = 0; p < M_PORTS; p++) link[s][p].peer_reset();
  endfunction

  // the fault to apply to a data packet whose head is about to leave toward an instance
  function int take_fault(brg_fab_link l, brg_fab_pkt pkt, int v, output int keep);
    brg_pkt p;
    int kind;
    bit marked;
    keep = 0;
    if (pkt.is_ack || pkt.from_side > 1) return FAULT_NONE;
    p = sb.find_inflight(pkt.from_side, hdr_unpack(pkt.flits[0][255:0]));
    if (p == null) return FAULT_NONE;
    kind = FAULT_NONE;
    marked = fault_kind.exists(p.serial);
    if (marked) begin
      kind = fault_kind[p.serial];
      keep = fault_keep[p.serial];
      fault_kind.delete(p.serial);
    end else if (rand_fault_pct[l.side] > 0 && $urandom_range(99) < rand_fault_pct[l.side]) begin
      kind = $urandom_range(FAULT_ORPHAN, FAULT_CRC);
      keep = $urandom_range(pkt.flits.size() - 1, 1);
    end

    // a cut leaves out a body flit, an orphan sends one, and neither follows an open cut
    if ((kind == FAULT_CUT || kind == FAULT_ORPHAN) && pkt.flits.size() < 2) kind = FAULT_NONE;
    if (kind == FAULT_ORPHAN && l.open_cut[v]) kind = FAULT_NONE;
    if (kind == FAULT_CUT && l.cuts_waiting() >= cut_limit) kind = FAULT_NONE;
    if (kind == FAULT_NONE) begin
      if (marked) faults_skipped++;
      return FAULT_NONE;
    end
    if (kind == FAULT_CUT) begin
      if (keep < 1) keep = 1;
      if (keep > pkt.flits.size() - 1) keep = pkt.flits.size() - 1;
      l.cut_pkts.push_back(p);
    end
    faults_applied[kind]++;
    return kind;
  endfunction

  function int take_ack_fault(int s);
    int kinds[4] = '{FAULT_CRC, FAULT_NID, FAULT_ACK_NO_HEAD, FAULT_ACK_NO_TAIL};
    int kind;
    kind = FAULT_NONE;
    if (ack_faults[s].size() > 0) kind = ack_faults[s].pop_front();
    else if (rand_ack_fault_pct[s] > 0 && $urandom_range(99) < rand_ack_fault_pct[s])
      kind = kinds[$urandom_range(3)];
    if (kind != FAULT_NONE) faults_applied[kind]++;
    return kind;
  endfunction

  function void set_link(int s, int p, bit up, longint cycle);
    if (up && !link[s][p].up) link[s][p].link_up(cycle);
    if (!up && link[s][p].up) link[s][p].link_down();
  endfunction

  // 0 and 1 are the instances, 2 + k is remote node k
  function int side_of(bit [19:0] nid);
    if (nid == sb.nid[0]) return 0;
    if (nid == sb.nid[1]) return 1;
    for (int k = 0; k < FAB_NODES; k++) if (nid == node[k].nid) return 2 + k;
    return -1;
  endfunction

  function void route(brg_fab_pkt pkt, longint cycle);
    bit [19:0] dst;
    dst = pkt.is_ack ? pkt.flits[0][171:152] : pkt.flits[0][147:128];
    pkt.to_side = side_of(dst);
    if (pkt.is_ack && pkt.to_side != 0 && pkt.to_side != 1 && sb.remote_senders) return;
    if (pkt.to_side < 0) begin
      sb.fail($sformatf("fabric: packet to unknown node %h", dst));
      return;
    end
    if (pkt.ordered && !pkt.is_ack) begin
      pkt.to_port = pkt.from_port;
      pkt.t_ready = cycle + longint'(ord_delay);
    end else begin
      pkt.to_port = $urandom_range(M_PORTS - 1);
      if (!pkt.is_ack && pkt.to_side < 2 && force_port[pkt.to_side] >= 0)
        pkt.to_port = force_port[pkt.to_side];
      if (avoid_down && pkt.to_side < 2)
        for (int k = 0; k < M_PORTS && !link[pkt.to_side][pkt.to_port].up; k++)
        pkt.to_port = (pkt.to_port + 1) % M_PORTS;
      pkt.t_ready = cycle + longint'($urandom_range(max_delay, min_delay));
    end
    delay_q.push_back(pkt);
  endfunction

  function void sample (int s, longint cycle);
    side_t sd;
    bit [511:0] flit;
    for (int p = 0; p < M_PORTS; p++) begin
      brg_fab_link l;
      l = link[s][p];
      if (l.up && l.tx_ready && !vif[s].tx_valid[p] && !l.in_wait_ack) begin
        // request VC credits the egress holds, as the fabric accounts them
        if (l.in_used_rsv[0] < M_RSV_CREDITS || l.in_used_sh < M_SHARED_CREDITS)
          l.idle_with_credit++;
        else l.idle_without_credit++;
      end
      if (!link[s][p].up || !link[s][p].tx_ready || !vif[s].tx_valid[p]) continue;
      flit = vif[s].tx_data[p*512+:512];
      sd   = side_unpack(vif[s].tx_side[p*6+:6]);
      if (sd.ctrl) link[s][p].take_ctrl(flit, sd, cycle);
      else link[s][p].take_data(this, flit, sd, cycle);
    end
  endfunction

  function void advance(longint cycle);
    brg_fab_pkt keep[$];
    foreach (delay_q[i]) begin
      if (delay_q[i].t_ready > cycle) begin
        keep.push_back(delay_q[i]);
      end else if (delay_q[i].to_side >= 2) begin
        node[delay_q[i].to_side-2].q.push_back(delay_q[i]);
      end else begin
        link[delay_q[i].to_side][delay_q[i].to_port].q[delay_q[i].vc].push_back(delay_q[i]);
      end
    end
    delay_q = keep;
    for (int s = 0; s < 2; s++) for (int p = 0; p < M_PORTS; p++) link[s][p].release_returns(cycle);
    for (int k = 0; k < FAB_NODES; k++) node[k].step(this, cycle);
  endfunction

  function void drive(int s, longint cycle);
    bit [511:0] flit;
    bit [5:0] side_bits;
    bit sent;
    for (int p = 0; p < M_PORTS; p++) begin
      brg_fab_link l;
      l = link[s][p];
      sent = 0;
      l.tx_ready = 0;
      if (l.down_next) l.link_down();
      if (!l.up && l.ready_while_down) l.tx_ready = 1;
      if (l.up) begin
        if (hint_pct > 0 && $urandom_range(999) < hint_pct) l.hint = 8'($urandom);
        l.tx_acc += l.duty;
        if (l.tx_acc >= 2944) begin
          l.tx_acc -= 2944;
          l.tx_ready = !l.tx_hold;
        end
        l.rx_acc += l.duty;
        if (l.rx_acc >= 2944) begin
          if (l.eg_confirmed && l.queued_flits() == 0) l.to_dut_empty++;
          else if (l.eg_confirmed && !l.can_send(0) && !l.can_send(1) && !l.can_send(2))
            l.to_dut_blocked++;
          if (l.next_flit(this, cycle, flit, side_bits)) begin
            l.rx_acc -= 2944;
            sent = 1;
          end else begin
            l.rx_acc = 2944;
          end
        end
      end
      vif[s].link_up[p]  <= l.up;
      vif[s].tx_ready[p] <= l.tx_ready;
      vif[s].rx_valid[p] <= sent;
      if (sent) begin
        vif[s].rx_data[p*512+:512] <= flit;
        vif[s].rx_side[p*6+:6] <= side_bits;
      end
    end
  endfunction

  function int busy();
    int n;
    n = delay_q.size();
    for (int s = 0; s < 2; s++) for (int p = 0; p < M_PORTS; p++) n += link[s][p].queued_flits();
    for (int k = 0; k < FAB_NODES; k++) n += node[k].queued_flits() + node[k].open_pairs();
    return n;
  endfunction

  function void report();
    for (int s = 0; s < 2; s++) begin
      longint inits;
      longint zero;
      longint repeats;
      longint fresh;
      longint ignored;
      longint dropped;
      longint lost;
      inits = 0;
      zero = 0;
      repeats = 0;
      fresh = 0;
      ignored = 0;
      dropped = 0;
      lost = 0;
      for (int p = 0; p < M_PORTS; p++) begin
        inits += link[s][p].inits_from_dut;
        zero += link[s][p].dut_restarts;
        repeats += link[s][p].repeats_ignored;
        fresh += link[s][p].fresh_inits;
        ignored += link[s][p].returns_ignored;
        dropped += link[s][p].dropped_uninit;
        lost += link[s][p].lost_in_handshake;
      end
      $display(
          "fabric %s: %0d INITs from Bergamo (%0d sequence 0, %0d repeats ignored), %0d fresh INITs sent, %0d returns ignored, %0d data flits dropped in the handshake (%0d heads and ack flits counted lost)",
          s == 0 ? "A" : "B", inits, zero, repeats, fresh, ignored, dropped, lost);
    end
    begin
      longint packets;
      longint acks;
      longint pairs;
      packets = 0;
      acks = 0;
      pairs = 0;
      for (int k = 0; k < FAB_NODES; k++) begin
        packets += node[k].packets_taken;
        acks += node[k].ack_flits;
        pairs += node[k].ack_pairs;
      end
      $display("fabric nodes: %0d packets taken, acked in %0d ack flits with %0d pairs", packets,
               acks, pairs);
    end
  endfunction

  // credits given and received balance once traffic has stopped
  function void check_quiet();
    for (int s = 0; s < 2; s++) begin
      for (int p = 0; p < M_PORTS; p++) begin
        brg_fab_link l;
        l = link[s][p];
        if (!l.up || !l.eg_applied) continue;
        for (int v = 0; v < M_VCS; v++) begin
          if (l.cr_rsv[v] + l.out_rsv[v] != M_RSV_CREDITS || l.out_rsv[v] != 0)
            sb.fail($sformatf(
                    "%s: VC %0d reserved credits not all returned at rest (%0d outstanding)",
                    l.name(),
                    v,
                    l.out_rsv[v]
                    ));
        end
        if (l.out_sh != 0)
          sb.fail($sformatf("%s: %0d shared credits not returned at rest", l.name(), l.out_sh));
        sb.checks++;
      end
    end
  endfunction
endclass
