// scoreboard of two instances and the third node of the fabric
class brg_top_sb;
  bit [19:0] nid[3];
  int epoch[2];
  bit [7:0] class_vc[2];

  // the class map of each instance, and packets whose VC was checked only against a class
  // whose last write is not yet decided
  brg_class_map cmap[2];
  brg_pkt vc_recheck[2][$];
  int ord_count_reads;
  int count_lo_read;
  int count_hi_read;
  int class_busy_reads;
  int class_vc_reads;
  brg_match_adapter matcher[2];

  brg_pkt all[$];
  brg_pkt unsent[2][$];
  brg_pkt inflight[longint][$];
  brg_pkt by_cookie[longint][$];
  brg_pkt by_serial[int];
  int delivered_for_ack[longint];
  int flow_next[longint];
  int flow_last[longint];
  int pin_port[longint];
  int pin_out[longint];
  bit pin_kept[longint];

  // an ordered packet discarded unsent was pinned to a port the scoreboard never saw
  bit pin_unseen[longint];
  longint frozen_at[longint];

  // ack history, to tell duplicates from early acks and unknown IDs
  brg_pkt sent_by_id[longint];
  longint ack_first_cycle[longint];
  string ack_first_where[longint];
  int ack_dup;
  int ack_early;
  int ack_unknown;
  int ack_framed;

  // a link of the instance went down, so queued packets may be discarded unsent
  bit discard_possible[2];
  int discards;

  // +ack_trace prints every delivery and every ack flit
  bit ack_trace;

  // with keep_ack_log every ack flit an instance sends is kept with its cycle
  bit keep_ack_log;
  longint ack_log_cycle[$];
  int ack_log_inst[$];
  ack_t ack_log_rec[$];

  // what each instance must raise beside the matching events, counted since its last reset:
  // a PORT_UP or PORT_DOWN for every edge of a link as the enabled instance sees it, and an
  // ERROR for every port error its counters hold, less those counted in EVT_LOST
  bit control_enable[2];
  bit [15:0] event_enable[2];
  bit [15:0] event_masked[2];
  bit link_seen[2][M_PORTS];
  int link_rises[2][M_PORTS];
  int link_falls[2][M_PORTS];
  int port_up_events[2][M_PORTS];
  int port_down_events[2][M_PORTS];
  int port_err_events[2];
  int framing_events[2];
  int framing_delivered[2];

  typedef struct {
    int       inst;
    bit [7:0] code;
    int       port;
    int       vc;
    longint   src_nid;
  } rx_err_t;
  rx_err_t rx_expect[$];
  bit [127:0] early_events[2][$];
  bit [127:0] early_matches[2][$];

  // policy of the running test
  bit allow_timeout;
  bit allow_loss;
  bit allow_drop;
  bit allow_rx_err[256];

  // the ERROR detail of a port error names its VC and the header's source NID, and a packet
  // the fabric drops in mid-packet is lost and must time out
  bit check_detail;
  bit track_lost;
  int lost_in_fabric;
  int acks_lost;

  // packets that a test forges from remote nodes toward an instance, whose deliveries and ack
  // flits the test checks itself
  bit remote_senders;

  // results
  int fails;
  longint checks;
  longint delivered;
  longint delivered_flits[3];
  longint acked;
  longint timeouts;
  longint drops;
  int ev_count[2][16];
  longint t_cmd[2];
  bit [127:0] ev_log[2][$];
  longint ev_cycle[2][$];
  int err_count[2][256];
  int port_down[2][M_PORTS];
  int port_up[2][M_PORTS];
  bit [127:0] last_error[2];
  longint t_pin_down_drop[2];
  int inject_latency[$];
  int eject_latency[$];
  int serial_next;
  longint now;

  function new();
    for (int i = 0; i < 2; i++) begin
      matcher[i] = new();
      cmap[i] = new();
      class_vc[i] = 8'hF0;
      event_enable[i] = 16'h1FFF;
    end
    ack_trace = $test$plusargs("ack_trace");
  endfunction

  function void fail(string msg);
    fails++;
    if (fails <= 30) $display("FAIL %s", msg);
    if (fails == 30) $display("further failures not printed");
  endfunction

  function int side_of(bit [19:0] n);
    for (int i = 0; i < 3; i++) if (nid[i] == n) return i;
    return -1;
  endfunction

  function longint flow_key(brg_pkt p);
    return (longint'(p.epoch) << 40) | (longint'(p.src) << 32) | (longint'(p.cmd.dst_nid) << 3) |
        longint'(p.cmd.cls);
  endfunction

  function longint entry_key(brg_pkt p);
    return (longint'(p.epoch) << 40) | (longint'(p.src) << 32) |
        longint'(flow_hash(p.cmd.dst_nid, p.cmd.cls));
  endfunction

  function longint id_key(int src, bit [11:0] pkt_id, bit [3:0] gen);
    return (longint'(src) << 16) | (longint'(pkt_id) << 4) | longint'(gen);
  endfunction

  function longint ack_key(int recv, int src, bit [11:0] pkt_id, bit [3:0] gen);
    return (longint'(recv) << 20) | id_key(src, pkt_id, gen);
  endfunction

  function longint cookie_key(int inst, bit [15:0] cookie);
    return (longint'(inst) << 16) | longint'(cookie);
  endfunction

  // a packet for the hosts to offer
  function brg_pkt make_pkt(int src, int stream, send_t cmd, int nbeats = -1);
    brg_pkt p;
    int n;
    cmd.cookie = 16'(serial_next);
    p = new(serial_next, src, stream, cmd);
    serial_next++;
    n = (nbeats < 0) ? stream_beats(cmd.len) : nbeats;
    for (int i = 0; i < n; i++) begin
      bit [511:0] d;
      for (int w = 0; w < 16; w++) d[32*w+:32] = $urandom;
      p.beats.push_back(d);
    end
    return p;
  endfunction

  function void on_accept(int inst, int stream, brg_pkt p, longint cycle);
    longint k;
    p.src_nid = nid[inst];
    p.epoch = epoch[inst];
    p.t_accept = cycle;
    all.push_back(p);
    by_serial[p.serial] = p;
    by_cookie[cookie_key(inst, p.cmd.cookie)].push_back(p);
    if (p.cmd.ordered && !p.bad()) begin
      k = flow_key(p);
      if (!flow_next.exists(k)) flow_next[k] = 0;
      p.flow_seq = flow_next[k];
      flow_next[k]++;
    end
    if (!p.bad()) unsent[inst].push_back(p);
    cmap[inst].track(p);
  endfunction

  function void on_complete(brg_pkt p, longint cycle);
    p.complete = 1;
  endfunction

  function brg_pkt find_unsent(int inst, hdr_t h);
    foreach (unsent[inst][i]) begin
      if (unsent[inst][i].same_fields(h)) begin
        brg_pkt p;
        p = unsent[inst][i];
        unsent[inst].delete(i);
        return p;
      end
    end
    return null;
  endfunction

  function brg_pkt find_inflight(int src, hdr_t h);
    longint k;
    k = id_key(src, h.pkt_id, h.gen);
    if (!inflight.exists(k)) return null;
    foreach (inflight[k][i]) begin
      if (inflight[k][i].same_fields(h) && !inflight[k][i].delivered) return inflight[k][i];
    end
    return null;
  endfunction

  function void drop_inflight(brg_pkt p);
    longint k;
    k = id_key(p.src, p.pkt_id, p.gen);
    if (!inflight.exists(k)) return;
    foreach (inflight[k][i]) begin
      if (inflight[k][i] == p) begin
        inflight[k].delete(i);
        break;
      end
    end
    if (inflight[k].size() == 0) inflight.delete(k);
  endfunction

  function void on_tx_header(int inst, int port, bit [511:0] flit, int vc, longint cycle);
    hdr_t   h;
    brg_pkt p;
    longint e;
    h = hdr_unpack(flit[255:0]);
    if (flit[255:148] != '0)
      fail($sformatf("inst %0d port %0d: header reserved bits set", inst, port));
    if (h.src_nid != nid[inst])
      fail($sformatf(
           "inst %0d port %0d: header src_nid %h, LOCAL_NID is %h", inst, port, h.src_nid, nid[inst]
           ));
    p = find_unsent(inst, h);
    if (p != null) begin
      case (cmap[inst].vc_check(int'(h.cls), p.t_accept, cycle, vc))
        0: fail($sformatf("inst %0d port %0d: %s sent on VC %0d, %s", inst, port, p.describe(), vc,
                          map_text(inst, p.t_accept, cycle)));
        2: vc_recheck[inst].push_back(p);
        default: ;
      endcase
    end
    if (p == null) begin
      fail($sformatf(
           "inst %0d port %0d: sent a packet no host offered (dst %h cls %0d tag %h len %0d)",
           inst,
           port,
           h.dst_nid,
           h.cls,
           h.tag,
           h.len
           ));
      return;
    end
    checks++;
    p.sent = 1;
    p.tx_vc = vc;
    p.tx_port = port;
    p.t_tx = cycle;
    p.pkt_id = h.pkt_id;
    p.gen = h.gen;
    inflight[id_key(inst, h.pkt_id, h.gen)].push_back(p);
    sent_by_id[id_key(inst, h.pkt_id, h.gen)] = p;
    inject_latency.push_back(int'(cycle - p.t_accept));

    if (p.cmd.ordered) begin
      e = entry_key(p);
      if (frozen_at.exists(e) && p.t_accept > frozen_at[e])
        fail($sformatf(
             "%s sent although its flow entry froze at cycle %0d", p.describe(), frozen_at[e]));
      if (pin_port.exists(e) && pin_port[e] != port) begin
        if (pin_kept.exists(e) && pin_kept[e] && !pin_unseen.exists(e))
          fail($sformatf(
               "%s left its kept pin on port %0d for port %0d", p.describe(), pin_port[e], port));
        if (pin_out[e] != 0)
          fail($sformatf(
               "%s moved from port %0d to %0d with %0d earlier packets undelivered",
               p.describe(),
               pin_port[e],
               port,
               pin_out[e]
               ));
        checks++;
      end
      pin_port[e] = port;
      pin_unseen.delete(e);
      if (!pin_out.exists(e)) pin_out[e] = 0;
      pin_out[e]++;
    end
  endfunction

  // the maps that may have been in effect at a select between first beat and header
  function string map_text(int inst, longint t1, longint t2);
    int lo;
    int hi;
    string t;
    cmap[inst].span(t1, t2, lo, hi);
    t = $sformatf("CLASS_VC from cycle %0d to %0d:", t1, t2);
    for (int k = lo; k <= hi; k++)
    t = {t, $sformatf(" %h (undecided %h)", cmap[inst].map[k], cmap[inst].unsure[k])};
    return t;
  endfunction

  // packets whose VC check waited for a write to be decided
  function void recheck_vc(int inst);
    for (int i = 0; i < vc_recheck[inst].size(); i++) begin
      brg_pkt p;
      int r;
      p = vc_recheck[inst][i];
      r = cmap[inst].vc_check(int'(p.cmd.cls), p.t_accept, p.t_tx, p.tx_vc);
      if (r == 2) continue;
      if (r == 0)
        fail($sformatf("inst %0d: %s sent on VC %0d, %s", inst, p.describe(), p.tx_vc, map_text(
                       inst, p.t_accept, p.t_tx)));
      checks++;
      vc_recheck[inst].delete(i);
      i--;
    end
  endfunction

  // an ack flit on its way into the sender: the packets it names may be freed from now on
  function void on_rx_ack(int inst, bit [511:0] flit, longint cycle);
    ack_t a;
    a = ack_unpack(flit[255:0]);
    for (int i = 0; i < a.count && i < 8; i++) begin
      longint k;
      k = id_key(inst, a.pkt_id[i], a.gen[i]);
      if (sent_by_id.exists(k) && sent_by_id[k].t_ack_in == 0) sent_by_id[k].t_ack_in = cycle;
    end
  endfunction

  function void settle_pin(brg_pkt p);
    longint e;
    if (!p.cmd.ordered || !p.sent) return;
    e = entry_key(p);
    if (pin_out.exists(e) && pin_out[e] > 0) pin_out[e]--;
  endfunction

  function void on_rx_header(int inst, int port, bit [511:0] flit, longint cycle, int vc = -1);
    hdr_t h;
    brg_pkt p;
    int src;
    h   = hdr_unpack(flit[255:0]);
    src = side_of(h.src_nid);
    if (src < 0 || src > 1) return;
    p = find_inflight(src, h);
    if (p != null && p.t_rx_head == 0) begin
      p.t_rx_head = cycle;
      p.rx_port   = port;
      p.rx_vc     = vc;
    end
  endfunction

  function void on_corrupt(bit [511:0] flit, int inst, bit [7:0] code, int port, int vc = -1);
    hdr_t h;
    brg_pkt p;
    h = hdr_unpack(flit[255:0]);
    p = find_inflight(side_of(h.src_nid), h);
    if (p != null) p.corrupt = 1;
    expect_rx_error(inst, code, port, vc, check_detail ? longint'(h.src_nid) : -1);
  endfunction

  // body flits of a packet whose head the fabric left out: FRAMING, and the packet is lost
  function void on_orphan(int inst, int port, int vc, int from, bit [511:0] head);
    brg_pkt p;
    p = find_inflight(from, hdr_unpack(head[255:0]));
    if (p == null) begin
      fail($sformatf("inst %0d port %0d: the packet sent without its head is unknown", inst, port));
      return;
    end
    p.corrupt = 1;
    expect_rx_error(inst, ERR_FRAMING, port, vc);
  endfunction

  // an ack flit dropped by the receiving instance: the packets it names time out
  function void on_ack_lost(int inst, bit [511:0] flit);
    ack_t a;
    a = ack_unpack(flit[255:0]);
    for (int i = 0; i < a.count && i < 8; i++) begin
      longint k;
      k = id_key(inst, a.pkt_id[i], a.gen[i]);
      if (sent_by_id.exists(k)) sent_by_id[k].expect_timeout = 1;
      else fail($sformatf("inst %0d: a dropped ack flit names ID %0d gen %0d, never sent", inst,
                          a.pkt_id[i], a.gen[i]));
      acks_lost++;
    end
  endfunction

  // a packet of an instance that the fabric end dropped in mid-packet at an INIT
  function void on_lost(int from, bit [511:0] head);
    brg_pkt p;
    p = find_inflight(from, hdr_unpack(head[255:0]));
    if (p == null) return;
    p.corrupt = 1;
    lost_in_fabric++;
  endfunction

  // a packet cut by an overrun body flit: closed as a framing error and never acked
  function void on_cut(int inst, int port, int from, bit [511:0] head, int vc = -1);
    brg_pkt p;
    p = find_inflight(from, hdr_unpack(head[255:0]));
    if (p == null) begin
      fail($sformatf("inst %0d port %0d: the packet cut by an overrun is unknown", inst, port));
      return;
    end
    p.cut = 1;
    p.expect_timeout = 1;
    expect_rx_error(inst, ERR_FRAMING, port, vc);
    $display("cut: %s on port %0d of inst %0d", p.describe(), port, inst);
  endfunction

  function void expect_rx_error(int inst, bit [7:0] code, int port, int vc = -1,
                               longint src_nid = -1);
    rx_err_t r;
    r.inst = inst;
    r.code = code;
    r.port = port;
    r.vc = check_detail ? vc : -1;
    r.src_nid = src_nid;
    rx_expect.push_back(r);
  endfunction

  function void on_tx_ack(int inst, int port, bit [511:0] flit, longint cycle);
    ack_t a;
    int src;
    longint k;
    a = ack_unpack(flit[255:0]);
    if (flit[255:172] != '0)
      fail($sformatf("inst %0d port %0d: ack flit reserved bits set", inst, port));
    if (a.src_nid != nid[inst])
      fail($sformatf("inst %0d port %0d: ack src_nid %h", inst, port, a.src_nid));
    if (a.count < 1 || a.count > 8)
      fail($sformatf("inst %0d port %0d: ack count %0d", inst, port, a.count));
    src = side_of(a.dst_nid);
    if (src < 0 || src > 1) begin
      if (!remote_senders)
        fail($sformatf("inst %0d port %0d: ack for unknown node %h", inst, port, a.dst_nid));
      return;
    end
    if (ack_trace)
      $display("trace inst %0d ack flit to inst %0d: %s", inst, src, ack_text(a, port, cycle));
    if (keep_ack_log) begin
      ack_log_cycle.push_back(cycle);
      ack_log_inst.push_back(inst);
      ack_log_rec.push_back(a);
    end
    for (int i = 0; i < a.count && i < 8; i++) begin
      k = ack_key(inst, src, a.pkt_id[i], a.gen[i]);
      if (!delivered_for_ack.exists(k) || delivered_for_ack[k] == 0)
        fail($sformatf(
             "inst %0d: ack for ID %0d gen %0d of node %h that it has not delivered: %s; flit %s",
             inst,
             a.pkt_id[i],
             a.gen[i],
             a.dst_nid,
             ack_problem(
                 k, src, a.pkt_id[i], a.gen[i]
             ),
             ack_text(
                 a, port, cycle
             )
             ));
      else delivered_for_ack[k]--;
      if (!ack_first_cycle.exists(k)) begin
        ack_first_cycle[k] = cycle;
        ack_first_where[k] = ack_text(a, port, cycle);
      end
      checks++;
    end
  endfunction

  function string ack_text(ack_t a, int port, longint cycle);
    string t;
    t = $sformatf("port %0d cycle %0d count %0d [", port, cycle, a.count);
    for (int i = 0; i < 8; i++) t = {t, $sformatf(" %0d/%0d", a.pkt_id[i], a.gen[i])};
    return {t, " ]"};
  endfunction

  // why an ack pair names nothing waiting for an ack
  function string ack_problem(longint k, int src, bit [11:0] pkt_id, bit [3:0] gen);
    brg_pkt q;
    string  other;
    if (ack_first_cycle.exists(k)) begin
      ack_dup++;
      return $sformatf("DUPLICATE, first acked in flit %s", ack_first_where[k]);
    end
    if (sent_by_id.exists(id_key(src, pkt_id, gen))) begin
      q = sent_by_id[id_key(src, pkt_id, gen)];
      if (!q.delivered) begin
        ack_early++;
        return $sformatf(
            "BEFORE DELIVERY of %s (header sent cycle %0d port %0d, head at receiver cycle %0d)",
            q.describe(),
            q.t_tx,
            q.tx_port,
            q.t_rx_head
        );
      end
      if (q.framing) begin
        ack_framed++;
        return $sformatf("after a FRAMING delivery of %s", q.describe());
      end
      ack_unknown++;
      return $sformatf("%s delivered at cycle %0d but its count is spent", q.describe(), q.t_eject);
    end
    ack_unknown++;
    other = "";
    for (int g = 0; g < 16; g++)
    if (sent_by_id.exists(id_key(src, pkt_id, 4'(g))))
      other = {
        other, $sformatf(" gen %0d (%s)", g, sent_by_id[id_key(src, pkt_id, 4'(g))].describe())
      };
    return $sformatf(
        "NEVER SENT with this generation; this ID was sent with%s",
        other == "" ? " no generation" : other
    );
  endfunction

  function void check_order(brg_pkt p);
    longint k;
    if (!p.cmd.ordered) return;
    k = flow_key(p);
    if (flow_last.exists(k) && p.flow_seq <= flow_last[k])
      fail($sformatf(
           "%s delivered out of order: sequence %0d after %0d",
           p.describe(),
           p.flow_seq,
           flow_last[k]
           ));
    flow_last[k] = p.flow_seq;
    checks++;
  endfunction

  // a packet taken by remote node k of the fabric (node 0 is C)
  function void on_deliver_node(int node, int from, bit [511:0] flits[$], longint cycle);
    hdr_t   h;
    brg_pkt p;
    h = hdr_unpack(flits[0][255:0]);
    p = find_inflight(from, h);
    if (p == null) begin
      fail($sformatf(
           "node %0d: packet from inst %0d unknown or delivered twice (tag %h)", node, from, h.tag
           ));
      return;
    end
    for (int i = 1; i < flits.size(); i++) begin
      if (!payload_equal(p, i - 1, flits[i]))
        fail($sformatf("%s: payload flit %0d differs at node %0d", p.describe(), i - 1, node));
    end
    check_order(p);
    p.delivered = 1;
    p.deliver_count++;
    p.t_eject = cycle;
    settle_pin(p);
    drop_inflight(p);
    delivered++;
    delivered_flits[2] += longint'(flits.size());
    checks++;
  endfunction

  function bit payload_equal(brg_pkt p, int i, bit [511:0] seen);
    bit [511:0] want;
    bit [ 63:0] keep;
    want = p.exp_payload(i);
    keep = (i == payload_flits(p.cmd.len) - 1) ? last_keep(p.cmd.len) : '1;
    for (int b = 0; b < 64; b++) begin
      if (keep[b] && want[8*b+:8] != seen[8*b+:8]) return 0;
    end
    return 1;
  endfunction

  function void on_eject(int inst, int stream, bit [511:0] beats[$], bit [63:0] keeps[$],
                         bit tusers[$], longint t_first, longint cycle);
    hdr_t h;
    brg_pkt p;
    bit [2:0] status;
    bit [31:0] handle;
    bit [2:0] want_status;
    bit [31:0] want_handle;
    bit handle_known;
    bit framing;
    int src;
    int nflits;
    string who;

    h = hdr_unpack(beats[0][255:0]);
    status = beats[0][258:256];
    handle = beats[0][290:259];
    who = $sformatf("inst %0d stream %0d", inst, stream);
    if (beats[0][511:291] != '0) fail($sformatf("%s: header beat reserved bits set", who));
    if (beats[0][255:148] != '0) fail($sformatf("%s: header fields reserved bits set", who));
    src = side_of(h.src_nid);
    if (src < 0 || src > 1) begin
      if (!remote_senders)
        fail($sformatf("%s: delivered packet from unknown node %h", who, h.src_nid));
      return;
    end
    p = find_inflight(src, h);
    if (p == null) begin
      fail($sformatf(
           "%s: delivered packet unknown or delivered twice (src %h id %0d gen %0d tag %h)",
           who,
           h.src_nid,
           h.pkt_id,
           h.gen,
           h.tag
           ));
      return;
    end
    who = $sformatf("%s %s", who, p.describe());
    checks++;

    // header beat
    if (h.dst_nid != nid[inst]) fail($sformatf("%s: delivered at node %h", who, nid[inst]));
    if (stream != stream_hash(h.src_nid, h.cls))
      fail($sformatf(
           "%s: delivered on stream %0d, source hash gives %0d",
           who,
           stream,
           stream_hash(
               h.src_nid, h.cls
           )
           ));
    if (keeps[0] != '1) fail($sformatf("%s: header beat tkeep %h", who, keeps[0]));
    if (p.corrupt) fail($sformatf("%s: delivered although its header was corrupted", who));

    // framing and length
    framing = tusers[tusers.size()-1];
    for (int i = 0; i + 1 < tusers.size(); i++)
    if (tusers[i]) fail($sformatf("%s: tuser set before the last beat", who));
    nflits = payload_flits(p.cmd.len);
    if (!framing && beats.size() != nflits + 1)
      fail($sformatf("%s: %0d beats for len %0d", who, beats.size(), p.cmd.len));
    if (framing && beats.size() - 1 >= nflits && nflits > 0)
      fail($sformatf("%s: framing error with all %0d payload beats", who, nflits));
    if (framing && !allow_rx_err[ERR_FRAMING] && !p.cut)
      fail($sformatf("%s: unexpected framing error", who));

    // payload
    for (int i = 1; i < beats.size(); i++) begin
      bit [63:0] want_keep;
      want_keep = (i == nflits) ? last_keep(p.cmd.len) : '1;
      if (!(framing && i == beats.size() - 1) && keeps[i] != want_keep)
        fail($sformatf("%s: beat %0d tkeep %h, expected %h", who, i, keeps[i], want_keep));
      if (i <= nflits && !payload_equal(p, i - 1, beats[i]))
        fail($sformatf("%s: payload beat %0d differs", who, i));
    end

    // match result, from the VC the packet arrived on
    if (p.rx_vc >= 0 && p.rx_vc != p.tx_vc)
      fail($sformatf("%s: sent on VC %0d, arrived on VC %0d", who, p.tx_vc, p.rx_vc));
    if (h.opcode == OPC_MSG && p.tx_vc == VC_REQ && matcher[inst].race_after > 0) begin
      matcher[inst].message_race(h, p.serial, p.t_rx_head != 0 ? p.t_rx_head : cycle, status,
                                 handle, want_status, want_handle, handle_known);
    end else if (h.opcode == OPC_MSG && p.tx_vc == VC_REQ) begin
      matcher[inst].message(h, p.serial, want_status, want_handle, handle_known);
    end else begin
      want_status  = ST_NONE;
      want_handle  = '0;
      handle_known = 1;
    end
    p.seen_status = status;
    p.seen_handle = handle;
    if (status != want_status)
      fail($sformatf("%s: status %0d, expected %0d", who, status, want_status));
    else if (handle_known && handle != want_handle)
      fail($sformatf("%s: handle %h, expected %h", who, handle, want_handle));
    if (want_status == ST_UNEXPECTED) begin
      matcher[inst].bind_stamp(p.serial, handle);
      p.exp_handle = handle;
    end
    match_early(inst);
    while (matcher[inst].errors.size() > 0)
    fail($sformatf("%s: %s", who, matcher[inst].errors.pop_front()));

    if (framing) framing_delivered[inst]++;
    check_order(p);
    p.delivered = 1;
    p.framing   = framing;
    p.deliver_count++;
    p.t_eject = cycle;
    if (p.t_rx_head != 0) eject_latency.push_back(int'(t_first - p.t_rx_head));
    settle_pin(p);
    drop_inflight(p);
    delivered++;
    delivered_flits[inst] += longint'(beats.size());
    if (!framing) begin
      longint k;
      k = ack_key(inst, src, h.pkt_id, h.gen);
      if (!delivered_for_ack.exists(k)) delivered_for_ack[k] = 0;
      delivered_for_ack[k]++;
      if (ack_trace)
        $display(
            "trace inst %0d delivered id %0d/%0d of inst %0d on stream %0d, last beat cycle %0d",
            inst,
            h.pkt_id,
            h.gen,
            src,
            stream,
            cycle
        );
    end
  endfunction

  function void on_cmd(int inst, bit [255:0] cmd, longint cycle);
    rcmd_t r;
    r.mask = cmd[159:128];
    r.repin = cmd[109];
    r.any_src = cmd[108];
    r.any_tag = cmd[107];
    r.ctx = cmd[106:91];
    r.rank = cmd[90:67];
    r.tag = cmd[66:35];
    r.cookie = cmd[34:3];
    r.op = cmd[2:0];
    t_cmd[inst] = cycle;
    matcher[inst].take(r, cycle);
    match_early(inst);
    if (r.op == RC_RESUME_FLOW) begin
      longint e;
      e = (longint'(epoch[inst]) << 40) | (longint'(inst) << 32) |
          longint'(flow_hash(r.rank[19:0], r.tag[2:0]));
      frozen_at.delete(e);
      if (r.repin) begin
        pin_kept.delete(e);
        pin_port.delete(e);
        pin_out.delete(e);
      end
    end
  endfunction

  function brg_pkt find_cookie(int inst, bit [15:0] cookie, bit need_sent);
    longint k;
    k = cookie_key(inst, cookie);
    if (!by_cookie.exists(k)) return null;
    foreach (by_cookie[k][i]) begin
      brg_pkt p;
      p = by_cookie[k][i];
      if (p.outcome == OUT_NONE && (!need_sent || p.sent)) return p;
    end
    return null;
  endfunction

  // the state of every packet that used a cookie, for failure messages
  function string cookie_state(int inst, bit [15:0] cookie);
    longint k;
    string  t;
    string  names[5] = '{"open", "acked", "timed out", "dropped", "void"};
    k = cookie_key(inst, cookie);
    if (!by_cookie.exists(k)) return "no packet used it";
    t = "";
    foreach (by_cookie[k][i]) begin
      brg_pkt q;
      q = by_cookie[k][i];
      t = {
        t,
        $sformatf(
            "%s: %s at cycle %0d, sent %0d id %0d gen %0d, delivered %0d; ",
            q.describe(),
            names[int'(q.outcome)],
            q.t_outcome,
            q.sent,
            q.pkt_id,
            q.gen,
            q.delivered
        )
      };
    end
    return t;
  endfunction

  // a packet dispatched to an egress queue that a link-down discarded before its header left
  function brg_pkt discarded_unsent(int inst, bit [127:0] rec, string who);
    brg_pkt p;
    if (!discard_possible[inst]) return null;
    p = find_cookie(inst, rec[15:0], 0);
    if (p == null || p.sent || p.bad()) return null;
    if (rec[35:16] != p.cmd.dst_nid)
      fail($sformatf("%s: %s reports dst %h", who, p.describe(), rec[35:16]));
    if (inflight.exists(id_key(inst, rec[47:36], rec[51:48])))
      fail($sformatf(
           "%s: %s reports id %0d gen %0d, which a packet in flight holds",
           who,
           p.describe(),
           rec[47:36],
           rec[51:48]
           ));
    p.discarded = 1;
    if (p.cmd.ordered) pin_unseen[entry_key(p)] = 1;
    discards++;
    p.pkt_id = rec[47:36];
    p.gen = rec[51:48];
    foreach (unsent[inst][i])
    if (unsent[inst][i] == p) begin
      unsent[inst].delete(i);
      break;
    end
    return p;
  endfunction

  function void resolve(brg_pkt p, outcome_e o);
    p.outcome   = o;
    p.t_outcome = now;
    if (o == OUT_TIMEOUT) begin
      longint e;
      if (p.cmd.ordered) begin
        e = entry_key(p);
        pin_kept[e] = 1;
      end
    end
  endfunction

  function void on_event(int inst, bit [127:0] rec, longint cycle);
    bit [3:0] kind;
    brg_pkt p;
    string who;
    kind = rec[127:124];
    ev_count[inst][kind]++;
    ev_log[inst].push_back(rec);
    ev_cycle[inst].push_back(cycle);
    who = $sformatf("inst %0d %s event", inst, ev_name(kind));
    checks++;
    if ((rec[123:0] & ~named_bits(kind)) != '0)
      fail($sformatf("%s: bits the record does not name are set (%h)", who, rec));
    case (kind)
      EV_ACK: begin
        int n;
        n = int'(rec[114:112]);
        if (n < 1 || n > 7) fail($sformatf("%s: count %0d", who, n));
        for (int i = 0; i < n && i < 7; i++) begin
          p = find_cookie(inst, rec[16*i+:16], 1);
          if (p == null) begin
            fail($sformatf(
                 "%s: cookie %h has no packet waiting for an ack (%s)",
                 who,
                 rec[16*i+:16],
                 cookie_state(
                     inst, rec[16*i+:16]
                 )
                 ));
            continue;
          end
          if (!p.delivered) fail($sformatf("%s: %s acked before its delivery", who, p.describe()));
          else if (p.framing)
            fail($sformatf("%s: %s acked after a framing error", who, p.describe()));
          resolve(p, OUT_ACK);
          acked++;
        end
      end
      EV_TIMEOUT: begin
        p = find_cookie(inst, rec[15:0], 1);
        if (p == null) p = discarded_unsent(inst, rec, who);
        if (p == null) begin
          fail($sformatf(
               "%s: cookie %h has no packet waiting (%s)",
               who,
               rec[15:0],
               cookie_state(
                   inst, rec[15:0]
               )
               ));
        end else begin
          if (rec[35:16] != p.cmd.dst_nid || rec[47:36] != p.pkt_id || rec[51:48] != p.gen)
            fail($sformatf(
                 "%s: %s reports dst %h id %0d gen %0d, sent as id %0d gen %0d",
                 who,
                 p.describe(),
                 rec[35:16],
                 rec[47:36],
                 rec[51:48],
                 p.pkt_id,
                 p.gen
                 ));
          if (!allow_timeout) fail($sformatf("%s: %s timed out", who, p.describe()));
          if (p.cmd.ordered) frozen_at[entry_key(p)] = cycle;
          resolve(p, OUT_TIMEOUT);
          timeouts++;
        end
      end
      EV_MATCH: begin
        bit [31:0] cookie;
        int serial;
        if (matcher[inst].race_after > 0) begin
          // a held post may not be applied yet, so the event waits, paired by context
          early_matches[inst].push_back(rec);
          match_early(inst);
        end else if (!matcher[inst].next_match(cookie, serial)) begin
          fail($sformatf("%s: no post was expected to match (cookie %h)", who, rec[47:16]));
        end else begin
          check_match(who, rec, cookie, serial);
        end
      end
      EV_POST_REJECTED, EV_HANDOFF, EV_HANDOFF_DONE, EV_DISABLE_DONE, EV_RESUME_DONE,
          EV_CANCEL_DONE, EV_CANCEL_MISS: begin
        // the block may raise these before the message that caused them is delivered
        early_events[inst].push_back(rec);
        match_early(inst);
      end
      EV_PORT_DOWN: begin
        port_down[inst][rec[1:0]]++;
        port_down_events[inst][rec[1:0]]++;
      end
      EV_PORT_UP: begin
        port_up[inst][rec[1:0]]++;
        port_up_events[inst][rec[1:0]]++;
      end
      EV_ERROR: on_error(inst, rec, cycle);
      default:  fail($sformatf("%s: no such event type (%h)", who, rec));
    endcase
  endfunction

  function void check_match(string who, bit [127:0] rec, bit [31:0] cookie, int serial);
    if (rec[47:16] != cookie)
      fail($sformatf("%s: cookie %h, expected %h", who, rec[47:16], cookie));
    if (by_serial.exists(serial) && rec[79:48] != by_serial[serial].exp_handle)
      fail($sformatf(
           "%s: stamp %h, the header was delivered with %h",
           who,
           rec[79:48],
           by_serial[serial].exp_handle
           ));
    if (by_serial.exists(serial) && rec[15:0] != by_serial[serial].cmd.ctx)
      fail($sformatf("%s: ctx %0d", who, rec[15:0]));
  endfunction

  // Held commands are applied once no message of their context can still be placed ahead
  // of them: none arrives later than race_after cycles after the command, and none that has
  // arrived since race_before cycles after it is still to be delivered.
  function void tick();
    for (int i = 0; i < 2; i++) begin
      cmap[i].on_tick(now, event_enable[i][EV_ERROR]);
      if (now % 1024 == 0) cmap[i].prune(now);
      class_map_errors(i);
    end
    for (int i = 0; i < 2; i++) begin
      longint oldest[int];
      int lead;
      int lag;
      lead = matcher[i].race_before;
      lag  = matcher[i].race_after;
      if (lag == 0 || now % 8 != 0 || matcher[i].held_total() == 0) continue;
      foreach (inflight[k])
      foreach (inflight[k][j]) begin
        brg_pkt p;
        int c;
        p = inflight[k][j];
        c = int'(p.cmd.ctx);
        if (p.cmd.dst_nid != nid[i] || p.cmd.opcode != OPC_MSG || p.tx_vc != VC_REQ ||
            p.t_rx_head == 0)
          continue;
        if (!oldest.exists(c) || p.t_rx_head < oldest[c]) oldest[c] = p.t_rx_head;
      end
      foreach (matcher[i].held[c]) begin
        longint upto;
        upto = now - longint'(lag) - 1;
        if (oldest.exists(c) && oldest[c] - longint'(lead) - 1 < upto)
          upto = oldest[c] - longint'(lead) - 1;
        matcher[i].apply_held(c, upto);
      end
      match_early(i);
    end
  endfunction

  // body bits of a record; those of the matching engine's events outside them are zero
  function bit [123:0] named_bits(bit [3:0] kind);
    case (kind)
      EV_MATCH: return {44'h0, {80{1'b1}}};
      EV_HANDOFF: return {104'h0, {20{1'b1}}};
      EV_HANDOFF_DONE, EV_DISABLE_DONE, EV_RESUME_DONE: return {108'h0, {16{1'b1}}};
      EV_POST_REJECTED, EV_CANCEL_DONE, EV_CANCEL_MISS: return {76'h0, {48{1'b1}}};
      default: return '1;
    endcase
  endfunction

  // kinds the reference model raises and each instance must raise once each
  function bit expected_kind(int inst, bit [3:0] kind);
    if (kind == EV_MATCH) return !event_masked[inst][EV_MATCH];
    return brg_match_adapter::paired(kind);
  endfunction

  // link state of an enabled instance out of reset, sampled every cycle
  function void on_link(int inst, bit [M_PORTS-1:0] link_up);
    for (int p = 0; p < M_PORTS; p++) begin
      bit up;
      up = link_up[p] && control_enable[inst];
      if (up && !link_seen[inst][p]) link_rises[inst][p]++;
      if (!up && link_seen[inst][p]) link_falls[inst][p]++;
      link_seen[inst][p] = up;
    end
  endfunction

  // register writes that change what an instance raises
  function void on_write(int inst, bit [15:0] addr, bit [31:0] data, bit [3:0] strb,
                         longint t_first = 0);
    if (addr == R_CONTROL && strb[0]) control_enable[inst] = data[0];
    if (addr == R_CLASS_VC && strb[0]) begin
      cmap[inst].write(data[7:0], t_first, now);
      class_vc[inst] = cmap[inst].current();
    end
    if (addr == R_TIMEOUT && strb[1:0] != 0) begin
      bit [15:0] ticks;
      ticks = 16'(cmap[inst].timeout_ticks);
      if (strb[0]) ticks[7:0] = data[7:0];
      if (strb[1]) ticks[15:8] = data[15:8];
      cmap[inst].timeout_ticks = int'(ticks);
    end
    if (addr == R_EVENT_ENABLE) begin
      if (strb[0]) event_enable[inst][7:0] = data[7:0];
      if (strb[1]) event_enable[inst][12:8] = data[12:8];
      event_masked[inst] |= ~event_enable[inst] & 16'h1FFF;
    end
  endfunction

  // reads of the class map and the ordered counts, from the address handshake at t_addr to
  // the data at cycle
  function void on_read(int inst, bit [15:0] addr, bit [31:0] data, bit [1:0] resp,
                        longint t_addr, longint cycle);
    string why;
    if (resp != 2'b00) return;
    if (addr == R_CLASS_VC) begin
      class_vc_reads++;
      checks++;
      if (data[31:8] != 0) fail($sformatf("inst %0d: CLASS_VC reads %h", inst, data));
      if (!cmap[inst].read_map(data[7:0], t_addr, cycle, why)) fail($sformatf("inst %0d: %s", inst, why));
      class_vc[inst] = cmap[inst].current();
      recheck_vc(inst);
    end
    if (addr == R_CLASS_BUSY) begin
      class_busy_reads++;
      checks++;
      if (data[31:8] != 0) fail($sformatf("inst %0d: CLASS_BUSY reads %h", inst, data));
      for (int c = 0; c < M_CLASSES; c++) begin
        int lo;
        int hi;
        lo = cmap[inst].count_lo(c, t_addr, cycle);
        hi = cmap[inst].count_hi(c, t_addr, cycle);
        if ((lo > 0 && !data[c]) || (hi == 0 && data[c]))
          fail($sformatf(
               "inst %0d: CLASS_BUSY bit %0d reads %0d with %0d to %0d ordered packets outstanding",
               inst, c, data[c], lo, hi));
      end
    end
    if (addr >= R_ORD_COUNT && addr < R_ORD_COUNT + 16'(4 * M_CLASSES) && addr[1:0] == 0) begin
      int c;
      int lo;
      int hi;
      c = int'(addr[4:2]);
      lo = cmap[inst].count_lo(c, t_addr, cycle);
      hi = cmap[inst].count_hi(c, t_addr, cycle);
      ord_count_reads++;
      count_lo_read = lo;
      count_hi_read = hi;
      checks++;
      if (data[31:13] != 0 || int'(data) < lo || int'(data) > hi || int'(data) > M_PKT_IDS)
        fail($sformatf(
             "inst %0d: ORD_COUNT%0d reads %0d, the model gives %0d to %0d ordered packets",
             inst, c, data, lo, hi));
    end
  endfunction

  function void class_map_errors(int inst);
    while (cmap[inst].errors.size() > 0) fail($sformatf("inst %0d: %s", inst,
                                                       cmap[inst].errors.pop_front()));
    if (vc_recheck[inst].size() > 0 && now % 64 == 0) recheck_vc(inst);
    class_vc[inst] = cmap[inst].current();
  endfunction

  // pair raised POST_REJECTED and HANDOFF events with those the matcher expects
  function void match_early(int inst);
    for (int i = 0; i < early_matches[inst].size(); i++) begin
      bit [127:0] rec;
      bit [31:0] cookie;
      int serial;
      rec = early_matches[inst][i];
      if (!matcher[inst].next_match(cookie, serial, int'(rec[15:0]))) continue;
      early_matches[inst].delete(i);
      i--;
      check_match($sformatf("inst %0d MATCH event", inst), rec, cookie, serial);
    end
    for (int i = 0; i < early_events[inst].size(); i++) begin
      bit [127:0] rec;
      bit [3:0] kind;
      brg_match_event_t e;
      bit [15:0] ctx;
      rec  = early_events[inst][i];
      kind = rec[127:124];
      ctx  = (kind == EV_ERROR) ? rec[43:28] : rec[15:0];
      if (!matcher[inst].next_event(kind, int'(ctx), e)) continue;
      early_events[inst].delete(i);
      i--;
      if (kind == EV_ERROR) begin
        if (rec[7:0] != e.code || rec[11:8] != 4'd15 || rec[46:44] != e.op)
          fail($sformatf(
               "inst %0d ERROR event %h: code %0d source %0d op %0d, expected code %0d source 15 op %0d",
               inst,
               rec,
               rec[7:0],
               rec[11:8],
               rec[46:44],
               e.code,
               e.op
               ));
        continue;
      end
      if (rec[15:0] != e.ctx ||
          (kind inside {EV_POST_REJECTED, EV_CANCEL_DONE, EV_CANCEL_MISS} && rec[47:16] != e.cookie) ||
          (kind == EV_HANDOFF && rec[19:16] != e.reason))
        fail($sformatf(
             "inst %0d %s event: ctx %0d cookie %h reason %0d, expected ctx %0d cookie %h reason %0d",
             inst,
             ev_name(
                 kind
             ),
             rec[15:0],
             rec[47:16],
             rec[19:16],
             e.ctx,
             e.cookie,
             e.reason
             ));
    end
  endfunction

  function void on_error(int inst, bit [127:0] rec, longint cycle);
    bit [7:0] code;
    bit [3:0] source;
    bit [15:0] cookie;
    brg_pkt p;
    string who;
    code = rec[7:0];
    source = rec[11:8];
    cookie = rec[27:12];
    last_error[inst] = rec;
    err_count[inst][code]++;
    who = $sformatf("inst %0d ERROR code %0d source %0d cookie %h", inst, code, source, cookie);
    case (code)
      ERR_LEN_MISMATCH: begin
        p = null;
        if (by_cookie.exists(cookie_key(inst, cookie)))
          foreach (by_cookie[cookie_key(
              inst, cookie
          )][i])
          if (by_cookie[cookie_key(
                  inst, cookie
              )][i].len_mismatch() && !by_cookie[cookie_key(
                  inst, cookie
              )][i].len_error_seen) begin
            p = by_cookie[cookie_key(inst, cookie)][i];
            break;
          end
        if (p == null) fail($sformatf("%s: no packet with a length mismatch", who));
        else begin
          p.len_error_seen = 1;
          if (int'(source) != p.stream)
            fail($sformatf("%s: source should be stream %0d", who, p.stream));
        end
      end
      ERR_BAD_OPCODE, ERR_BAD_LENGTH: begin
        p = find_cookie(inst, cookie, 0);
        if (p == null || !p.bad()) fail($sformatf("%s: no bad packet with that cookie", who));
        else begin
          if (p.bad_code() != code) fail($sformatf("%s: expected code %0d", who, p.bad_code()));
          if (int'(source) != p.stream)
            fail($sformatf("%s: source should be stream %0d", who, p.stream));
          resolve(p, OUT_DROP);
          drops++;
        end
      end
      ERR_FROZEN_DROP, ERR_PIN_DOWN_DROP: begin
        p = find_cookie(inst, cookie, 0);
        if (p == null || p.sent || !p.cmd.ordered)
          fail($sformatf("%s: no unsent ordered packet with that cookie", who));
        else begin
          if (!allow_drop) fail($sformatf("%s: %s dropped", who, p.describe()));
          if (int'(source) != p.stream)
            fail($sformatf("%s: source should be stream %0d", who, p.stream));
          resolve(p, OUT_DROP);
          p.drop_code = code;
          drops++;
          if (code == ERR_PIN_DOWN_DROP) t_pin_down_drop[inst] = cycle;
          // a frozen drop freezes nothing; one decided before a resume took effect can be
          // taken after the resume, and packets behind it are sent
          if (code == ERR_PIN_DOWN_DROP && !frozen_at.exists(entry_key(p)))
            frozen_at[entry_key(p)] = cycle;
          foreach (unsent[inst][i])
          if (unsent[inst][i] == p) begin
            unsent[inst].delete(i);
            break;
          end
        end
      end
      ERR_HDR_CRC, ERR_DST_NID, ERR_OVERRUN, ERR_FRAMING: begin
        int hit;
        port_err_events[inst]++;
        if (code == ERR_FRAMING) framing_events[inst]++;
        hit = -1;
        // detail: VC in bits 1:0, source NID of a header in bits 21:2
        foreach (rx_expect[i])
        if (rx_expect[i].inst == inst && rx_expect[i].code == code &&
            rx_expect[i].port == int'(source) &&
            (rx_expect[i].vc < 0 || rx_expect[i].vc == int'(rec[29:28])) &&
            (rx_expect[i].src_nid < 0 || rx_expect[i].src_nid == longint'(rec[49:30]))) begin
          hit = i;
          break;
        end
        if (hit >= 0) rx_expect.delete(hit);
        else if (!allow_rx_err[code])
          fail($sformatf("%s: not expected (VC %0d, source NID %h)", who, rec[29:28], rec[49:30]));
      end
      ERR_BAD_COMMAND, ERR_CTX_STATE: begin
        early_events[inst].push_back(rec);
        match_early(inst);
      end
      ERR_CLASS_VC_BUSY: begin
        checks++;
        if (source != SRC_REG_BLOCK || cookie != 0 || rec[59:36] != 0)
          fail($sformatf("%s: source should be %0d, cookie and detail bits 31:8 zero (%h)", who,
                         SRC_REG_BLOCK, rec));
        cmap[inst].on_busy_event(rec[35:28], cycle);
        class_vc[inst] = cmap[inst].current();
        recheck_vc(inst);
      end
      default: if (!allow_rx_err[code]) fail($sformatf("%s: not expected", who));
    endcase
  endfunction

  function void on_reset(int inst);
    epoch[inst]++;
    foreach (all[i])
    if (all[i].src == inst && all[i].outcome == OUT_NONE) all[i].outcome = OUT_VOID;
    unsent[inst].delete();
    matcher[inst].reset();
    control_enable[inst] = 0;
    class_vc[inst] = 8'hF0;
    cmap[inst].reset(now);
    vc_recheck[inst].delete();
    event_enable[inst] = 16'h1FFF;
    event_masked[inst] = '0;
    port_err_events[inst] = 0;
    framing_events[inst] = 0;
    framing_delivered[inst] = 0;
    for (int p = 0; p < M_PORTS; p++) begin
      link_seen[inst][p] = 0;
      link_rises[inst][p] = 0;
      link_falls[inst][p] = 0;
      port_up_events[inst][p] = 0;
      port_down_events[inst][p] = 0;
    end
    early_events[inst].delete();
    early_matches[inst].delete();
    for (int i = rx_expect.size() - 1; i >= 0; i--)
    if (rx_expect[i].inst == inst) rx_expect.delete(i);
  endfunction

  // packets still to be accounted for: not resolved at the sender or not delivered
  function int open_count();
    int n;
    n = 0;
    foreach (all[i]) begin
      if (all[i].outcome == OUT_VOID) continue;
      if (all[i].outcome == OUT_NONE) n++;
      else if (!allow_loss && !all[i].bad() && all[i].outcome != OUT_DROP && !all[i].delivered &&
               !all[i].corrupt)
        n++;
    end
    return n;
  endfunction

  function void list_open(int limit);
    int n;
    string names[5] = '{"open", "acked", "timed out", "dropped", "void"};
    n = 0;
    foreach (all[i]) begin
      brg_pkt p;
      p = all[i];
      if (p.outcome == OUT_VOID) continue;
      if (p.outcome == OUT_NONE || (!allow_loss && !p.bad() && p.outcome != OUT_DROP &&
                                    !p.delivered && !p.corrupt)) begin
        if (n < limit)
          $display(
              "  open: %s outcome %s sent %0d port %0d id %0d gen %0d delivered %0d framing %0d",
              p.describe(),
              names[int'(p.outcome)],
              p.sent,
              p.tx_port,
              p.pkt_id,
              p.gen,
              p.delivered,
              p.framing
          );
        n++;
      end
    end
  endfunction

  function void final_check();
    for (int i = 0; i < 2; i++) begin
      recheck_vc(i);
      foreach (vc_recheck[i][k])
      fail($sformatf("inst %0d: %s sent on VC %0d, never checked: %s", i, vc_recheck[i][k].describe(),
                     vc_recheck[i][k].tx_vc, map_text(i, vc_recheck[i][k].t_accept,
                                                      vc_recheck[i][k].t_tx)));
      if (cmap[i].wait_entry.size() > 0 && cmap[i].wait_must[0] != 0)
        fail($sformatf("inst %0d: no CLASS_VC_BUSY event for a write that had to refuse %h", i,
                       cmap[i].wait_must[0]));
    end
    foreach (all[i]) begin
      brg_pkt p;
      p = all[i];
      if (p.len_mismatch() && !p.len_error_seen)
        fail($sformatf("%s: no LEN_MISMATCH error", p.describe()));
      if (p.outcome == OUT_VOID) continue;
      if (p.bad()) begin
        if (p.outcome != OUT_DROP)
          fail($sformatf("%s: bad command not dropped with an error", p.describe()));
        continue;
      end
      if (p.outcome == OUT_NONE)
        fail($sformatf("%s: neither acked, timed out nor dropped", p.describe()));
      if (p.corrupt) begin
        if (p.outcome != OUT_TIMEOUT)
          fail($sformatf("%s: corrupted packet did not time out", p.describe()));
        continue;
      end
      if (!allow_loss && p.outcome != OUT_DROP && !p.delivered)
        fail($sformatf("%s: never delivered", p.describe()));
      if (!allow_loss && p.outcome == OUT_TIMEOUT && !p.expect_timeout)
        fail($sformatf("%s: timed out", p.describe()));
      if (p.expect_timeout && p.outcome != OUT_TIMEOUT)
        fail($sformatf("%s: expected to time out", p.describe()));
      if (p.cut && !p.framing)
        fail($sformatf("%s: cut packet not closed as framing", p.describe()));
      checks++;
    end
    for (int i = 0; i < 2; i++)
    foreach (early_matches[i][k])
    fail($sformatf("inst %0d MATCH event not expected: %h", i, early_matches[i][k]));
    for (int i = 0; i < 2; i++)
    foreach (early_events[i][k])
    fail($sformatf(
         "inst %0d %s event not expected: ctx %0d cookie %h reason %0d",
         i,
         ev_name(
             early_events[i][k][127:124]
         ),
         early_events[i][k][15:0],
         early_events[i][k][47:16],
         early_events[i][k][19:16]
         ));
    for (int i = 0; i < 2; i++)
    foreach (matcher[i].ref_model.events[k])
    if (expected_kind(i, matcher[i].ref_model.events[k].kind))
      fail($sformatf(
           "inst %0d: expected %s event never raised: ctx %0d cookie %h reason %0d code %0d",
           i,
           ev_name(
               matcher[i].ref_model.events[k].kind
           ),
           matcher[i].ref_model.events[k].ctx,
           matcher[i].ref_model.events[k].cookie,
           matcher[i].ref_model.events[k].reason,
           matcher[i].ref_model.events[k].code
           ));
    for (int i = 0; i < 2; i++)
    foreach (matcher[i].ref_model.events[k])
    if (expected_kind(i, matcher[i].ref_model.events[k].kind))
      list_events(i, int'(matcher[i].ref_model.events[k].ctx));
    foreach (rx_expect[i])
    fail($sformatf(
         "inst %0d: expected ERROR code %0d on port %0d (VC %0d, source NID %h) never raised",
         rx_expect[i].inst,
         rx_expect[i].code,
         rx_expect[i].port,
         rx_expect[i].vc,
         rx_expect[i].src_nid
         ));
  endfunction

  // matching events the reference expects and the instances have not raised yet
  function int completions_due();
    int n;
    n = 0;
    for (int i = 0; i < 2; i++) begin
      foreach (matcher[i].ref_model.events[k])
      if (expected_kind(i, matcher[i].ref_model.events[k].kind)) n++;
      n += matcher[i].held_total() + early_matches[i].size();
    end
    return n;
  endfunction

  // events taken at an instance for one context, for failure messages
  function void list_events(int inst, int ctx);
    foreach (ev_log[inst][k])
    if (ev_log[inst][k][127:124] != EV_ACK && ev_log[inst][k][127:124] != EV_TIMEOUT &&
        int'(ev_log[inst][k][15:0]) == ctx)
      $display("  inst %0d ctx %0d: %s event taken at cycle %0d", inst, ctx,
               ev_name(ev_log[inst][k][127:124]), ev_cycle[inst][k]);
  endfunction

  function void summary();
    $display(
        "scoreboard: %0d packets, %0d delivered, %0d acked, %0d timeouts, %0d drops, %0d checks",
        all.size(), delivered, acked, timeouts, drops, checks);
    $display("scoreboard: %0d packets discarded from an egress queue before sending timed out",
             discards);
    $display(
        "scoreboard: bad ack pairs %0d duplicate, %0d before delivery, %0d after framing, %0d unknown",
        ack_dup, ack_early, ack_framed, ack_unknown);
    for (int i = 0; i < 2; i++)
    if (cmap[i].map.size() > 1 || ord_count_reads + class_busy_reads > 0)
      $display(
          "scoreboard: inst %0d class map: %0d CLASS_VC writes, %0d bits left undecided, %0d CLASS_VC_BUSY events",
          i, cmap[i].map.size() - 1, cmap[i].undecided, cmap[i].refusals);
    if (class_vc_reads + class_busy_reads + ord_count_reads > 0)
      $display("scoreboard: %0d CLASS_VC, %0d CLASS_BUSY and %0d ORD_COUNT reads checked",
               class_vc_reads, class_busy_reads, ord_count_reads);
  endfunction
endclass
