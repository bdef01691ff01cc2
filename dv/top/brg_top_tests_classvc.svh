  // class map changes under the rule of the specification
  localparam int CV_CTX = 40;
  bit cv_run[M_CLASSES];
  bit cv_ordered_stop[M_CLASSES];

  // write CLASS_VC and read it back once the write is answered
  task cv_write(int inst, bit [7:0] value, output bit [7:0] seen);
    bit [31:0] data;
    env.write_ok(inst, R_CLASS_VC, 32'(value));
    env.read_ok(inst, R_CLASS_VC, data);
    seen = data[7:0];
    $display("%s: inst %0d CLASS_VC written %h, reads %h at cycle %0d", name, inst, value, seen,
             env.cycle);
  endtask

  // the next CLASS_VC_BUSY event of an instance after the count given
  task cv_wait_refusal(int inst, int seen_before, int limit, output bit [7:0] mask);
    int n;
    n = 0;
    while (sb.err_count[inst][ERR_CLASS_VC_BUSY] <= seen_before && n < limit) begin
      env.wait_cycles(10);
      n += 10;
    end
    mask = (sb.err_count[inst][ERR_CLASS_VC_BUSY] > seen_before) ? sb.last_error[inst][35:28] : 8'h0;
  endtask

  task cv_read(int inst, bit [15:0] addr, output bit [31:0] data);
    env.read_ok(inst, addr, data);
  endtask

  task cv_wait(brg_pkt p, int limit, output bit ok, input bit need_delivered);
    int n;
    n = 0;
    while (n < limit && !(need_delivered ? p.delivered : p.sent)) begin
      env.wait_cycles(10);
      n += 10;
    end
    ok = need_delivered ? p.delivered : p.sent;
  endtask

  function brg_pkt cv_msg(int src, int stream, int dst, int cls, bit ord, int len,
                          bit [23:0] rank, bit [31:0] tag);
    send_t c;
    c = env.cmd_of(dst, cls, ord, len, OPC_MSG, 16'(CV_CTX), rank, tag);
    return env.send_cmd(src, stream, c);
  endfunction

  // a class the receiving stream of the instance does not serve
  function int cv_class_off(int src, int stream_held, bit [7:0] map, bit rsp, int avoid = -1);
    for (int c = 0; c < M_CLASSES; c++) begin
      if (c == avoid || map[c] != rsp) continue;
      if (stream_hash(sb.nid[src], 3'(c)) != stream_held) return c;
    end
    return -1;
  endfunction

  // a write that applies with the class drained; MSGs on the response VC take no post
  task classvc_apply();
    brg_pkt moved[$];
    brg_pkt back[$];
    brg_pkt to_req[$];
    brg_pkt rest[$];
    bit [31:0] data;
    bit [7:0] seen;
    longint t_write;
    env.bringup();
    for (int i = 0; i < 2; i++) begin
      env.inj[i].gap_pct = 10;
      env.ej[i].mode[0] = 0;
      env.ej[i].mode[1] = 0;
      env.ej[i].ready_pct = 70;
    end

    // posts at B that the moved class would take if it still travelled on the request VC
    env.post_cmd(1, RC_CTX_ENABLE, 16'(CV_CTX), 0, 0, 32'd1);
    env.wait_cycles(100);
    for (int n = 0; n < 8; n++)
      env.post_cmd(1, RC_POST, 16'(CV_CTX), 24'h31, 32'h100 + 32'(n), 32'hA000_0000 + 32'(n));
    for (int n = 0; n < 4; n++)
      env.post_cmd(1, RC_POST, 16'(CV_CTX), 24'h35, 32'h500 + 32'(n), 32'hA500_0000 + 32'(n));
    env.wait_cycles(400);

    // some ordered traffic of class 2 first, drained
    for (int n = 0; n < 20; n++) rest.push_back(env.send(0, n % 2, 1, 2, 1, random_len()));
    env.drain(100000);
    cv_read(0, R_CLASS_BUSY, data);
    need(data == 0, $sformatf("CLASS_BUSY of A reads %h with every packet acked", data));
    cv_read(0, R_ORD_COUNT + 16'(4 * 2), data);
    need(data == 0, $sformatf("ORD_COUNT2 of A reads %0d with every packet acked", data));

    // class 2 to the response VC and class 5 to the request VC at A; B keeps its map
    cv_write(0, 8'hD4, seen);
    t_write = env.cycle;
    need(seen == 8'hD4, $sformatf("CLASS_VC of A reads %h after a write of d4 with the classes idle",
                                  seen));
    for (int n = 0; n < 8; n++)
      moved.push_back(cv_msg(0, n % 2, 1, 2, n % 2 == 1, $urandom_range(600), 24'h31, 32'h100 + 32'(n)));
    for (int n = 0; n < 30; n++) moved.push_back(env.send(0, n % 2, 1, 2, 1, random_len()));
    for (int n = 0; n < 10; n++) moved.push_back(env.send(0, n % 2, 2, 2, n % 3 == 0, random_len()));
    for (int n = 0; n < 4; n++)
      to_req.push_back(cv_msg(0, n % 2, 1, 5, 1, $urandom_range(300), 24'h35, 32'h500 + 32'(n)));
    for (int n = 0; n < 20; n++) to_req.push_back(env.send(0, n % 2, 1, 5, n % 2 == 1, random_len()));
    for (int n = 0; n < 20; n++) back.push_back(env.send(1, n % 2, 0, 2, n % 2 == 1, random_len()));
    env.drain(200000);

    // the posts are still there for request-VC messages with the same keys
    for (int n = 0; n < 8; n++)
      rest.push_back(cv_msg(0, n % 2, 1, 0, 0, $urandom_range(200), 24'h31, 32'h100 + 32'(n)));
    env.drain(100000);

    foreach (moved[i]) begin
      need(moved[i].sent && moved[i].tx_vc == VC_RSP, $sformatf(
           "%s of the moved class left on VC %0d", moved[i].describe(), moved[i].tx_vc));
      if (moved[i].cmd.opcode == OPC_MSG)
        need(moved[i].delivered && moved[i].seen_status == ST_NONE, $sformatf(
             "%s on the response VC delivered with status %0d", moved[i].describe(),
             moved[i].seen_status));
    end
    foreach (to_req[i]) begin
      need(to_req[i].sent && to_req[i].tx_vc == VC_REQ, $sformatf(
           "%s of class 5 left on VC %0d", to_req[i].describe(), to_req[i].tx_vc));
      if (to_req[i].cmd.opcode == OPC_MSG)
        need(to_req[i].seen_status == ST_MATCHED, $sformatf(
             "%s on the request VC delivered with status %0d", to_req[i].describe(),
             to_req[i].seen_status));
    end
    foreach (back[i])
      need(back[i].sent && back[i].tx_vc == VC_REQ, $sformatf(
           "%s of B left on VC %0d, B keeps class 2 on the request VC", back[i].describe(),
           back[i].tx_vc));
    for (int n = 20; n < 28; n++)
      need(rest[n].seen_status == ST_MATCHED, $sformatf(
           "%s after the response-VC messages: status %0d", rest[n].describe(),
           rest[n].seen_status));
    need(sb.err_count[0][ERR_CLASS_VC_BUSY] == 0, "CLASS_VC_BUSY raised for a write of idle classes");
    need(sb.delivered == longint'(sb.all.size()) && sb.acked == longint'(sb.all.size()),
         "not every packet delivered and acked");
    finish();
  endtask

  // a write refused for one class with ordered packets outstanding, the other bit applied
  task classvc_refuse();
    brg_pkt held[$];
    brg_pkt later[$];
    brg_pkt six[$];
    bit [31:0] data;
    bit [7:0] seen;
    bit [7:0] mask;
    bit ok;
    env.bringup();
    env.fab.node_ack_delay = 12000;
    env.fab.node[0].ack_timer = 1;
    for (int i = 0; i < 2; i++) env.inj[i].gap_pct = 10;

    // class 1 ordered packets to C, whose acks take 12,000 cycles
    for (int n = 0; n < 12; n++) held.push_back(env.send(0, n % 2, 2, 1, 1, random_len()));
    cv_wait(held[11], 20000, ok, 1);
    need(ok, "the ordered class 1 packets did not reach C");

    // class 1 to the response VC is refused, class 6 to the request VC applies
    cv_read(0, R_ORD_COUNT + 16'(4 * 1), data);
    need(data == 12, $sformatf("ORD_COUNT1 of A reads %0d with 12 packets unacked", data));
    cv_read(0, R_CLASS_BUSY, data);
    need(data == 32'h02, $sformatf("CLASS_BUSY of A reads %h with class 1 outstanding", data));
    cv_write(0, 8'hB2, seen);
    need(seen == 8'hB0, $sformatf("CLASS_VC of A reads %h after a write of b2, expected b0", seen));
    cv_wait_refusal(0, 0, 5000, mask);
    need(mask == 8'h02, $sformatf("CLASS_VC_BUSY mask %h, expected 02", mask));
    need(sb.last_error[0][11:8] == SRC_REG_BLOCK && sb.last_error[0][27:12] == 0,
         "CLASS_VC_BUSY source or cookie wrong");
    cv_read(0, R_ORD_COUNT + 16'(4 * 1), data);
    need(data != 0, "ORD_COUNT1 of A reads zero after the refusal");
    cv_read(0, R_CLASS_BUSY, data);
    need(data[1], "CLASS_BUSY bit 1 of A clear after the refusal");

    // the flow goes on in order on its VC, class 6 on the request VC
    for (int n = 0; n < 12; n++) later.push_back(env.send(0, n % 2, 2, 1, 1, random_len()));
    for (int n = 0; n < 12; n++) later.push_back(env.send(0, n % 2, 1, 1, n % 2 == 1, random_len()));
    for (int n = 0; n < 16; n++) six.push_back(env.send(0, n % 2, 1 + n % 2, 6, n % 2 == 1, random_len()));
    env.drain(200000);
    foreach (held[i])
      need(held[i].tx_vc == VC_REQ && held[i].outcome == OUT_ACK, $sformatf(
           "%s: VC %0d outcome %0d", held[i].describe(), held[i].tx_vc, held[i].outcome));
    foreach (later[i])
      need(later[i].tx_vc == VC_REQ && later[i].outcome == OUT_ACK, $sformatf(
           "%s after the refusal: VC %0d outcome %0d", later[i].describe(), later[i].tx_vc,
           later[i].outcome));
    foreach (six[i])
      need(six[i].tx_vc == VC_REQ && six[i].outcome == OUT_ACK, $sformatf(
           "%s after class 6 moved: VC %0d outcome %0d", six[i].describe(), six[i].tx_vc,
           six[i].outcome));
    cv_read(0, R_CLASS_BUSY, data);
    need(data == 0, $sformatf("CLASS_BUSY of A reads %h once every packet is acked", data));
    need(sb.err_count[0][ERR_CLASS_VC_BUSY] == 1, $sformatf(
         "%0d CLASS_VC_BUSY events for one refusal", sb.err_count[0][ERR_CLASS_VC_BUSY]));
    need(sb.delivered == longint'(sb.all.size()) && sb.acked == longint'(sb.all.size()),
         "not every packet delivered and acked");
    finish();
  endtask

  // design review case V1: one ordered class 3 packet held at B's host, CLASS_VC written at A
  task classvc_v1();
    brg_pkt p1;
    brg_pkt flowing[$];
    brg_pkt to_c[$];
    brg_pkt after[$];
    int held_stream;
    int other_req;
    int other_rsp;
    bit [31:0] data;
    bit [7:0] seen;
    bit [7:0] mask;
    bit ok;
    env.bringup();
    for (int i = 0; i < 2; i++) env.inj[i].gap_pct = 10;
    held_stream = stream_hash(sb.nid[0], 3'd3);
    other_req = cv_class_off(0, held_stream, 8'hF0, 0, 3);
    other_rsp = cv_class_off(0, held_stream, 8'hF0, 1);
    need(other_req >= 0 && other_rsp >= 0, "no request and response class of A for B's other stream");
    env.ej[1].mode[held_stream] = 1;

    // P1 reaches B and waits at the held stream
    p1 = env.send(0, 0, 1, 3, 1, 1024);
    cv_wait(p1, 20000, ok, 0);
    need(ok, "P1 not sent");
    while (p1.t_rx_head == 0 && env.cycle < p1.t_tx + 2000) env.wait_cycles(10);
    env.wait_cycles(200);
    need(p1.t_rx_head != 0 && !p1.delivered, "P1 did not reach B or was delivered");

    // class 3 to the response VC is refused and the map is unchanged
    cv_read(0, R_ORD_COUNT + 16'(4 * 3), data);
    need(data == 1, $sformatf("ORD_COUNT3 of A reads %0d with P1 outstanding", data));
    cv_write(0, 8'hF8, seen);
    need(seen == 8'hF0, $sformatf("CLASS_VC of A reads %h after the refused write", seen));
    cv_wait_refusal(0, 0, 5000, mask);
    need(mask == 8'h08, $sformatf("CLASS_VC_BUSY mask %h, expected 08", mask));
    cv_read(0, R_CLASS_BUSY, data);
    need(data == 32'h08, $sformatf("CLASS_BUSY of A reads %h with P1 outstanding", data));

    // responses, other classes, class 3 to C (ordered and not) and B's own packets flow
    for (int n = 0; n < 8; n++) begin
      flowing.push_back(env.send(0, n % 2, 1, other_rsp, n % 2 == 1, random_len()));
      flowing.push_back(env.send(0, n % 2, 1, other_req, n % 2 == 1, random_len()));
      flowing.push_back(env.send(1, n % 2, 0, $urandom_range(7), n % 2 == 1, random_len()));
      to_c.push_back(env.send(0, n % 2, 2, 3, n % 2 == 1, random_len()));
      to_c.push_back(env.send(0, n % 2, 2, 7, n % 2 == 1, random_len()));
    end
    env.wait_cycles(8000);
    foreach (flowing[i])
      need(flowing[i].outcome == OUT_ACK, $sformatf(
           "%s not acked while B's stream %0d is held", flowing[i].describe(), held_stream));
    foreach (to_c[i]) begin
      need(to_c[i].outcome == OUT_ACK, $sformatf("%s not acked while P1 is held",
                                                 to_c[i].describe()));
      if (to_c[i].cmd.cls == 3)
        need(to_c[i].tx_vc == VC_REQ, $sformatf("%s of class 3 left on VC %0d", to_c[i].describe(),
                                               to_c[i].tx_vc));
    end
    need(!p1.delivered, "P1 was delivered while its stream was held");
    cv_read(0, R_CLASS_VC, data);
    need(data == 32'hF0, $sformatf("CLASS_VC of A reads %h while P1 is held", data));

    // release B: P1 is delivered and acked, and the write repeated then applies
    env.ej[1].mode[held_stream] = 2;
    while (p1.outcome == OUT_NONE && env.cycle < p1.t_tx + 40000) env.wait_cycles(20);
    need(p1.delivered && p1.outcome == OUT_ACK, "P1 not delivered and acked after the release");
    env.wait_cycles(50);
    cv_read(0, R_ORD_COUNT + 16'(4 * 3), data);
    need(data == 0, $sformatf("ORD_COUNT3 of A reads %0d after P1 was acked", data));
    cv_write(0, 8'hF8, seen);
    need(seen == 8'hF8, $sformatf("CLASS_VC of A reads %h after the repeated write", seen));
    for (int n = 0; n < 12; n++) after.push_back(env.send(0, n % 2, 1 + n % 2, 3, 1, random_len()));
    env.drain(200000);
    foreach (after[i])
      need(after[i].tx_vc == VC_RSP && after[i].outcome == OUT_ACK, $sformatf(
           "%s after the repeated write: VC %0d outcome %0d", after[i].describe(), after[i].tx_vc,
           after[i].outcome));
    need(sb.err_count[0][ERR_CLASS_VC_BUSY] == 1, $sformatf(
         "%0d CLASS_VC_BUSY events, expected one", sb.err_count[0][ERR_CLASS_VC_BUSY]));
    need(sb.delivered == longint'(sb.all.size()) && sb.acked == longint'(sb.all.size()),
         "not every packet delivered and acked");
    finish();
  endtask

  // traffic of every class from an instance, the ordered part of a class stopped on request
  task cv_gen(int src, int stream);
    while (cv_run[0]) begin
      int cls;
      int dst;
      bit ord;
      cls = $urandom_range(7);
      dst = (src == 0) ? ($urandom_range(2) == 0 ? 2 : 1) : 0;
      ord = $urandom_range(9) < 5;
      if (cls inside {2, 4} && src == 0 && ord && cv_ordered_stop[cls]) ord = 0;
      void'(env.send(src, stream, dst, cls, ord, random_len()));
      if (env.inj[src].pending(stream) > 3) env.wait_cycles($urandom_range(300, 100));
      else env.wait_cycles($urandom_range(40));
    end
  endtask

  // ordered packets of a class from A not yet reported acked, timed out or dropped, and those
  // still queued at its host
  function int cv_open_ordered(int cls, bit host_only);
    int n;
    n = 0;
    for (int s = 0; s < M_STREAMS; s++) begin
      foreach (env.inj[0].queue[s][i])
      if (env.inj[0].queue[s][i].cmd.ordered && int'(env.inj[0].queue[s][i].cmd.cls) == cls) n++;
      if (env.inj[0].current[s] != null && env.inj[0].current[s].cmd.ordered &&
          int'(env.inj[0].current[s].cmd.cls) == cls)
        n++;
    end
    if (host_only) return n;
    foreach (sb.all[i])
    if (sb.all[i].src == 0 && int'(sb.all[i].cmd.cls) == cls && sb.all[i].cmd.ordered &&
        !sb.all[i].bad() && sb.all[i].outcome == OUT_NONE)
      n++;
    return n;
  endfunction

  // the sequence of the specification: stop ordered injection, wait, write, check, resume
  task classvc_sequence();
    bit [7:0] map;
    bit [7:0] seen;
    bit [31:0] data;
    int refused;
    int polls;
    int rounds;
    longint t_start[$];
    longint t_applied[$];
    bit [7:0] map_after[$];
    int round_cls[$];
    env.bringup();
    for (int i = 0; i < 2; i++) begin
      env.inj[i].gap_pct = 10;
      env.ej[i].mode[0] = 0;
      env.ej[i].mode[1] = 0;
      env.ej[i].ready_pct = 80;
    end
    cv_run[0] = 1;
    fork
      cv_gen(0, 0);
      cv_gen(0, 1);
      cv_gen(1, 0);
    join_none
    env.wait_cycles(3000);

    map = 8'hF0;
    refused = 0;
    rounds = 8;
    for (int r = 0; r < rounds; r++) begin
      int cls;
      bit [7:0] want;
      cls = (r % 2 == 0) ? 2 : 4;
      want = map ^ (8'h1 << cls);
      t_start.push_back(env.cycle);
      round_cls.push_back(cls);
      cv_ordered_stop[cls] = 1;

      // in the first rounds a write right after the stop finds the class busy
      seen = map;
      if (r < 4) begin
        cv_write(0, want, seen);
        if (seen == map) refused++;
        else
          need(seen == want, $sformatf("round %0d: CLASS_VC reads %h after the write of %h", r,
                                       seen, want));
      end
      if (seen != want) begin
        polls = 0;
        while (cv_open_ordered(cls, 1) > 0 && polls < 400) begin
          env.wait_cycles(50);
          polls++;
        end
        polls = 0;
        if (r % 4 < 2) begin
          do begin
            env.wait_cycles(100);
            cv_read(0, R_CLASS_BUSY, data);
            polls++;
          end while (data[cls] && polls < 400);
          need(!data[cls], $sformatf("round %0d: class %0d busy after %0d polls", r, cls, polls));
        end else begin
          // every ordered packet of the class reported by its ACK or TIMEOUT event
          while (cv_open_ordered(cls, 0) > 0 && polls < 400) begin
            env.wait_cycles(100);
            polls++;
          end
          need(polls < 400, $sformatf("round %0d: ordered class %0d packets not acked", r, cls));
        end
        cv_write(0, want, seen);
        need(seen == want, $sformatf("round %0d: CLASS_VC reads %h after the write of %h", r, seen,
                                     want));
      end
      map = seen;
      t_applied.push_back(env.cycle);
      map_after.push_back(map);
      cv_ordered_stop[cls] = 0;
      env.wait_cycles($urandom_range(4000, 2000));
    end
    cv_run[0] = 0;
    env.wait_cycles(500);
    env.drain(300000);

    // from each applied write to the next round of its class, the class took its new VC
    foreach (t_applied[k]) begin
      int cls;
      int used;
      int vc;
      longint t_until;
      cls = round_cls[k];
      vc = int'(map_after[k][cls]);
      t_until = (k + 2 < t_start.size()) ? t_start[k+2] : env.cycle;
      used = 0;
      foreach (sb.all[i]) begin
        brg_pkt p;
        p = sb.all[i];
        if (p.src != 0 || int'(p.cmd.cls) != cls || !p.sent || p.t_accept <= t_applied[k] ||
            p.t_accept >= t_until)
          continue;
        used++;
        need(p.tx_vc == vc, $sformatf("round %0d: %s left on VC %0d", k, p.describe(), p.tx_vc));
      end
      need(used > 0, $sformatf("round %0d: no packet of class %0d after the write", k, cls));
    end
    $display("classvc_sequence: %0d packets, %0d first writes refused", sb.all.size(), refused);
    need(refused > 0, "no write right after the stop was refused");
    need(sb.err_count[0][ERR_CLASS_VC_BUSY] == refused, $sformatf(
         "%0d CLASS_VC_BUSY events for %0d refused writes", sb.err_count[0][ERR_CLASS_VC_BUSY],
         refused));
    need(sb.delivered == longint'(sb.all.size()) && sb.acked == longint'(sb.all.size()),
         "not every packet delivered and acked");
    finish();
  endtask

  // ORD_COUNT after every ack, timeout and drop of the class equals the model's count
  int cv_events;
  int cv_exact;
  bit cv_reading;

  task cv_count_monitor();
    longint seen_acked;
    longint seen_timeouts;
    longint seen_drops;
    bit [31:0] data;
    seen_acked = 0;
    seen_timeouts = 0;
    seen_drops = 0;
    while (cv_run[1]) begin
      if (sb.acked == seen_acked && sb.timeouts == seen_timeouts && sb.drops == seen_drops) begin
        env.wait_cycles(1);
        continue;
      end
      cv_reading = 1;
      seen_acked = sb.acked;
      seen_timeouts = sb.timeouts;
      seen_drops = sb.drops;
      cv_events++;
      env.read_ok(0, R_ORD_COUNT + 16'(4 * 5), data);
      if (sb.count_lo_read == sb.count_hi_read && int'(data) == sb.count_lo_read) cv_exact++;
      $display("classvc_ord_count: cycle %0d, %0d acked, %0d timed out, %0d dropped: ORD_COUNT5 %0d, model %0d to %0d",
               env.cycle, seen_acked, seen_timeouts, seen_drops, data, sb.count_lo_read,
               sb.count_hi_read);
      cv_reading = 0;
    end
  endtask

  task classvc_ord_count();
    brg_pkt batch[$];
    brg_pkt drop;
    bit [31:0] data;
    int waited;
    env.timeout_ticks = 16;
    env.bringup();
    sb.allow_timeout = 1;
    sb.allow_drop = 1;
    env.fab.node_ack_delay = 2000;
    env.fab.node[0].ack_timer = 1;
    cv_events = 0;
    cv_exact = 0;
    cv_run[1] = 1;
    fork
      cv_count_monitor();
    join_none

    // batch 1 to C, batch 2 to B; one ack flit of each batch is lost, so that packet times out
    env.fab.ack_faults[0] = '{FAULT_NONE, FAULT_NONE, FAULT_CRC};
    for (int n = 0; n < 6; n++) begin
      batch.push_back(env.send(0, n % 2, 2, 5, 1, random_len()));
      env.wait_cycles(300);
    end
    env.wait_cycles(8000);
    need(env.fab.ack_faults[0].size() == 0, "the ack flits of batch 1 did not all reach A");
    env.fab.ack_faults[0] = '{FAULT_NONE, FAULT_CRC};
    for (int n = 0; n < 6; n++) begin
      batch.push_back(env.send(0, n % 2, 1, 5, 1, random_len()));
      env.wait_cycles(300);
    end

    // once the flow to C has frozen, a packet of it is dropped at dispatch
    waited = 0;
    while (sb.timeouts == 0 && waited < 40000) begin
      env.wait_cycles(10);
      waited += 10;
    end
    env.wait_cycles(200);
    need(!cv_reading, "ORD_COUNT5 read after the first timeout not completed");
    drop = env.send(0, 0, 2, 5, 1, 64);
    waited = 0;
    while (waited < 40000 && (sb.acked + sb.timeouts + sb.drops < 13 || cv_reading)) begin
      env.wait_cycles(10);
      waited += 10;
    end
    env.wait_cycles(100);
    cv_run[1] = 0;
    env.wait_cycles(20);
    foreach (batch[i])
      $display("classvc_ord_count: %s sent at %0d, outcome %0d at %0d", batch[i].describe(),
               batch[i].t_tx, batch[i].outcome, batch[i].t_outcome);
    need(sb.timeouts == 2, $sformatf("%0d timeouts, expected 2", sb.timeouts));
    need(drop.outcome == OUT_DROP && drop.drop_code == ERR_FROZEN_DROP,
         "the packet of the frozen flow was not dropped FROZEN_DROP");
    need(cv_events >= 8 && cv_exact == cv_events, $sformatf(
         "ORD_COUNT5 matched the model exactly after %0d of %0d acks, timeouts and drops",
         cv_exact, cv_events));
    env.read_ok(0, R_ORD_COUNT + 16'(4 * 5), data);
    need(data == 0, $sformatf("ORD_COUNT5 reads %0d with every packet acked or timed out", data));
    env.read_ok(0, R_CLASS_BUSY, data);
    need(data == 0, $sformatf("CLASS_BUSY reads %h with every packet acked or timed out", data));
    finish();
  endtask

  // traffic of every class, half of it ordered, from one instance to the other and to C
  task cv_gen_all(int src, int stream);
    while (cv_run[2]) begin
      int dst;
      dst = (src == 1) ? 0 : ($urandom_range(3) == 0 ? 2 : 1);
      void'(env.send(src, stream, dst, $urandom_range(7), $urandom_range(1) == 1, random_len()));
      if (env.inj[src].pending(stream) > 3) env.wait_cycles($urandom_range(200, 50));
      else env.wait_cycles($urandom_range(30));
    end
  endtask

  // CLASS_VC of both instances written at random under ordered traffic of every class
  task classvc_random();
    bit [31:0] data;
    int readbacks;
    int undecided;
    int refusals;
    env.bringup();
    for (int i = 0; i < 2; i++) begin
      env.inj[i].gap_pct = 10;
      env.ej[i].mode[0] = 0;
      env.ej[i].mode[1] = 0;
      env.ej[i].ready_pct = 80;
    end
    cv_run[2] = 1;
    fork
      cv_gen_all(0, 0);
      cv_gen_all(0, 1);
      cv_gen_all(1, 0);
      cv_gen_all(1, 1);
    join_none
    env.wait_cycles(2000);

    // half of the writes are read back at once, the others settle by their event or its lack
    readbacks = 0;
    for (int n = 0; n < 60; n++) begin
      int i;
      i = $urandom_range(1);
      env.wait_cycles($urandom_range(1200, 20));
      env.write_ok(i, R_CLASS_VC, $urandom);
      if ($urandom_range(1) == 1) begin
        env.read_ok(i, R_CLASS_VC, data);
        readbacks++;
      end
      if (n % 3 == 0) env.read_ok(i, R_CLASS_BUSY, data);
      if (n % 3 == 1) env.read_ok(i, R_ORD_COUNT + 16'(4 * $urandom_range(7)), data);
    end
    cv_run[2] = 0;
    env.wait_cycles(6000);
    env.drain(400000);
    for (int i = 0; i < 2; i++) env.read_ok(i, R_CLASS_VC, data);

    undecided = sb.cmap[0].undecided + sb.cmap[1].undecided;
    refusals = sb.cmap[0].refusals + sb.cmap[1].refusals;
    $display("classvc_random: %0d packets, 60 writes, %0d read back, %0d CLASS_VC_BUSY, %0d bits undecided at the write, classes applied %h %h and refused %h %h",
             sb.all.size(), readbacks, refusals, undecided, sb.cmap[0].applied_seen,
             sb.cmap[1].applied_seen, sb.cmap[0].refused_seen, sb.cmap[1].refused_seen);
    need(refusals > 0, "no write was refused");
    need(sb.cmap[0].applied_seen != 0 && sb.cmap[1].applied_seen != 0,
         "no write applied at one of the instances");
    need(sb.delivered == longint'(sb.all.size()) && sb.acked == longint'(sb.all.size()),
         "not every packet delivered and acked");
    finish();
  endtask

  // every packet ID held by an ordered packet of one class: ORD_COUNT6 reads 4,096
  task classvc_full_count();
    brg_pkt all_ids[$];
    bit [31:0] data;
    bit [7:0] seen;
    bit [7:0] mask;
    int waited;
    env.bringup();
    env.fab.node_ack_delay = 30000;
    for (int k = 1; k < FAB_NODES; k++) env.fab.node[k].ack_timer = 64;

    // one-flit ordered packets of class 6 to the fifteen uniform nodes, four more than the IDs
    for (int n = 0; n < 4100; n++) begin
      send_t c;
      c = env.cmd_of(2, 6, 1, 0);
      c.dst_nid = env.fab.node[1+n%(FAB_NODES-1)].nid;
      c.tag = 32'(n);
      all_ids.push_back(env.send_cmd(0, n % 2, c));
    end
    waited = 0;
    while (waited < 20000) begin
      int sent;
      sent = 0;
      foreach (all_ids[i]) if (all_ids[i].sent) sent++;
      if (sent >= 4096) break;
      env.wait_cycles(100);
      waited += 100;
    end
    env.wait_cycles(500);
    env.read_ok(0, R_ID_STATUS, data);
    need(data == 0, $sformatf("ID_STATUS reads %0d with 4,096 packets outstanding", data));
    env.read_ok(0, R_ORD_COUNT + 16'(4 * 6), data);
    need(data == 4096, $sformatf("ORD_COUNT6 reads %0d with every packet ID outstanding", data));
    env.read_ok(0, R_CLASS_BUSY, data);
    need(data == 32'h40, $sformatf("CLASS_BUSY reads %h with class 6 outstanding", data));

    // the count of 4,096 refuses a write of class 6
    cv_write(0, 8'hB0, seen);
    need(seen == 8'hF0, $sformatf("CLASS_VC reads %h after a write of class 6 at 4,096", seen));
    cv_wait_refusal(0, 0, 5000, mask);
    need(mask == 8'h40, $sformatf("CLASS_VC_BUSY mask %h, expected 40", mask));

    env.drain(200000);
    env.read_ok(0, R_ORD_COUNT + 16'(4 * 6), data);
    need(data == 0, $sformatf("ORD_COUNT6 reads %0d once every packet is acked", data));
    cv_write(0, 8'hB0, seen);
    need(seen == 8'hB0, $sformatf("CLASS_VC reads %h after the write repeated", seen));
    need(sb.delivered == longint'(sb.all.size()) && sb.acked == longint'(sb.all.size()),
         "not every packet delivered and acked");
    finish();
  endtask

  // a reset with ordered packets outstanding returns the map and the counts to their reset values
  task classvc_reset();
    brg_pkt early[$];
    brg_pkt later[$];
    bit [31:0] data;
    bit [7:0] seen;
    bit ok;
    env.bringup();
    sb.allow_loss = 1;
    env.fab.node_ack_delay = 20000;
    cv_write(0, 8'hF4, seen);
    need(seen == 8'hF4, $sformatf("CLASS_VC of A reads %h later a write of f4 at rest", seen));
    for (int n = 0; n < 10; n++) early.push_back(env.send(0, n % 2, 2, 2, 1, random_len()));
    cv_wait(early[9], 20000, ok, 1);
    need(ok, "the ordered class 2 packets did not reach C");
    env.read_ok(0, R_ORD_COUNT + 16'(4 * 2), data);
    need(data == 10, $sformatf("ORD_COUNT2 of A reads %0d with 10 packets unacked", data));
    foreach (early[i])
      need(early[i].tx_vc == VC_RSP, $sformatf("%s left on VC %0d", early[i].describe(),
                                               early[i].tx_vc));

    // A resets; the acks of C arrive within its quiet time and are dropped
    env.quiet_ticks = 40;
    env.reset_inst(0, 20);
    env.configure(0);
    env.wait_ports(0, 4'hF);
    env.read_ok(0, R_CLASS_VC, data);
    need(data == 32'hF0, $sformatf("CLASS_VC of A reads %h after reset", data));
    env.read_ok(0, R_CLASS_BUSY, data);
    need(data == 0, $sformatf("CLASS_BUSY of A reads %h after reset", data));
    env.read_ok(0, R_ORD_COUNT + 16'(4 * 2), data);
    need(data == 0, $sformatf("ORD_COUNT2 of A reads %0d after reset", data));

    // after the quiet time the class is back on the request VC
    env.wait_cycles(env.quiet_ticks * M_TICK_CYCLES + 200);
    for (int n = 0; n < 10; n++) later.push_back(env.send(0, n % 2, 2, 2, 1, random_len()));
    for (int n = 0; n < 10; n++) later.push_back(env.send(0, n % 2, 1, 2, n % 2 == 1, random_len()));
    env.drain(200000);
    foreach (later[i])
      need(later[i].tx_vc == VC_REQ && later[i].outcome == OUT_ACK, $sformatf(
           "%s after reset: VC %0d outcome %0d", later[i].describe(), later[i].tx_vc,
           later[i].outcome));
    env.read_ok(0, R_CLASS_BUSY, data);
    need(data == 0, $sformatf("CLASS_BUSY of A reads %h at rest", data));
    finish();
  endtask
