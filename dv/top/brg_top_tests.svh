class brg_top_tests;
  brg_top_env env;
  brg_top_sb sb;
  string name;
  int required;
  int satisfied;
  bit [15:0] unlisted[8] = '{
      16'h0048, 16'h007C, 16'h00A0, 16'h00FC, 16'h012C, 16'h0204, 16'h0220, 16'hFFFC
  };
  bit [15:0] port_err_counters[4] = '{PC_CRC_ERR, PC_NID_ERR, PC_OVERRUN, PC_FRAMING};

  // link changes whose PORT_DOWN (0) or PORT_UP (1) the Events rule lets a port lose, counted
  // in its EVT_LOST, as a test computes them
  int changes_lost[2][M_PORTS][2];

  function new(brg_top_env top_env);
    env = top_env;
    this.sb = env.sb;
  endfunction

  // adaptive injection, ejection rate and matched latency tests
  extern function brg_pkt send_spread(int stream, int dst);
  extern function void dest_flits(output longint flits[FAB_NODES+1]);
  extern task adaptive();
  extern task eject_rate();
  extern task lat_match(int chain, int target);

  // ejection rate tests
  localparam longint RATE_HOLD = 64'h7FFF_FFFF_FFFE;
  localparam longint RATE_FREE = 2;
  bit [15:0] rate_ctx;
  bit [55:0] rate_keys[$];
  int rate_messages;
  int rate_posts;
  bit rate_hold_acks;
  extern function void rate_setup(int dst, bit [15:0] ctx, int posts);
  extern function brg_pkt rate_packet(int src, int stream, int len, int msg_pct);
  extern task rate_load(int src, int ports[$], int flits_per_port, bit two_beats, int msg_pct);
  extern task rate_settle(brg_rate_monitor mon, int inst, int expect_packets);
  extern function void rate_report(brg_rate_monitor mon);
  extern function void rate_judge(brg_rate_monitor mon);
  extern function void rate_hold_sweep();
  extern task eject_drain(bit two_beats, int nports);
  extern task eject_drain_pending();
  extern task eject_stream(bit two_beats);
  extern task eject_acks();

  // queues of messages at the ejection engines
  localparam int MSGQ_CTX = 90;
  localparam int MSGQ_CTXS = 4;
  localparam int MSGQ_CTX_OFF = 94;
  localparam int MSGQ_BATCH = 64;
  bit rate_requests_only;
  brg_msgq_item msgq_batch[$];
  brg_msgq_item msgq_all[$];
  bit msgq_bins[int];
  int msgq_posts;
  bit msgq_two_beats;
  extern function void msgq_prepare(int count, bit two_beats);
  extern task msgq_settle_commands();
  extern task msgq_send(int gap_max);
  extern task msgq_wait_delivered(string phase);
  extern task msgq_taken(output int taken);
  extern task eject_msg(bit two_beats, int nports);
  extern task eject_msg_rate(int nports);

  // a claim of the test that must have been exercised
  function void need(bit ok, string what);
    required++;
    if (ok) satisfied++;
    else sb.fail($sformatf("%s: %s", name, what));
  endfunction

  task finish(bit credits_at_rest = 1);
    int waited;
    // the specification bounds no completion event tighter than a purge, so wait for them
    waited = 0;
    while (waited < 10000 && sb.completions_due() > 0) begin
      env.wait_cycles(50);
      waited += 50;
    end
    if (waited > 0) $display("%s: waited %0d cycles for completion events", name, waited);
    check_port_events();
    sb.final_check();
    if (credits_at_rest) begin
      env.wait_cycles(2000);
      env.fab.check_quiet();
    end
    env.fab.report();
    sb.summary();
    if (sb.fails == 0 && sb.checks > 0 && satisfied == required) begin
      $display("test %s: every check passed", name);
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("FAIL %s: %0d failures, %0d checks", name, sb.fails, sb.checks);
      $fatal(1, "test %s failed", name);
    end
  endtask

  // PORT_UP and PORT_DOWN once per link edge, and an ERROR for every port error counted, or
  // a count in EVT_LOST for it, since the last reset of each instance
  task check_port_events();
    int counted[2];
    int lost[2];
    bit [31:0] data;
    env.wait_cycles(300);
    for (int i = 0; i < 2; i++) begin
      counted[i] = 0;
      lost[i] = 0;
      for (int p = 0; p < M_PORTS; p++) begin
        foreach (port_err_counters[c]) begin
          env.read_ok(i, port_reg(p, int'(port_err_counters[c])), data);
          counted[i] += int'(data);
        end
        env.read_ok(i, port_reg(p, int'(PC_EVT_LOST)), data);
        lost[i] += int'(data) - changes_lost[i][p][0] - changes_lost[i][p][1];
      end
    end
    env.wait_cycles(300);
    for (int i = 0; i < 2; i++) begin
      for (int p = 0; p < M_PORTS; p++) begin
        if (sb.event_masked[i][EV_PORT_UP] || sb.event_masked[i][EV_PORT_DOWN]) continue;
        need(
            sb.port_up_events[i][p] + changes_lost[i][p][1] == sb.link_rises[i][p] &&
                 sb.port_down_events[i][p] + changes_lost[i][p][0] == sb.link_falls[i][p],
            $sformatf(
            "inst %0d port %0d: %0d PORT_UP and %0d PORT_DOWN events (%0d and %0d lost) for %0d rises and %0d falls",
            i,
            p,
            sb.port_up_events[i][p],
            sb.port_down_events[i][p],
            changes_lost[i][p][1],
            changes_lost[i][p][0],
            sb.link_rises[i][p],
            sb.link_falls[i][p]
            ));
      end
      if (sb.event_masked[i][EV_ERROR]) continue;
      need(sb.port_err_events[i] + lost[i] == counted[i], $sformatf(
           "inst %0d: %0d port ERROR events and %0d lost for %0d port errors counted",
           i,
           sb.port_err_events[i],
           lost[i],
           counted[i]
           ));
      need(sb.framing_delivered[i] <= sb.framing_events[i] + lost[i], $sformatf(
           "inst %0d: %0d packets delivered with a framing error, %0d FRAMING events and %0d lost",
           i,
           sb.framing_delivered[i],
           sb.framing_events[i],
           lost[i]
           ));
    end
  endtask

  task run(string test);
    name = test;
    case (test)
      "smoke": smoke();
      "data_random": data_random();
      "ordered": ordered();
      "csr": csr();
      "lat_inject": lat_inject();
      "lat_eject": lat_eject();
      "errors": errors();
      "link_down": link_down();
      "reset_traffic": reset_traffic();
      "ack_timeout": ack_timeout();
      "stall_response": stall_response();
      "adaptive": adaptive();
      "eject_rate": eject_rate();
      "lat_match_short": lat_match(2, 16);
      "lat_match_long": lat_match(16, 36);
      "match_exact": match_exact();
      "axil_same_cycle": axil_same_cycle();
      "init_drop": init_drop();
      "dispatch_rate": dispatch_rate();
      "overrun": overrun();
      "handoff_chain": handoff_chain();
      "ack_burst": ack_burst();
      "seq_wrap": seq_wrap();
      "wild_older": wild_older();
      "handoff_inflight": handoff_inflight();
      "alias_timeout": alias_timeout();
      "reset_channels": reset_channels();
      "ctx_counters": ctx_counters();
      "evt_lost": evt_lost();
      "posted_full": posted_full();
      "unexp_full": unexp_full();
      "egress_room_edge": egress_room_edge();
      "id_churn": id_churn();
      "ordered_burst": ordered_burst();
      "class_reserve_edge": class_reserve_edge();
      "purge_traffic": purge_traffic();
      "soak_mixed": soak_mixed();
      "soak_link": soak_link();
      "soak_backpressure": soak_backpressure();
      "soak_rsp_behind": soak_rsp_behind();
      "msoak_mixed": msoak_mixed();
      "msoak_full": msoak_full();
      "msoak_handoff": msoak_handoff();
      "mask_order": mask_order();
      "mask_any_tag": mask_any_tag();
      "mask_chain": mask_chain();
      "mask_overlap": mask_overlap();
      "mask_unexp": mask_unexp();
      "mask_age_walk": mask_age_walk();
      "mask_age_first": mask_age_first();
      "mask_cancel": mask_cancel();
      "mask_lat": mask_lat();
      "mask_rate": mask_rate();
      "mask_overflow": mask_overflow();
      "mask_random": mask_random();
      "mask_reset": mask_reset();
      "mask_first_cmd": mask_first_cmd();
      "eject_drain_one_port": eject_drain(0, 1);
      "eject_drain_one_all": eject_drain(0, 4);
      "eject_drain_two_port": eject_drain(1, 1);
      "eject_drain_two_all": eject_drain(1, 4);
      "eject_drain_pending": eject_drain_pending();
      "eject_stream_one": eject_stream(0);
      "eject_stream_two": eject_stream(1);
      "eject_acks": eject_acks();
      "eject_msg_one_port": eject_msg(0, 1);
      "eject_msg_one_all": eject_msg(0, 4);
      "eject_msg_two_port": eject_msg(1, 1);
      "eject_msg_two_all": eject_msg(1, 4);
      "eject_msg_rate_port": eject_msg_rate(1);
      "eject_msg_rate_all": eject_msg_rate(4);
      "rx_hdr_err": rx_hdr_err();
      "rx_framing": rx_framing();
      "credit_vc": credit_vc();
      "match_ctx_range": match_ctx_range();
      "fabric_random": fabric_random();
      "rx_close_limit": rx_close_limit();
      "ord_word": ord_word();
      "ack_forged": ack_forged();
      "timeout_race": timeout_race();
      "cfg_traffic": cfg_traffic();
      "resume_race": resume_race();
      "match_race": match_race();
      "done_order": done_order();
      "adapt_cost": adapt_cost();
      "egress_down_queued": egress_down_queued();
      "ack_room": ack_room();
      "eject_tready": eject_tready();
      "classvc_apply": classvc_apply();
      "classvc_refuse": classvc_refuse();
      "classvc_v1": classvc_v1();
      "classvc_sequence": classvc_sequence();
      "classvc_ord_count": classvc_ord_count();
      "classvc_random": classvc_random();
      "classvc_full_count": classvc_full_count();
      "classvc_reset": classvc_reset();
      "eject_drain_senders": eject_drain_senders(8, 1);
      "eject_drain_sixteen": eject_drain_senders(16, 1);
      "eject_drain_spread": eject_drain_senders(8, 4);
      "ack_flit_detail": ack_flit_detail();
      "ctx_seq_reset": ctx_seq_reset();
      "dispatch_starve_s1": dispatch_starve(1);
      "dispatch_starve_s0": dispatch_starve(0);
      "dispatch_ordered": dispatch_ordered_flows(0);
      "dispatch_ord_split": dispatch_ordered_flows(1);
      "port_flap_held": port_flap_held();
      "port_enable_events": port_enable_events();
      "link_drop_tx": link_drop_tx();
      "room_starve_s1": room_starve(1, 0, 0);
      "room_starve_s0": room_starve(0, 0, 0);
      "room_starve_congested": room_starve(1, 1, 0);
      "room_starve_ordered": room_starve(1, 0, 1);
      "room_starve_rsp": room_starve_rsp();
      "room_starve_remap": room_starve_remap();
      "room_starve_both": room_starve_both();
      "eject_drain_spread16": eject_drain_nodes(16, 200);
      "eject_drain_many": eject_drain_nodes(64, 400);
      default: begin
        $display("FAIL unknown test %s", test);
        $fatal(1, "unknown test");
      end
    endcase
  endtask

  function int random_len();
    case ($urandom_range(
        3
    ))
      0: return $urandom_range(64);
      1: return $urandom_range(512, 65);
      2: return $urandom_range(4096);
      default: return 64 * $urandom_range(64, 1);
    endcase
  endfunction

  task smoke();
    brg_pkt p;
    env.bringup();
    p = env.send(0, 0, 1, 0, 0, 200);
    env.drain(20000);
    need(p.delivered && p.outcome == OUT_ACK, "the packet was not delivered and acked");
    finish();
  endtask

  task data_random();
    int used[2][M_PORTS];
    env.bringup();
    env.fab.hint_pct = 2;
    env.inj[1].obey_room[1] = 0;
    for (int i = 0; i < 2; i++) begin
      env.inj[i].gap_pct  = 20;
      env.ej[i].mode[0]   = 0;
      env.ej[i].mode[1]   = 0;
      env.ej[i].ready_pct = 60;
    end
    for (int n = 0; n < 600; n++) begin
      int src;
      src = n % 2;
      void'(env.send(
          src, $urandom_range(1), 1 - src, $urandom_range(7), $urandom_range(9) < 3, random_len()
      ));
      if (n % 40 == 39) env.wait_cycles($urandom_range(400));
    end
    env.drain(400000);
    foreach (sb.all[i]) if (sb.all[i].sent) used[sb.all[i].src][sb.all[i].tx_port]++;
    for (int i = 0; i < 2; i++)
      for (int p = 0; p < M_PORTS; p++)
        need(used[i][p] > 0, $sformatf("inst %0d port %0d carried no packet", i, p));
    need(sb.delivered == 600 && sb.acked == 600, "not every packet delivered and acked");
    finish();
  endtask

  // flows to B and to the third node alias in the flow table
  task ordered();
    int cls_b[3] = '{0, 1, 5};
    env.bringup();
    need(flow_hash(sb.nid[1], 0) == flow_hash(sb.nid[2], 0), "flows (B,0) and (C,0) do not alias");
    for (int i = 0; i < 2; i++) env.inj[i].gap_pct = 10;
    for (int n = 0; n < 480; n++) begin
      int stream;
      stream = (n / 2) % 2;
      case (n % 6)
        0, 1: void'(env.send(0, stream, 1, cls_b[n%3], 1, random_len()));
        2: void'(env.send(0, stream, 2, 0, 1, random_len()));
        3: void'(env.send(0, stream, 1, 0, 1, $urandom_range(64)));
        4: void'(env.send(1, stream, 0, $urandom_range(3), 1, random_len()));
        default: begin
          // long packet on stream 0 ahead of a short one of the same flow on stream 1
          void'(env.send(0, 0, 1, 2, 1, 4096));
          void'(env.send(0, 1, 1, 2, 1, 0));
        end
      endcase
      if (n % 30 == 29) env.wait_cycles($urandom_range(300));
    end
    env.drain(400000);
    need(env.fab.c_delivered > 0, "no packet reached the third node");
    need(sb.delivered == longint'(sb.all.size()) && sb.acked == longint'(sb.all.size()),
         "not every packet delivered and acked");
    finish();
  endtask

  // register map through AXI4-Lite
  task csr();
    typedef struct {
      bit [15:0] addr;
      bit [31:0] reset;
      bit [31:0] mask;
      int kind;
    } reg_t;
    reg_t regs[$];
    bit [31:0] data;
    bit [1:0] resp;
    brg_axil_req first;
    bit [127:0] err_rec;

    // access presented in the first cycle after reset ends
    first = env.make_req(0, R_ID);
    env.reset_inst(1, 16);
    env.reset_inst(0, 16, first);
    env.wait_req(0, first, 6000);
    need(first.done, "access in the first cycle after reset did not complete");
    if (first.done) begin
      if (first.data != 32'h4252_4754 || first.resp != 0)
        sb.fail($sformatf(
                "ID read in the first cycle after reset gave %h resp %0d", first.data, first.resp));
      $display("csr: access presented at reset end completed after %0d cycles",
               first.t_done - env.t_reset_end[0]);
      sb.checks++;
    end

    // kind 0 RO, 1 RW
    regs.push_back('{R_ID, 32'h4252_4754, 32'h0, 0});
    regs.push_back('{R_VERSION, 32'h0001_0001, 32'h0, 0});
    regs.push_back('{R_CONTROL, 32'h0, 32'h1, 1});
    regs.push_back('{R_LOCAL_NID, 32'h0, 32'hF_FFFF, 1});
    regs.push_back('{R_CLASS_VC, 32'hF0, 32'hFF, 1});
    regs.push_back('{R_ADAPT_WEIGHT, 32'h201, 32'hFFF, 1});
    regs.push_back('{R_PORT_ENABLE, 32'hF, 32'hF, 1});
    regs.push_back('{R_PORT_STATUS, 32'h0, 32'h0, 0});
    regs.push_back('{R_TIMEOUT, 32'h800, 32'hFFFF, 1});
    regs.push_back('{R_QUIET, 32'h800, 32'hFFFF, 1});
    regs.push_back('{R_ACK_TIMER, 32'h40, 32'hFFFF, 1});
    regs.push_back('{R_EVENT_ENABLE, 32'h1FFF, 32'h1FFF, 1});
    regs.push_back('{R_IRQ_CAUSE, 32'h0, 32'h0, 0});
    regs.push_back('{R_IRQ_ENABLE, 32'h0, 32'h9FFF, 1});
    regs.push_back('{R_ID_STATUS, 32'h1000, 32'h0, 0});
    regs.push_back('{R_STORE_STATUS, 32'h2000_2000, 32'h0, 0});
    regs.push_back('{R_STALE_ACK, 32'h0, 32'h0, 0});
    regs.push_back('{R_CLASS_BUSY, 32'h0, 32'h0, 0});
    for (int c = 0; c < M_CLASSES; c++) regs.push_back('{R_ORD_COUNT + 16'(4 * c), 32'h0, 32'h0, 0});
    for (int p = 0; p < M_PORTS; p++)
      for (int c = 0; c < 11; c++) regs.push_back('{port_reg(p, 4 * c), 32'h0, 32'h0, 0});
    regs.push_back('{R_ERR_COUNT, 32'h0, 32'h0, 0});
    for (int w = 0; w < 4; w++) regs.push_back('{R_ERR_LAST + 16'(4 * w), 32'h0, 32'h0, 0});

    // reset values
    foreach (regs[i]) begin
      env.read_reg(0, regs[i].addr, data, resp);
      if (resp != 0 || data != regs[i].reset)
        sb.fail($sformatf(
                "register %h reset value %h resp %0d, expected %h",
                regs[i].addr,
                data,
                resp,
                regs[i].reset
                ));
      sb.checks++;
    end

    // access types
    foreach (regs[i]) begin
      if (regs[i].kind == 0 && regs[i].addr != R_IRQ_CAUSE) begin
        env.write_reg(0, regs[i].addr, 32'hFFFF_FFFF, resp);
        env.read_reg(0, regs[i].addr, data, resp);
        if (data != regs[i].reset)
          sb.fail($sformatf("read-only register %h changed to %h", regs[i].addr, data));
      end else if (regs[i].kind == 1) begin
        env.write_ok(0, regs[i].addr, 32'hFFFF_FFFF);
        env.read_ok(0, regs[i].addr, data);
        if (data != regs[i].mask)
          sb.fail(
              $sformatf(
              "register %h reads %h after all ones, expected %h", regs[i].addr, data, regs[i].mask
              ));
        env.write_ok(0, regs[i].addr, 32'h0);
        env.read_ok(0, regs[i].addr, data);
        if (data != 0) sb.fail($sformatf("register %h reads %h after zero", regs[i].addr, data));
        env.write_ok(0, regs[i].addr, regs[i].reset);
      end
      sb.checks++;
    end

    // byte strobes
    env.write_ok(0, R_LOCAL_NID, 32'h0001_2345);
    env.write_reg(0, R_LOCAL_NID, 32'hFFFF_FFAA, resp, 4'b0001);
    env.read_ok(0, R_LOCAL_NID, data);
    if (data != 32'h0001_23AA)
      sb.fail($sformatf("strobed write gave LOCAL_NID %h, expected 000123aa", data));
    env.write_ok(0, R_LOCAL_NID, 32'h0);
    sb.checks++;

    // unlisted addresses
    foreach (unlisted[i]) begin
      env.read_reg(0, unlisted[i], data, resp);
      if (resp != 2'b10 || data != 0)
        sb.fail($sformatf(
                "read of unlisted %h gave %h resp %0d, expected SLVERR and zero",
                unlisted[i],
                data,
                resp
                ));
      env.write_reg(0, unlisted[i], 32'hFFFF_FFFF, resp);
      if (resp != 2'b10)
        sb.fail($sformatf("write of unlisted %h resp %0d, expected SLVERR", unlisted[i], resp));
      sb.checks++;
    end

    // interrupt cause, write one to clear
    sb.allow_rx_err[ERR_BAD_COMMAND] = 1;
    env.write_ok(0, R_IRQ_ENABLE, 32'h1000);
    env.cmd[0].queue.push_back(256'h6);
    env.wait_cycles(200);
    need(sb.err_count[0][ERR_BAD_COMMAND] == 1, "bad receive command raised no ERROR BAD_COMMAND");
    env.read_ok(0, R_IRQ_CAUSE, data);
    if (data != cause_seen(0))
      sb.fail($sformatf("IRQ_CAUSE %h, events seen give %h", data, cause_seen(0)));
    if (!env.vif[0].irq) sb.fail("o_irq low with ERROR cause enabled");
    env.read_ok(0, R_ERR_COUNT, data);
    if (data != 1) sb.fail($sformatf("ERR_COUNT %0d after one error", data));
    err_rec = sb.last_error[0];
    if (err_rec[7:0] != ERR_BAD_COMMAND || err_rec[11:8] != 4'd15)
      sb.fail($sformatf("BAD_COMMAND error record %h: code or source wrong", err_rec));
    for (int w = 0; w < 4; w++) begin
      env.read_ok(0, R_ERR_LAST + 16'(4 * w), data);
      if (data != err_rec[32*w+:32])
        sb.fail($sformatf("ERR_LAST%0d %h, event word %h", w, data, err_rec[32*w+:32]));
    end
    env.write_ok(0, R_IRQ_CAUSE, 32'h0000_0FFF);
    env.read_ok(0, R_IRQ_CAUSE, data);
    if (data[12] != 1) sb.fail($sformatf("IRQ_CAUSE %h after clearing other bits", data));
    env.write_ok(0, R_IRQ_CAUSE, 32'h1000);
    env.read_ok(0, R_IRQ_CAUSE, data);
    if (data != 0) sb.fail($sformatf("IRQ_CAUSE %h after write one to clear", data));
    env.wait_cycles(2);
    if (env.vif[0].irq) sb.fail("o_irq high after the cause was cleared");
    sb.checks += 6;
    finish(0);
  endtask

  function bit [15:0] port_reg(int p, int offset);
    return R_PORT_BASE + 16'(int'(R_PORT_STRIDE) * p + offset);
  endfunction

  function bit [31:0] cause_seen(int i);
    bit [31:0] c;
    c = '0;
    for (int t = 0; t < 13; t++) if (sb.ev_count[i][t] > 0) c[t] = 1;
    return c;
  endfunction


  // host first beat to first flit on the port, idle port with credits
  task lat_inject();
    int worst[2];
    brg_pkt p;
    env.bringup();
    for (int p0 = 0; p0 < M_PORTS; p0++) env.fab.link[0][p0].duty = 2944;
    env.wait_cycles(100);
    worst = '{0, 0};
    for (int n = 0; n < 8; n++) begin
      bit ord;
      ord = n[0];
      // a new class each time, so an ordered packet finds its flow with nothing outstanding
      p   = env.send(0, n % 2, 1, n % 4, ord, 256);
      env.drain(20000);
      env.wait_cycles(200);
      if (p.sent) begin
        $display("lat_inject: %s packet %0d cycles", ord ? "ordered" : "unordered",
                 p.t_tx - p.t_accept);
        if (p.t_tx - p.t_accept > longint'(worst[ord])) worst[ord] = int'(p.t_tx - p.t_accept);
      end
      need(p.sent, "packet never sent");
    end
    $display("lat_inject: worst unordered %0d cycles (target 14), ordered %0d cycles (target 16)",
             worst[0], worst[1]);
    need(worst[0] <= 14, $sformatf("unordered injection latency %0d above 14", worst[0]));
    need(worst[1] <= 16, $sformatf("ordered injection latency %0d above 16", worst[1]));
    finish();
  endtask

  // first flit at the ingress to header beat at the host
  task lat_eject();
    int worst;
    brg_pkt p;
    env.bringup();
    worst = 0;
    for (int n = 0; n < 8; n++) begin
      p = env.send(0, n % 2, 1, n % 4, 0, 64 * n);
      env.drain(20000);
      env.wait_cycles(100);
      need(p.delivered && p.t_rx_head != 0, "packet not delivered");
      if (p.delivered && p.t_rx_head != 0) begin
        int lat;
        lat = sb.eject_latency[sb.eject_latency.size()-1];
        $display("lat_eject: %0d cycles", lat);
        if (lat > worst) worst = lat;
      end
    end
    $display("lat_eject: worst %0d cycles (target 10)", worst);
    need(worst <= 10, $sformatf("ejection latency %0d above 10", worst));
    finish();
  endtask

  task errors();
    bit [31:0] data;
    int crc_sum;
    int nid_sum;
    send_t c;
    env.timeout_ticks = 8;
    env.bringup();
    sb.allow_timeout = 1;

    // header CRC and destination NID on the way to B
    env.fab.corrupt_crc[1] = 1;
    void'(env.send(0, 0, 1, 0, 0, 300));
    env.drain(30000);
    env.fab.corrupt_nid[1] = 1;
    void'(env.send(0, 1, 1, 1, 0, 64));
    env.drain(30000);

    // length mismatch, padded and cut
    void'(env.send(0, 0, 1, 2, 0, 300, 2));
    void'(env.send(0, 1, 1, 3, 0, 100, 5));

    // bad opcode and bad length
    c = env.cmd_of(1, 0, 0, 128, 3'd5);
    void'(env.send_cmd(0, 0, c));
    c = env.cmd_of(1, 1, 0, 5000);
    void'(env.send_cmd(0, 1, c, 3));
    void'(env.send(0, 0, 1, 0, 0, 128));
    env.drain(60000);

    crc_sum = 0;
    nid_sum = 0;
    for (int p = 0; p < M_PORTS; p++) begin
      env.read_ok(1, port_reg(p, int'(PC_CRC_ERR)), data);
      crc_sum += data;
      env.read_ok(1, port_reg(p, int'(PC_NID_ERR)), data);
      nid_sum += data;
    end
    need(crc_sum == 1, $sformatf("CRC_ERR counters sum to %0d, expected 1", crc_sum));
    need(nid_sum == 1, $sformatf("NID_ERR counters sum to %0d, expected 1", nid_sum));
    need(sb.err_count[1][ERR_HDR_CRC] == 1 && sb.err_count[1][ERR_DST_NID] == 1,
         "receiver errors not raised once each");
    need(sb.err_count[0][ERR_LEN_MISMATCH] == 2, "two LEN_MISMATCH errors expected");
    need(sb.err_count[0][ERR_BAD_OPCODE] == 1 && sb.err_count[0][ERR_BAD_LENGTH] == 1,
         "bad opcode and bad length errors expected");
    need(sb.timeouts == 2, $sformatf(
         "%0d timeouts, expected 2 for the corrupted packets", sb.timeouts));
    env.read_ok(0, R_ERR_COUNT, data);
    need(data == 4, $sformatf("ERR_COUNT of A %0d, expected 4", data));
    env.read_ok(1, R_ERR_COUNT, data);
    need(data == 2, $sformatf("ERR_COUNT of B %0d, expected 2", data));
    finish();
  endtask

  task link_down();
    longint e;
    int pin;
    int after_resume;
    brg_pkt fresh[$];
    int framing_seen;
    brg_pkt big;
    brg_pkt p;
    int ups_before;
    env.timeout_ticks = 8;
    env.bringup();
    sb.allow_timeout = 1;
    sb.allow_drop = 1;
    sb.allow_loss = 1;
    sb.allow_rx_err[ERR_FRAMING] = 1;

    // ordered flow pinned to a port that goes down
    for (int n = 0; n < 20; n++) void'(env.send(0, n % 2, 1, 0, 1, 1024));
    env.wait_cycles(300);
    p   = sb.all[sb.all.size()-1];
    e   = sb.entry_key(sb.all[0]);
    pin = sb.pin_port.exists(e) ? sb.pin_port[e] : 0;
    for (int n = 0; n < 40; n++) void'(env.send(0, n % 2, 1, 0, 1, 1024));
    env.wait_cycles(100);
    ups_before = sb.port_up[0][pin];
    env.fab.set_link(0, pin, 0, env.cycle);
    $display("link_down: A port %0d down at cycle %0d", pin, env.cycle);
    for (int n = 0; n < 20; n++) begin
      void'(env.send(0, n % 2, 1, 0, 1, 256));
      env.wait_cycles(50);
    end
    env.wait_cycles(8 * 1024 + 5000);
    need(sb.port_down[0][pin] == 1, "no PORT_DOWN event for the port");
    need(sb.err_count[0][ERR_PIN_DOWN_DROP] >= 1, "no PIN_DOWN_DROP");
    need(sb.err_count[0][ERR_FROZEN_DROP] >= 1, "no FROZEN_DROP after the flow froze");
    env.fab.set_link(0, pin, 1, env.cycle);
    env.wait_ports(0, 4'hF);
    need(sb.port_up[0][pin] == ups_before + 1, "no PORT_UP event for the port");
    env.post_cmd(0, RC_RESUME_FLOW, 0, 24'(sb.nid[1]), 32'd0, 0, 0, 0, 1);
    env.wait_cycles(200);
    for (int n = 0; n < 10; n++) fresh.push_back(env.send(0, n % 2, 1, 0, 1, 512));
    env.drain(60000);
    after_resume = 0;
    foreach (fresh[i]) if (fresh[i].delivered && fresh[i].outcome == OUT_ACK) after_resume++;
    need(after_resume == 10, $sformatf("%0d of 10 packets delivered after resume", after_resume));

    // a link at the receiver drops in the middle of a packet
    big = env.send(0, 0, 1, 1, 0, 4096);
    framing_seen = 0;
    for (int n = 0; n < 5000 && framing_seen == 0; n++) begin
      env.wait_cycles(1);
      for (int p0 = 0; p0 < M_PORTS; p0++) begin
        if (env.fab.link[1][p0].idx[0] > 4) begin
          env.fab.set_link(1, p0, 0, env.cycle);
          framing_seen = p0 + 1;
          break;
        end
      end
    end
    need(framing_seen > 0, "the long packet was never seen mid-flight");
    env.wait_cycles(3000);
    need(big.delivered && big.framing,
         "packet cut by link down not delivered with a framing error");
    need(sb.err_count[1][ERR_FRAMING] >= 1, "no FRAMING error at the receiver");
    if (framing_seen > 0) env.fab.set_link(1, framing_seen - 1, 1, env.cycle);
    env.drain(60000);
    need(big.outcome == OUT_TIMEOUT,
         "packet closed with a framing error was not timed out at the sender");
    finish();
  endtask

  task reset_traffic();
    brg_axil_req first;
    longint fresh_before;
    int pre;
    int delivered_to[2];
    env.timeout_ticks = 8;
    env.bringup();
    sb.allow_timeout = 1;
    sb.allow_loss = 1;
    sb.allow_drop = 1;
    sb.allow_rx_err[ERR_FRAMING] = 1;
    for (int n = 0; n < 300; n++) begin
      int src;
      src = n % 2;
      void'(env.send(
          src, $urandom_range(1), 1 - src, $urandom_range(7), $urandom_range(3) == 0, random_len()
      ));
    end
    env.wait_cycles(3000);

    // B resets under traffic, and the fabric ends facing A restart with it
    first = env.make_req(0, R_ID);
    pre = sb.all.size();
    fresh_before = env.fab.link[0][0].fresh_from_dut;
    for (int p = 0; p < M_PORTS; p++) env.fab.link[0][p].restart(env.cycle);
    env.reset_inst(1, 20, first);
    env.wait_req(1, first, 6000);
    need(first.done && first.data == 32'h4252_4754,
         "ID read in the first cycle after reset failed");
    env.configure(1);
    env.wait_ports(1, 4'hF);

    // ordered flows of A that lost packets are frozen until software resumes them
    env.wait_cycles(env.timeout_ticks * M_TICK_CYCLES + 5000);
    for (int c = 0; c < M_CLASSES; c++)
      env.post_cmd(0, RC_RESUME_FLOW, 0, 24'(sb.nid[1]), 32'(c), 0, 0, 0, 1);
    env.wait_cycles(500);

    for (int n = 0; n < 200; n++) begin
      int src;
      src = n % 2;
      void'(env.send(
          src, $urandom_range(1), 1 - src, $urandom_range(7), $urandom_range(3) == 0, random_len()
      ));
    end
    env.drain(200000);
    delivered_to = '{0, 0};
    for (int i = pre; i < sb.all.size(); i++)
      if (sb.all[i].delivered) delivered_to[1-sb.all[i].src]++;
    need(delivered_to[0] == 100 && delivered_to[1] == 100, $sformatf(
         "after reset %0d/100 delivered to A, %0d/100 to B", delivered_to[0], delivered_to[1]));
    need(env.fab.link[0][0].restarts > 0, "A never saw a restart");
    need(env.fab.link[1][0].fresh_inits > 0, "the fabric never answered the INIT of the reset B");
    need(env.fab.link[0][0].fresh_from_dut > fresh_before,
         "A sent no fresh INIT after the fabric end restarted");
    finish();
  endtask

  task ack_timeout();
    brg_pkt held[$];
    brg_pkt late[$];
    brg_pkt fresh[$];
    int port;
    bit [31:0] stale;
    env.timeout_ticks = 4;
    env.bringup();
    sb.allow_timeout = 1;
    sb.allow_drop = 1;

    // class 0 from A lands on stream 0 of B, which stops taking beats
    env.ej[1].mode[0] = 1;
    for (int n = 0; n < 6; n++) begin
      held.push_back(env.send(0, n % 2, 1, 0, 1, 512));
      held[n].expect_timeout = 1;
    end
    for (int n = 0; n < 40 && sb.timeouts == 0; n++) env.wait_cycles(500);
    need(sb.timeouts > 0, "no TIMEOUT while the host stalls");
    env.wait_cycles(500);
    for (int n = 0; n < 3; n++) late.push_back(env.send(0, n % 2, 1, 0, 1, 64));
    env.wait_cycles(5000);
    foreach (held[i])
      need(held[i].outcome == OUT_TIMEOUT, $sformatf("held packet %0d not timed out", i));
    foreach (late[i])
      need(late[i].outcome == OUT_DROP && late[i].drop_code == ERR_FROZEN_DROP, $sformatf(
           "packet %0d after the timeout not dropped FROZEN_DROP", i));
    port = held[0].tx_port;

    // host resumes, the stale acks are ignored, software resumes the flow on its kept pin
    env.ej[1].mode[0] = 2;
    env.wait_cycles(3000);
    foreach (held[i])
      need(held[i].delivered, $sformatf("held packet %0d not delivered after the stall", i));

    // each late ack names an ID whose generation moved on at the timeout
    env.read_ok(0, R_STALE_ACK, stale);
    need(stale == 32'(held.size()), $sformatf(
         "STALE_ACK of A is %0d after %0d late acks", stale, held.size()));
    env.post_cmd(0, RC_RESUME_FLOW, 0, 24'(sb.nid[1]), 32'd0);
    env.wait_cycles(200);
    for (int n = 0; n < 4; n++) fresh.push_back(env.send(0, n % 2, 1, 0, 1, 256));
    env.drain(40000);
    foreach (fresh[i]) begin
      need(fresh[i].outcome == OUT_ACK, $sformatf("packet %0d after resume not acked", i));
      need(fresh[i].tx_port == port, $sformatf("packet %0d after resume left the kept pin", i));
    end
    finish();
  endtask

  task stall_response();
    brg_pkt req0[$];
    brg_pkt during[$];
    brg_pkt rsp0[$];
    brg_pkt back[$];
    int waited;
    env.bringup();

    // long requests for stream 0 of B
    for (int n = 0; n < 4; n++) req0.push_back(env.send(0, n % 2, 1, 0, 0, 4096));
    waited = 0;
    while (env.ej[1].beats[0].size() == 0 && waited < 20000) begin
      env.wait_cycles(1);
      waited++;
    end
    env.ej[1].mode[0] = 1;
    need(env.ej[1].beats[0].size() > 0, "no request started on stream 0");

    // responses and requests for stream 1, responses for stream 0, and B's own packets
    for (int n = 0; n < 10; n++) begin
      during.push_back(env.send(0, n % 2, 1, 4, 0, $urandom_range(1024)));
      during.push_back(env.send(0, n % 2, 1, 1, 0, $urandom_range(1024)));
      rsp0.push_back(env.send(0, n % 2, 1, 5, 0, $urandom_range(1024)));
      back.push_back(env.send(1, n % 2, 0, $urandom_range(7), 0, $urandom_range(1024)));
    end
    env.wait_cycles(4000);
    foreach (during[i])
      need(during[i].delivered, $sformatf(
           "stream 1 %s not delivered during the stall", during[i].describe()));
    foreach (back[i])
      need(back[i].outcome == OUT_ACK, $sformatf(
           "B's %s not acked during the stall", back[i].describe()));
    need(env.ej[1].beats[0].size() > 0 && !req0[0].delivered, "stream 0 was not held mid-request");
    env.ej[1].mode[0] = 2;
    env.drain(60000);
    foreach (rsp0[i]) need(rsp0[i].delivered, "stream 0 response not delivered after release");
    finish();
  endtask

  // exact matching across the fabric: post then message, message then post, disabled context
  task match_exact();
    send_t  c;
    brg_pkt p;
    env.bringup();
    env.post_cmd(1, RC_CTX_ENABLE, 16'd7, 0, 0, 32'd100);
    env.wait_cycles(100);

    env.post_cmd(1, RC_POST, 16'd7, 24'h11, 32'hAA, 32'hC0DE_0001);
    env.wait_cycles(100);
    c = env.cmd_of(1, 0, 0, 128, OPC_MSG, 16'd7, 24'h11, 32'hAA);
    p = env.send_cmd(0, 0, c);
    env.drain(20000);
    need(p.delivered, "matched message not delivered");

    c = env.cmd_of(1, 1, 0, 64, OPC_MSG, 16'd7, 24'h22, 32'hBB);
    p = env.send_cmd(0, 1, c);
    env.drain(20000);
    need(p.delivered, "unexpected message not delivered");
    env.post_cmd(1, RC_POST, 16'd7, 24'h22, 32'hBB, 32'hC0DE_0002);
    env.wait_cycles(300);
    need(sb.ev_count[1][EV_MATCH] == 1, "no MATCH event for the post that took the stored header");

    c = env.cmd_of(1, 0, 0, 0, OPC_MSG, 16'd9, 24'h33, 32'hCC);
    p = env.send_cmd(0, 0, c);
    env.drain(20000);
    need(p.delivered, "message to a disabled context not delivered");
    finish();
  endtask
  // a write and a read of one register presented together; the write is performed first
  task axil_same_cycle();
    typedef struct {
      bit [15:0] addr;
      bit [31:0] reset;
      bit [31:0] mask;
    } rw_t;
    rw_t regs [$];
    int  same;
    env.reset_inst(1, 16);
    env.reset_inst(0, 16);
    regs.push_back('{R_LOCAL_NID, 32'h0, 32'hF_FFFF});
    regs.push_back('{R_CLASS_VC, 32'hF0, 32'hFF});
    regs.push_back('{R_ADAPT_WEIGHT, 32'h201, 32'hFFF});
    regs.push_back('{R_PORT_ENABLE, 32'hF, 32'hF});
    regs.push_back('{R_TIMEOUT, 32'h800, 32'hFFFF});
    regs.push_back('{R_ACK_TIMER, 32'h40, 32'hFFFF});
    regs.push_back('{R_IRQ_ENABLE, 32'h0, 32'h9FFF});
    same = 0;
    for (int n = 0; n < 28; n++) begin
      rw_t r;
      bit [31:0] old_value;
      bit [31:0] new_value;
      bit [31:0] want;
      longint t_write;
      brg_axil_req wr;
      brg_axil_req rd;
      r = regs[n%regs.size()];
      old_value = $urandom & r.mask;
      do new_value = $urandom & r.mask; while (new_value == old_value);
      env.write_ok(0, r.addr, old_value);
      wr = env.make_req(1, r.addr, new_value);
      rd = env.make_req(0, r.addr);
      wr.partner = rd;
      env.axil[0].queue.push_back(wr);
      env.wait_req(0, wr);
      env.wait_req(0, rd);
      if (!wr.done || !rd.done) continue;
      t_write = (wr.t_addr > wr.t_data) ? wr.t_addr : wr.t_data;
      // both were presented in one cycle, so the write is performed first
      want = new_value;
      if (rd.t_addr == t_write) same++;
      $display("axil_same_cycle: %h aw cycle %0d w cycle %0d ar cycle %0d, read %h (old %h new %h)",
               r.addr, wr.t_addr, wr.t_data, rd.t_addr, rd.data, old_value, new_value);
      if (wr.resp != 0 || rd.resp != 0)
        sb.fail($sformatf("register %h: write resp %0d, read resp %0d", r.addr, wr.resp, rd.resp));
      if (rd.data != want)
        sb.fail($sformatf(
                "register %h: read accepted at cycle %0d, write at %0d, read %h, expected %h (old %h new %h)",
                r.addr,
                rd.t_addr,
                t_write,
                rd.data,
                want,
                old_value,
                new_value
                ));
      sb.checks++;
    end
    $display("axil_same_cycle: %0d of 28 pairs accepted in one cycle", same);
    sb.checks++;
    foreach (regs[i]) env.write_ok(0, regs[i].addr, regs[i].reset);
    finish(0);
  endtask

  // links drop while INIT or INIT_ACK is on the wire, then carry traffic
  task init_drop();
    int kinds[3];
    env.bringup();
    for (int round = 0; round < 24; round++) begin
      int s;
      int p;
      int n;
      brg_fab_link l;
      s = round % 2;
      p = (round / 2) % M_PORTS;
      l = env.fab.link[s][p];
      env.fab.set_link(s, p, 0, env.cycle);
      env.wait_cycles($urandom_range(100, 20));
      case (round % 3)
        0: l.drop_on_init = 1;
        1: l.drop_on_dut_init = 1;
        default: l.drop_on_init_ack = 1;
      endcase
      env.fab.set_link(s, p, 1, env.cycle);
      n = 0;
      while (l.up && n < 3000) begin
        env.wait_cycles(1);
        n++;
      end
      need(!l.up, $sformatf("link %0d/%0d did not drop inside the handshake", s, p));
      l.drop_on_init = 0;
      l.drop_on_dut_init = 0;
      l.drop_on_init_ack = 0;
      env.wait_cycles($urandom_range(100, 20));
      env.fab.set_link(s, p, 1, env.cycle);
      env.wait_cycles($urandom_range(300));
    end
    kinds = '{0, 0, 0};
    for (int s = 0; s < 2; s++)
      for (int p = 0; p < M_PORTS; p++)
        for (int k = 0; k < 3; k++) kinds[k] += env.fab.link[s][p].drops_in_init[k];
    $display(
        "init_drop: %0d drops after the fabric INIT, %0d after Bergamo's INIT, %0d after the fabric INIT_ACK",
        kinds[0], kinds[1], kinds[2]);
    need(kinds[0] == 8 && kinds[1] == 8 && kinds[2] == 8, "not every drop landed in its window");
    env.wait_ports(0, 4'hF);
    env.wait_ports(1, 4'hF);

    for (int n = 0; n < 200; n++) begin
      int src;
      src = n % 2;
      void'(env.send(
          src, $urandom_range(1), 1 - src, $urandom_range(7), $urandom_range(3) == 0, random_len()
      ));
    end
    env.drain(200000);
    for (int s = 0; s < 2; s++)
      for (int p = 0; p < M_PORTS; p++) begin
        need(sb.port_down[s][p] == env.fab.link[s][p].falls, $sformatf(
             "inst %0d port %0d: %0d PORT_DOWN events for %0d falls",
             s,
             p,
             sb.port_down[s][p],
             env.fab.link[s][p].falls
             ));
        need(sb.port_up[s][p] == env.fab.link[s][p].rises, $sformatf(
             "inst %0d port %0d: %0d PORT_UP events for %0d rises",
             s,
             p,
             sb.port_up[s][p],
             env.fab.link[s][p].rises
             ));
      end
    need(sb.delivered == 200 && sb.acked == 200, "not every packet delivered and acked");
    finish();
  endtask

  // two-flit packets from both streams of A at full host rate, over a 4 us round trip
  task dispatch_rate();
    int warm;
    int window;
    longint t0;
    int accepted;
    int sent;
    int min_free;
    int n;
    bit [31:0] data;
    real rate;
    env.bringup();
    for (int s = 0; s < 2; s++) for (int p = 0; p < M_PORTS; p++) env.fab.link[s][p].duty = 2944;
    foreach (env.fab.node[k]) env.fab.node[k].duty = 2944;
    env.fab.min_delay = 1100;
    env.fab.max_delay = 1100;
    env.fab.node_ack_delay = 1100;
    env.inj[0].gap_pct = 0;
    env.evt[0].ready_pct = 100;
    warm = 3000;
    window = 6000;
    min_free = 4096;
    t0 = env.cycle + longint'(warm);
    n = 0;
    while (env.cycle < t0 + longint'(window)) begin
      for (int s = 0; s < M_STREAMS; s++)
      while (env.inj[0].queue[s].size() < 32) begin
        // half to B, half to the third node, so that B's ejection is not the limit
        void'(env.send(0, s, (n % 2 == 0) ? 1 : 2, $urandom_range(7), 0, 64));
        n++;
      end
      env.read_ok(0, R_ID_STATUS, data);
      if (env.cycle >= t0 && int'(data[12:0]) < min_free) min_free = int'(data[12:0]);
    end
    accepted = 0;
    sent = 0;
    foreach (sb.all[i]) begin
      if (sb.all[i].src == 0 && sb.all[i].t_accept >= t0 && sb.all[i].t_accept < t0 + longint'(window))
        accepted++;
      if (sb.all[i].src == 0 && sb.all[i].sent && sb.all[i].t_tx >= t0 &&
          sb.all[i].t_tx < t0 + longint'(window))
        sent++;
    end
    rate = real'(accepted) / real'(window);
    $display("dispatch_rate: %0d headers left the ports of A in the same %0d cycles", sent, window);
    need(sent >= window - 4, $sformatf("%0d headers sent in %0d cycles", sent, window));
    $display(
        "dispatch_rate: %0d packets of two flits accepted in %0d cycles, %0.4f per cycle (target 1), fewest free IDs %0d",
        accepted, window, rate, min_free);
    need(accepted >= window - 2, $sformatf("dispatch rate %0.4f per cycle below 1", rate));
    need(min_free > 0, "the packet ID pool ran empty");
    env.drain(200000);
    finish();
  endtask

  // a flit without credit in the middle of a packet, at a receiver whose buffer is full
  task overrun();
    int cls;
    int stable;
    int cuts;
    bit [31:0] data;
    brg_fab_link l;
    env.timeout_ticks = 8;
    env.bringup();
    sb.allow_timeout = 1;
    cls = -1;
    for (int c = 3; c >= 0; c--) if (stream_hash(sb.nid[0], 3'(c)) == 0) cls = c;
    need(cls >= 0, "no request class of A lands on stream 0 of B");
    if (cls < 0) cls = 0;
    env.fab.force_port[1] = 0;
    l = env.fab.link[1][0];
    env.ej[1].mode[0] = 1;
    for (int n = 0; n < 8; n++) void'(env.send(0, n % 2, 1, cls, 0, 4096));
    stable = 0;
    for (int n = 0; n < 30000 && stable < 500; n++) begin
      env.wait_cycles(1);
      if (l.cr_rsv[0] == 0 && l.cr_sh == 0 && l.q[0].size() > 0 && l.idx[0] > 0) stable++;
      else stable = 0;
    end
    need(stable >= 500, "port 0 of B never held a full buffer in the middle of a packet");
    l.cut_on_overrun = 1;
    l.overrun = 1;
    env.wait_cycles(300);
    need(l.overrun == 0, "the flit without credit was never sent");
    l.cut_on_overrun = 0;
    env.fab.force_port[1] = -1;
    env.wait_cycles(500);
    env.ej[1].mode[0] = 2;
    env.drain(100000);
    cuts = 0;
    foreach (sb.all[i]) if (sb.all[i].cut) cuts++;
    need(cuts == 1, $sformatf("%0d packets cut by the overrun, expected 1", cuts));
    need(sb.err_count[1][ERR_OVERRUN] == 1, "no ERROR OVERRUN at B");
    need(sb.err_count[1][ERR_FRAMING] == 1, "no ERROR FRAMING at B");
    env.read_ok(1, port_reg(0, int'(PC_OVERRUN)), data);
    need(data == 1, $sformatf("OVERRUN counter of B port 0 is %0d, expected 1", data));
    env.read_ok(1, port_reg(0, int'(PC_FRAMING)), data);
    need(data == 1, $sformatf("FRAMING counter of B port 0 is %0d, expected 1", data));
    finish();
  endtask
  // posted and unexpected chains that reach the limit of 16 hand their context off
  task handoff_chain();
    send_t c;
    brg_pkt p;
    brg_pkt msgs[$];
    int unexpected;
    int handed;
    env.bringup();
    for (int ctx = 12; ctx <= 14; ctx++) env.post_cmd(1, RC_CTX_ENABLE, 16'(ctx), 0, 0, 32'd0);
    env.wait_cycles(100);

    // seventeen exact posts with one key: the last would make the chain 17 long
    for (int n = 0; n < 17; n++)
      env.post_cmd(1, RC_POST, 16'd12, 24'h44, 32'h1234, 32'hD000_0000 + 32'(n));
    env.wait_cycles(500);
    need(sb.ev_count[1][EV_POST_REJECTED] == 1, "seventeenth post not rejected");
    need(sb.ev_count[1][EV_HANDOFF] == 1, "no HANDOFF event at the posted chain limit");

    // a message and a post of the handed-off context
    c = env.cmd_of(1, 0, 0, 64, OPC_MSG, 16'd12, 24'h44, 32'h1234);
    p = env.send_cmd(0, 0, c);
    env.drain(20000);
    need(p.delivered, "message to the handed-off context not delivered");
    env.post_cmd(1, RC_POST, 16'd12, 24'h55, 32'h1, 32'hD000_0100);
    env.wait_cycles(300);
    need(sb.ev_count[1][EV_POST_REJECTED] == 2, "post to a handed-off context not rejected");

    // another context still matches
    env.post_cmd(1, RC_POST, 16'd13, 24'h44, 32'h1234, 32'hD000_0200);
    env.wait_cycles(100);
    c = env.cmd_of(1, 1, 0, 0, OPC_MSG, 16'd13, 24'h44, 32'h1234);
    p = env.send_cmd(0, 1, c);
    env.drain(20000);
    need(p.delivered, "message to context 13 not delivered");

    // seventeen messages of one key on one ordered flow: 16 stored, the last handed off
    for (int n = 0; n < 17; n++) begin
      c = env.cmd_of(1, 2, 1, 32, OPC_MSG, 16'd14, 24'h66, 32'h5678);
      msgs.push_back(env.send_cmd(0, n % 2, c));
    end
    env.drain(40000);
    unexpected = 0;
    handed = 0;
    foreach (msgs[i]) begin
      if (msgs[i].delivered && msgs[i].outcome == OUT_ACK) begin
        if (i < 16) unexpected++;
        else handed++;
      end
    end
    need(unexpected == 16 && handed == 1, "unexpected chain messages not all delivered and acked");
    need(sb.ev_count[1][EV_HANDOFF] == 2, "no HANDOFF event at the unexpected chain limit");
    finish();
  endtask
  // bursts of short packets from A to B, so that B fills ack records of 8 IDs
  task ack_burst();
    int bursts;
    env.bringup();
    bursts = 60;
    for (int b = 0; b < bursts; b++) begin
      int size;
      size = 6 + (b % 5);
      for (int n = 0; n < size; n++) void'(env.send(0, n % 2, 1, n % 4, 0, 64 * (b % 3)));
      env.wait_cycles(200 + 100 * (b % 3));
    end
    env.drain(60000);
    need(sb.delivered == longint'(sb.all.size()) && sb.acked == longint'(sb.all.size()),
         "not every packet delivered and acked");
    finish();
  endtask
`include "brg_top_tests_corner.svh"
`include "brg_top_tests_cov.svh"
`include "brg_top_tests_stress.svh"
`include "brg_top_tests_soak.svh"
`include "brg_top_tests_msoak.svh"
`include "brg_top_tests_mask.svh"
`include "brg_top_tests_fabric.svh"
`include "brg_top_tests_host.svh"
`include "brg_top_tests_race.svh"
`include "brg_top_tests_eject.svh"
`include "brg_top_tests_classvc.svh"
`include "brg_top_tests_repair.svh"
`include "brg_top_tests_dispatch.svh"
`include "brg_top_tests_link.svh"
`include "brg_top_tests_room.svh"
`include "brg_top_tests_drain.svh"
endclass
