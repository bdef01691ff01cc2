  // ejection with many senders, ERROR detail of an ack flit, CTX_NEXT_SEQ after reset

  // packets that remote nodes send toward an instance, forged into the fabric, with their
  // expected stream and what the instance did with them
  int rs_stream[longint];
  int rs_delivered[longint];
  int rs_acked[longint];
  bit [19:0] rs_nids[$];
  int rs_unknown;
  int rs_framed;
  int rs_bad_header;
  int rs_early_acks;
  int rs_ack_flits;

  function longint rs_key(bit [19:0] nid, bit [11:0] pkt_id, bit [3:0] gen);
    return (longint'(nid) << 16) | (longint'(pkt_id) << 4) | longint'(gen);
  endfunction

  function bit rs_sender(bit [19:0] nid);
    foreach (rs_nids[k]) if (rs_nids[k] == nid) return 1;
    return 0;
  endfunction

  // a one-flit DATA packet of a remote node toward instance i on port p
  function void rs_forge(int i, int p, int node, bit [11:0] pkt_id, bit [3:0] gen);
    hdr_t h;
    brg_fab_pkt f;
    h.dst_nid = sb.nid[i];
    h.src_nid = env.fab.node[node].nid;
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
    f.from_side = 2 + node;
    f.from_port = -1;
    f.to_side = i;
    f.to_port = p;
    f.t_ready = env.cycle + 1;
    env.fab.delay_q.push_back(f);
    rs_stream[rs_key(h.src_nid, pkt_id, gen)] = stream_hash(h.src_nid, h.cls);
    if (!rs_sender(h.src_nid)) rs_nids.push_back(h.src_nid);
  endfunction

  // deliveries of the forged packets at instance i and the ack flits it sends for them
  task rs_watch(int i);
    bit started[M_STREAMS];
    longint key[M_STREAMS];
    started = '{0, 0};
    forever begin
      @(posedge env.vif[i].clk);
      for (int s = 0; s < M_STREAMS; s++) begin
        bit [511:0] beat;
        hdr_t h;
        if (!(env.vif[i].ej_tvalid[s] && env.vif[i].ej_tready[s])) continue;
        beat = env.vif[i].ej_tdata[s*512+:512];
        if (!started[s]) begin
          h = hdr_unpack(beat[255:0]);
          key[s] = rs_key(h.src_nid, h.pkt_id, h.gen);
          started[s] = 1;
          if (rs_sender(h.src_nid)) begin
            if (!rs_stream.exists(key[s])) begin
              rs_unknown++;
              sb.fail($sformatf(
                      "%s: stream %0d delivered id %0d/%0d of node %h, never sent",
                      name,
                      s,
                      h.pkt_id,
                      h.gen,
                      h.src_nid
                      ));
            end else if (rs_stream[key[s]] != s || beat[290:256] != '0) begin
              rs_bad_header++;
              sb.fail($sformatf(
                      "%s: id %0d/%0d of node %h on stream %0d status %0d handle %h, expected stream %0d status NONE handle 0",
                      name,
                      h.pkt_id,
                      h.gen,
                      h.src_nid,
                      s,
                      beat[258:256],
                      beat[290:259],
                      rs_stream[key[s]]
                      ));
            end
          end
        end
        if (env.vif[i].ej_tlast[s]) begin
          started[s] = 0;
          if (!rs_stream.exists(key[s])) continue;
          rs_delivered[key[s]]++;
          if (env.vif[i].ej_tuser[s]) rs_framed++;
        end
      end
      for (int p = 0; p < M_PORTS; p++) begin
        side_t sd;
        ack_t  a;
        if (!(env.vif[i].link_up[p] && env.vif[i].tx_ready[p] && env.vif[i].tx_valid[p])) continue;
        sd = side_unpack(env.vif[i].tx_side[p*6+:6]);
        if (sd.ctrl || int'(sd.vc) != VC_ACK) continue;
        a = ack_unpack(env.vif[i].tx_data[p*512+:256]);
        if (!rs_sender(a.dst_nid)) continue;
        rs_ack_flits++;
        if (a.src_nid != sb.nid[i] || a.count < 1 || a.count > 8)
          sb.fail(
              $sformatf(
              "%s: ack flit to %h with src_nid %h count %0d", name, a.dst_nid, a.src_nid, a.count));
        for (int k = 0; k < a.count && k < 8; k++) begin
          longint pair;
          pair = rs_key(a.dst_nid, a.pkt_id[k], a.gen[k]);
          if (!rs_stream.exists(pair)) begin
            sb.fail(
                $sformatf(
                "%s: ack to %h names id %0d/%0d, never sent", name, a.dst_nid, a.pkt_id[k], a.gen[k]
                ));
            continue;
          end
          if (!rs_delivered.exists(pair)) rs_early_acks++;
          if (!rs_acked.exists(pair)) rs_acked[pair] = 0;
          rs_acked[pair]++;
        end
      end
    end
  endtask

  // both streams of B held while one-flit packets of many senders arrive, then released
  task eject_drain_senders(int senders, int nports);
    localparam int PACKETS = 120;
    brg_rate_monitor mon;
    int first_port;
    int first_node;
    int per_stream[M_STREAMS];
    int once;
    int acked_once;
    int waited;
    env.bringup();
    sb.remote_senders = 1;
    for (int s = 0; s < 2; s++) for (int p = 0; p < M_PORTS; p++) env.fab.link[s][p].duty = 2944;
    env.evt[1].ready_pct = 100;
    mon = new(env.vif[1], sb, 1, name);
    fork
      mon.run();
      rs_watch(1);
    join_none
    env.ej[1].mode = '{1, 1};
    env.wait_cycles(100);

    // nodes 1 to 8, or all sixteen with the third node, send in turn
    first_node = senders >= FAB_NODES ? 0 : 1;
    first_port = $urandom_range(M_PORTS - 1);
    for (int n = 0; n < PACKETS; n++)
      rs_forge(1, (first_port + n % nports) % M_PORTS, first_node + n % senders, 12'(n),
               4'($urandom));
    per_stream = '{0, 0};
    foreach (rs_stream[k]) per_stream[rs_stream[k]]++;
    waited = 0;
    while (mon.complete < longint'(PACKETS) && waited < 5000) begin
      env.wait_cycles(10);
      waited += 10;
    end
    need(mon.complete == longint'(PACKETS), $sformatf(
         "%0d of %0d packets complete at B", mon.complete, PACKETS));
    need(rs_delivered.size() == 0, "a packet was delivered while tready was low");
    env.wait_cycles(300);
    $display(
        "%s: %0d one-flit packets from %0d senders on %s, %0d for stream 0 and %0d for stream 1, held at B",
        name, mon.complete, senders, nports > 1 ? "the four ports in turn" : $sformatf
        ("port %0d", first_port), per_stream[0], per_stream[1]);

    // tready high on both streams from one cycle on
    mon.all_ready(1);
    mon.arm();
    env.ej[1].mode = '{2, 2};
    waited = 0;
    while (acked_count() < PACKETS && waited < 5000) begin
      env.wait_cycles(10);
      waited += 10;
    end
    env.wait_cycles(200);
    rate_judge(mon);

    // every packet delivered once on its stream, and acked once to its sender
    once = 0;
    acked_once = 0;
    foreach (rs_stream[k]) begin
      if (rs_delivered.exists(k) && rs_delivered[k] == 1) once++;
      if (rs_acked.exists(k) && rs_acked[k] == 1) acked_once++;
    end
    $display(
        "%s: %0d of %0d delivered once, %0d acked once in %0d ack flits, %0d acks before delivery",
        name, once, PACKETS, acked_once, rs_ack_flits, rs_early_acks);
    need(once == PACKETS, $sformatf("%0d of %0d packets delivered exactly once", once, PACKETS));
    need(acked_once == PACKETS, $sformatf(
         "%0d of %0d packets acked exactly once", acked_once, PACKETS));
    need(rs_unknown == 0 && rs_bad_header == 0 && rs_framed == 0 && rs_early_acks == 0, $sformatf(
         "%0d unknown deliveries, %0d wrong stream or status, %0d framed, %0d acks before delivery",
         rs_unknown,
         rs_bad_header,
         rs_framed,
         rs_early_acks
         ));
    env.drain(20000);
    finish();
  endtask

  function int acked_count();
    int n;
    n = 0;
    foreach (rs_acked[k]) if (rs_acked[k] > 0) n++;
    return n;
  endfunction

  // an ack flit of source 5A5A5 whose bits 127:108, pairs 6 and 7, read 89AB7
  function bit [511:0] af_detail_flit(int i, bit [7:0] code);
    ack_t a;
    bit [511:0] flit;
    a.dst_nid = code == ERR_DST_NID ? sb.nid[1-i] : sb.nid[i];
    a.src_nid = 20'h5A5A5;
    a.count   = 4'd8;
    for (int k = 0; k < 6; k++) begin
      a.pkt_id[k] = 12'h100 + 12'(k);
      a.gen[k] = 4'(k);
    end
    a.pkt_id[6] = 12'h712;
    a.gen[6] = 4'h3;
    a.pkt_id[7] = 12'h89A;
    a.gen[7] = 4'hB;
    flit = with_crc(ack_pack(a));
    if (code == ERR_HDR_CRC) flit[256] = !flit[256];
    return flit;
  endfunction

  // the ERROR detail of a dropped ack flit names the flit's src_nid, bits 151:132
  task ack_flit_detail();
    bit [7:0] codes[2] = '{ERR_DST_NID, ERR_HDR_CRC};
    bit [15:0] counters[2] = '{PC_NID_ERR, PC_CRC_ERR};
    int seen;
    env.bringup();
    sb.check_detail = 1;
    env.evt[0].ready_pct = 100;
    env.evt[1].ready_pct = 100;
    seen = 0;
    for (int i = 0; i < 2; i++) begin
      for (int c = 0; c < 2; c++) begin
        brg_fab_pkt f;
        bit [511:0] flit;
        bit [31:0] first_read[3];
        bit [31:0] last_read[3];
        bit [127:0] rec;
        int p;
        int events_before;
        int waited;
        p = $urandom_range(M_PORTS - 1);
        flit = af_detail_flit(i, codes[c]);
        need(flit[151:132] == 20'h5A5A5 && flit[127:108] == 20'h89AB7, $sformatf(
             "forged ack flit has src_nid %h and bits 127:108 %h", flit[151:132], flit[127:108]));
        env.read_ok(i, port_reg(p, int'(counters[c])), first_read[0]);
        env.read_ok(i, port_reg(p, int'(PC_RX_ACK)), first_read[1]);
        env.read_ok(i, R_STALE_ACK, first_read[2]);
        events_before = sb.err_count[i][codes[c]];
        f = new();
        f.flits.push_back(flit);
        f.vc = VC_ACK;
        f.is_ack = 1;
        f.from_side = 2 + 5;
        f.from_port = -1;
        f.to_side = i;
        f.to_port = p;
        f.t_ready = env.cycle + 1;
        env.fab.delay_q.push_back(f);
        sb.expect_rx_error(i, codes[c], p, VC_ACK, longint'(20'h5A5A5));
        waited = 0;
        while (sb.err_count[i][codes[c]] == events_before && waited < 2000) begin
          env.wait_cycles(10);
          waited += 10;
        end
        need(sb.err_count[i][codes[c]] == events_before + 1, $sformatf(
             "inst %0d port %0d: %0d ERROR code %0d events for one ack flit",
             i,
             p,
             sb.err_count[i][codes[c]] - events_before,
             codes[c]
             ));
        rec = sb.last_error[i];
        $display(
            "%s: inst %0d port %0d ack flit %s: ERROR code %0d source %0d detail VC %0d source NID %h, expected VC 2 source NID 5a5a5",
            name, i, p, c == 0 ? $sformatf("to %h", flit[171:152]) : "with a wrong CRC", rec[7:0],
            rec[11:8], rec[29:28], rec[49:30]);
        if (rec[127:124] == EV_ERROR && rec[7:0] == codes[c]) begin
          seen++;
          need(rec[11:8] == 4'(p) && rec[29:28] == 2'(VC_ACK) && rec[49:30] == 20'h5A5A5, $sformatf(
               "inst %0d port %0d ack flit (src_nid 5a5a5, bits 127:108 89ab7, code %0d): source %0d, detail VC %0d source NID %h, expected source %0d VC 2 source NID 5a5a5",
               i,
               p,
               codes[c],
               rec[11:8],
               rec[29:28],
               rec[49:30],
               p
               ));
        end
        env.wait_cycles(100);
        env.read_ok(i, port_reg(p, int'(counters[c])), last_read[0]);
        env.read_ok(i, port_reg(p, int'(PC_RX_ACK)), last_read[1]);
        env.read_ok(i, R_STALE_ACK, last_read[2]);
        need(
            last_read[0] == first_read[0] + 1 && last_read[1] == first_read[1] && last_read[2] == first_read[2],
            $sformatf(
            "inst %0d port %0d: %s rose by %0d, RX_ACK by %0d, STALE_ACK by %0d, expected 1, 0, 0",
            i,
            p,
            c == 0 ? "NID_ERR" : "CRC_ERR",
            last_read[0] - first_read[0],
            last_read[1] - first_read[1],
            last_read[2] - first_read[2]
            ));
      end
    end
    need(seen == 4, $sformatf("%0d of 4 ERROR events of the ack flits seen", seen));

    // good traffic both ways after the dropped ack flits
    for (int n = 0; n < 40; n++)
      void'(env.send(n % 2, (n / 2) % 2, 1 - n % 2, $urandom_range(7), 0, $urandom_range(512)));
    env.drain(40000);
    need(sb.delivered == 40 && sb.acked == 40, "not every packet delivered and acked");
    finish();
  endtask

  // CTX_STATE and CTX_NEXT_SEQ of a context must read 0
  task cs_check(int i, int ctx, string when);
    bit [31:0] state;
    bit [31:0] next_seq;
    env.write_ok(i, R_CTX_SELECT, 32'(ctx));
    env.read_ok(i, R_CTX_STATE, state);
    env.read_ok(i, R_CTX_NEXT_SEQ, next_seq);
    need(state == CTX_DISABLED && next_seq == 0 && sb.matcher[i].ref_model.seq_next[ctx] == 0,
         $sformatf(
         "inst %0d context %0d %s: CTX_STATE %0d CTX_NEXT_SEQ %h, expected 0 and 0",
         i,
         ctx,
         when,
         state,
         next_seq
         ));
  endtask

  // CTX_NEXT_SEQ reads 0 after the init sweep, also for a context that took posts
  task ctx_seq_reset();
    int ctxs[3] = '{0, 3, 200};
    bit [31:0] first[3] = '{32'h1000_0040, 32'h2345_6789, 32'hFFFF_FFF0};
    bit [31:0] next_seq;
    int nonzero;
    int first_nonzero;
    env.timeout_ticks = 8;
    env.bringup();

    // no context ever enabled
    for (int i = 0; i < 2; i++) foreach (ctxs[c]) cs_check(i, ctxs[c], "after the init sweep");
    nonzero = 0;
    for (int c = 0; c < M_CTX; c++) begin
      env.write_ok(0, R_CTX_SELECT, 32'(c));
      env.read_ok(0, R_CTX_NEXT_SEQ, next_seq);
      if (next_seq != 0) begin
        if (nonzero == 0) first_nonzero = c;
        nonzero++;
      end
    end
    $display("%s: inst 0 CTX_NEXT_SEQ not 0 in %0d of %0d contexts after the init sweep", name,
             nonzero, M_CTX);
    need(nonzero == 0, $sformatf(
         "inst 0: CTX_NEXT_SEQ not 0 in %0d contexts after the init sweep, the first %0d",
         nonzero,
         first_nonzero
         ));

    // B enables the contexts and takes six posts in each
    foreach (ctxs[c]) enable_ctx(1, ctxs[c], first[c]);
    foreach (ctxs[c])
      for (int n = 0; n < 6; n++)
        env.post_cmd(1, RC_POST, 16'(ctxs[c]), 24'h4400 + 24'(n), 32'h9000 + 32'(c),
                     32'hC000_0000 + 32'(16 * c + n));
    fb_settle_commands(1);
    foreach (ctxs[c]) begin
      env.write_ok(1, R_CTX_SELECT, 32'(ctxs[c]));
      env.read_ok(1, R_CTX_NEXT_SEQ, next_seq);
      need(next_seq == first[c] + 6 && next_seq == sb.matcher[1].ref_model.seq_next[ctxs[c]],
           $sformatf(
           "inst 1 context %0d CTX_NEXT_SEQ %h after six posts from %h", ctxs[c], next_seq, first[c]
           ));
    end

    // B resets under traffic after six more posts in each context
    sb.allow_timeout = 1;
    sb.allow_loss = 1;
    sb.allow_rx_err[ERR_FRAMING] = 1;
    for (int n = 0; n < 60; n++)
      void'(env.send(n % 2, (n / 2) % 2, 1 - n % 2, $urandom_range(7), 0, $urandom_range(1024)));
    foreach (ctxs[c])
      for (int n = 6; n < 12; n++)
        env.post_cmd(1, RC_POST, 16'(ctxs[c]), 24'h4400 + 24'(n), 32'h9000 + 32'(c),
                     32'hC000_0000 + 32'(16 * c + n));
    env.wait_cycles(150);
    $display("%s: B reset at cycle %0d, %0d packets delivered so far", name, env.cycle,
             sb.delivered);
    env.reset_inst(1, 20);
    foreach (ctxs[c]) cs_check(1, ctxs[c], "after a reset in mid-traffic");

    // a context enabled again starts at its new first sequence
    enable_ctx(1, 3, 32'h55);
    fb_settle_commands(1);
    env.write_ok(1, R_CTX_SELECT, 32'd3);
    env.read_ok(1, R_CTX_NEXT_SEQ, next_seq);
    need(next_seq == 32'h55, $sformatf(
         "context 3 CTX_NEXT_SEQ %h after CTX_ENABLE from 55", next_seq));

    env.configure(1);
    env.wait_ports(1, 4'hF);
    env.drain(60000);
    finish();
  endtask
