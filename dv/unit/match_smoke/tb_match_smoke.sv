// helper arguments are 64-bit so that a negative value can mean "not checked"
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
module tb_match_smoke;
  import brg_pkg::*;

  localparam int NP = NUM_PORTS;
  localparam int LATENCY_SHORT = 9;
  localparam int LATENCY_LONG = 29;
  localparam int RATE_CYCLES = 4;
  localparam int RESET_CYCLES = 10;
  localparam int INIT_LIMIT = 5000;

  // clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic run = 1'b0;
  longint unsigned cycle = 0;
  // +trace prints every operation taken, every result and every event
  bit trace = $test$plusargs("trace");
  cfg_t cfg = '0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // dut
  logic init_done;
  logic [NP-1:0] mreq_valid = '0;
  mreq_t [NP-1:0] mreq;
  logic [NP-1:0] mreq_ready;
  logic cmd_valid = 1'b0;
  logic cmd_ready;
  rcmd_t cmd_data;
  logic mres_valid;
  mres_t mres;
  logic [NUM_STREAMS-1:0] mdlv_valid = '0;
  mdlv_t [NUM_STREAMS-1:0] mdlv;
  logic flow_valid;
  logic [FLOW_W-1:0] flow_flow;
  logic flow_repin;
  logic evt_valid;
  evt_t evt;
  logic evt_ready = 1'b1;
  logic [13:0] posted_free;
  logic [13:0] unexp_free;
  logic ctx_cnt_valid;
  ctx_cnt_t ctx_cnt;
  logic ctx_peek_valid = 1'b0;
  logic [CTX_IDX_W-1:0] ctx_peek_ctx = '0;
  logic ctx_peek_done;
  ctx_peek_t ctx_peek;

  brg_match u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_run              (run),
      .i_cfg              (cfg),
      .o_init_done        (init_done),
      .i_mreq_valid       (mreq_valid),
      .i_mreq             (mreq),
      .o_mreq_ready       (mreq_ready),
      .i_cmd_tvalid       (cmd_valid),
      .o_cmd_tready       (cmd_ready),
      .i_cmd_tdata        (cmd_data),
      .o_mres_valid       (mres_valid),
      .o_mres             (mres),
      .i_mdlv_valid       (mdlv_valid),
      .i_mdlv             (mdlv),
      .o_flow_resume_valid(flow_valid),
      .o_flow_resume_flow (flow_flow),
      .o_flow_resume_repin(flow_repin),
      .o_evt_valid        (evt_valid),
      .o_evt              (evt),
      .i_evt_ready        (evt_ready),
      .o_posted_free      (posted_free),
      .o_unexp_free       (unexp_free),
      .o_ctx_cnt_valid    (ctx_cnt_valid),
      .o_ctx_cnt          (ctx_cnt),
      .i_ctx_peek_valid   (ctx_peek_valid),
      .i_ctx_peek_ctx     (ctx_peek_ctx),
      .o_ctx_peek_done    (ctx_peek_done),
      .o_ctx_peek         (ctx_peek)
  );

  // bookkeeping
  typedef struct {
    int unsigned port;
    logic [TICKET_W-1:0] ticket;
    logic [CTX_W-1:0] ctx;
    logic [RANK_W-1:0] rank;
    logic [TAG_W-1:0] tag;
    longint present;
    longint taken;
    longint done;
    bit has_result;
    match_status_e status;
    logic [HANDLE_W-1:0] handle;
  } req_t;

  req_t reqs[$];
  int port_q[NP][$];
  rcmd_t cmd_q[$];
  int outstanding[NP][int];
  logic [TICKET_W-1:0] next_ticket[NP];
  evt_t events[$];
  int errors = 0;
  int results = 0;
  int flows = 0;
  logic [FLOW_W-1:0] last_flow;
  logic last_repin;
  longint take_cycles[$];
  typedef struct {
    bit is_cmd;
    int id;
    rcmd_t cmd;
  } take_t;
  take_t take_log[$];
  int aborts = 0;
  bit random_evt_stall = 1'b0;
  bit random_dlv_gap = 1'b0;
  bit hold_dlv = 1'b0;
  bit early_run = 1'b0;
  string test_name;
  int unsigned seed;

  task automatic fail(input string why);
    $display("FAIL %s (cycle %0d)", why, cycle);
    errors++;
  endtask

  // match request drivers
  always @(posedge clk) begin
    for (int p = 0; p < NP; p++) begin
      if (rst_n && mreq_valid[p] && mreq_ready[p]) begin
        if (trace)
          $display(
              "trace %0d take msg %0d ctx %0d rank %0d tag %h",
              cycle,
              outstanding[p][int'(mreq[p].ticket)],
              mreq[p].ctx,
              mreq[p].rank,
              mreq[p].tag
          );
        reqs[outstanding[p][int'(mreq[p].ticket)]].taken = cycle;
        take_cycles.push_back(cycle);
        take_log.push_back('{is_cmd: 1'b0, id: outstanding[p][int'(mreq[p].ticket)], cmd: '0});
      end
      if (!rst_n) begin
        mreq_valid[p] <= 1'b0;
      end else if (!(mreq_valid[p] && !mreq_ready[p])) begin
        if (port_q[p].size() != 0 && run) begin
          int id;
          id = port_q[p].pop_front();
          reqs[id].present = cycle + 1;
          mreq[p] <= '{
              ctx: reqs[id].ctx,
              rank: reqs[id].rank,
              tag: reqs[id].tag,
              port: PORT_W'(p),
              ticket: reqs[id].ticket
          };
          mreq_valid[p] <= 1'b1;
        end else begin
          mreq_valid[p] <= 1'b0;
        end
      end
    end
  end

  // command driver
  always @(posedge clk) begin
    if (rst_n && cmd_valid && cmd_ready) begin
      if (trace)
        $display(
            "trace %0d take cmd op %0d ctx %0d rank %0d tag %h any_src %0d any_tag %0d cookie %h",
            cycle,
            cmd_data.op,
            cmd_data.ctx,
            cmd_data.rank,
            cmd_data.tag,
            cmd_data.any_src,
            cmd_data.any_tag,
            cmd_data.cookie
        );
      take_cycles.push_back(cycle);
      take_log.push_back('{is_cmd: 1'b1, id: -1, cmd: cmd_data});
    end
    if (!rst_n) begin
      cmd_valid <= 1'b0;
    end else if (!(cmd_valid && !cmd_ready)) begin
      if (cmd_q.size() != 0 && run) begin
        cmd_data  <= cmd_q.pop_front();
        cmd_valid <= 1'b1;
      end else begin
        cmd_valid <= 1'b0;
      end
    end
  end

  // results, and their deliveries a little later
  mdlv_t dlv_q[$];

  always @(posedge clk) begin
    if (rst_n && mres_valid) begin
      if (!outstanding[mres.port].exists(int'(mres.ticket))) begin
        fail($sformatf(
             "result for port %0d ticket %0d that was not asked for", mres.port, mres.ticket));
      end else begin
        int id;
        id = outstanding[mres.port][int'(mres.ticket)];
        outstanding[mres.port].delete(int'(mres.ticket));
        if (trace)
          $display(
              "trace %0d result msg %0d status %0d handle %h", cycle, id, mres.status, mres.handle
          );
        reqs[id].has_result = 1'b1;
        reqs[id].status = mres.status;
        reqs[id].handle = mres.handle;
        reqs[id].done = cycle;
        results++;
        dlv_q.push_back('{ctx: reqs[id].ctx, status: mres.status});
      end
    end
    mdlv_valid <= '0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (dlv_q.size() != 0 && !hold_dlv && (!random_dlv_gap || ($urandom % 3 == 0))) begin
        mdlv[s] <= dlv_q.pop_front();
        mdlv_valid[s] <= 1'b1;
      end
    end
  end

  // events and flow resumes
  always @(posedge clk) begin
    if (rst_n && evt_valid && evt_ready) begin
      if (trace) begin
        evt_ctx_t body;
        evt_handoff_t handoff;
        body = evt_ctx_t'(evt.body);
        handoff = evt_handoff_t'(evt.body);
        $display("trace %0d event %0d ctx %0d cookie %h stamp %h reason %0d", cycle, evt.kind,
                 body.ctx, body.cookie, body.stamp, handoff.reason);
      end
      events.push_back(evt);
    end
    if (random_evt_stall) begin
      evt_ready <= ($urandom % 4) != 0;
    end else begin
      evt_ready <= 1'b1;
    end
    if (rst_n && flow_valid) begin
      flows++;
      last_flow  <= flow_flow;
      last_repin <= flow_repin;
    end
  end

  // decision slots that issued nothing while a head waited, counted only to explain a rate
  int idle_slots = 0;

  always @(posedge clk) begin
    if (rst_n && u_dut.u_mctl.at_write && u_dut.u_mctl.run_ok && !u_dut.u_mctl.issue_fire &&
        (mreq_valid != '0 || cmd_valid) && take_cycles.size() != 0) begin
      idle_slots++;
    end
  end

  // aborts of a younger operation by a late lock, counted only to confirm coverage
  always @(posedge clk) begin
    if (rst_n && u_dut.u_mctl.abort) begin
      aborts++;
    end
  end

  // stimulus helpers
  function automatic int msg(input int port, input int ctx, input int rank, input longint tag);
    req_t r;
    int   id;
    r.present = 0;
    r.taken = 0;
    r.done = 0;
    r.has_result = 1'b0;
    r.status = MST_NONE;
    r.handle = '0;
    r.port = port;
    r.ticket = next_ticket[port];
    r.ctx = CTX_W'(ctx);
    r.rank = RANK_W'(rank);
    r.tag = TAG_W'(tag);
    next_ticket[port] = next_ticket[port] + 1'b1;
    id = reqs.size();
    reqs.push_back(r);
    if (outstanding[port].exists(int'(r.ticket))) begin
      $display("FAIL testbench reused ticket %0d on port %0d", r.ticket, port);
      errors++;
    end
    outstanding[port][int'(r.ticket)] = id;
    port_q[port].push_back(id);
    return id;
  endfunction

  function automatic void command(input rcmd_op_e op, input int ctx, input int rank,
                                  input longint tag, input longint cookie, input bit any_src = 1'b0,
                                  input bit any_tag = 1'b0, input bit repin = 1'b0);
    rcmd_t c;
    c = '0;
    c.op = op;
    c.ctx = CTX_W'(ctx);
    c.rank = RANK_W'(rank);
    c.tag = TAG_W'(tag);
    c.cookie = POST_COOKIE_W'(cookie);
    c.any_src = any_src;
    c.any_tag = any_tag;
    c.repin = repin;
    cmd_q.push_back(c);
  endfunction

  function automatic void post(input int ctx, input int rank, input longint tag,
                               input longint cookie);
    command(RCMD_POST, ctx, rank, tag, cookie);
  endfunction

  function automatic void enable(input int ctx, input longint first_seq);
    command(RCMD_CTX_ENABLE, ctx, 0, 0, first_seq);
  endfunction

  function automatic bit busy();
    bit b;
    b = (cmd_q.size() != 0) || cmd_valid || (mreq_valid != '0) || (dlv_q.size() != 0);
    for (int p = 0; p < NP; p++) begin
      b = b || (port_q[p].size() != 0) || (outstanding[p].num() != 0);
    end
    return b;
  endfunction

  // every queued operation is taken and finished, then the pipeline drains
  task automatic settle(input int extra = 40);
    int guard;
    guard = 0;
    while (busy() && guard < 200000) begin
      @(posedge clk);
      guard++;
    end
    if (guard >= 200000) begin
      fail("operations did not finish");
    end
    repeat (extra) @(posedge clk);
  endtask

  task automatic check_result(input int id, input match_status_e status,
                              input logic [HANDLE_W-1:0] handle, input bit check_handle = 1'b1);
    if (!reqs[id].has_result) begin
      fail($sformatf("request %0d (ctx %0d) has no result", id, reqs[id].ctx));
    end else if (reqs[id].status != status) begin
      fail($sformatf(
           "request %0d (ctx %0d rank %0d tag %0h): status %s, expected %s",
           id,
           reqs[id].ctx,
           reqs[id].rank,
           reqs[id].tag,
           reqs[id].status.name(),
           status.name()
           ));
    end else if (check_handle && reqs[id].handle != handle) begin
      fail($sformatf("request %0d: handle %0h, expected %0h", id, reqs[id].handle, handle));
    end
  endtask

  function automatic evt_ctx_t ctx_body(input evt_t e);
    return evt_ctx_t'(e.body);
  endfunction

  task automatic check_event(input evt_type_e kind, input int ctx, input longint cookie = -1,
                             input longint stamp = -1);
    evt_t e;
    evt_ctx_t b;
    if (events.size() == 0) begin
      fail($sformatf("no event, expected %s for ctx %0d", kind.name(), ctx));
      return;
    end
    e = events.pop_front();
    b = ctx_body(e);
    if (e.kind != kind || b.ctx != CTX_W'(ctx)) begin
      fail($sformatf("event %s ctx %0d, expected %s ctx %0d", e.kind.name(), b.ctx, kind.name(), ctx
           ));
    end else if (cookie >= 0 && b.cookie != POST_COOKIE_W'(cookie)) begin
      fail($sformatf("%s event cookie %0h, expected %0h", kind.name(), b.cookie, cookie));
    end else if (stamp >= 0 && b.stamp != HANDLE_W'(stamp)) begin
      fail($sformatf("%s event stamp %0h, expected %0h", kind.name(), b.stamp, stamp));
    end
  endtask

  task automatic check_handoff(input int ctx, input handoff_reason_e reason);
    evt_t e;
    evt_handoff_t b;
    if (events.size() == 0) begin
      fail($sformatf("no event, expected HANDOFF for ctx %0d", ctx));
      return;
    end
    e = events.pop_front();
    b = evt_handoff_t'(e.body);
    if (e.kind != EVT_HANDOFF || b.ctx != CTX_W'(ctx) || b.reason != reason) begin
      fail($sformatf(
           "event %s ctx %0d reason %0d, expected HANDOFF ctx %0d reason %0d",
           e.kind.name(),
           b.ctx,
           b.reason,
           ctx,
           reason
           ));
    end
  endtask

  task automatic check_error(input err_code_e code, input int ctx);
    evt_t e;
    evt_error_t b;
    if (events.size() == 0) begin
      fail($sformatf("no event, expected ERROR %s", code.name()));
      return;
    end
    e = events.pop_front();
    b = evt_error_t'(e.body);
    if (e.kind != EVT_ERROR || b.code != code || b.source != 4'd15 || b.detail[15:0] != 16'(ctx))
    begin
      fail($sformatf(
           "event %s code %0d source %0d detail %0h, expected ERROR %s ctx %0d",
           e.kind.name(),
           b.code,
           b.source,
           b.detail,
           code.name(),
           ctx
           ));
    end
  endtask

  task automatic check_no_event();
    if (events.size() != 0) begin
      fail($sformatf(
           "%0d unexpected events, first %s (%h)", events.size(), events[0].kind.name(), events[0]
           ));
      events.delete();
    end
  endtask

  task automatic check_free(input int posted, input int unexp);
    if (int'(posted_free) != posted || int'(unexp_free) != unexp) begin
      fail($sformatf(
           "free entries posted %0d unexpected %0d, expected %0d and %0d",
           posted_free,
           unexp_free,
           posted,
           unexp
           ));
    end
  endtask

  // tags that fold to one bin for a fixed context and rank: the 11-bit slices cancel
  function automatic longint alias_tag(input int k, input longint base = 0);
    return base ^ ((longint'(k) << 11) | longint'(k));
  endfunction

  // reset and init sweep
  task automatic do_reset();
    rst_n = 1'b0;
    run   = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    run   <= early_run;
    begin
      int n;
      n = 0;
      while (!init_done && n < INIT_LIMIT) begin
        @(posedge clk);
        n++;
        if (cmd_ready || mreq_ready != '0 || mres_valid || evt_valid || flow_valid) begin
          fail("engine active during the init sweep");
        end
      end
      if (!init_done) begin
        fail($sformatf("init sweep not done in %0d cycles", INIT_LIMIT));
      end else begin
        $display("init sweep done in %0d cycles", n);
      end
    end
    run <= 1'b1;
    @(posedge clk);
  endtask

  `include "tb_match_smoke_tests.svh"

  initial begin
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "smoke";
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    for (int p = 0; p < NP; p++) begin
      next_ticket[p] = '0;
    end
    do_reset();
    case (test_name)
      "smoke": test_smoke();
      "latency": test_latency();
      "rate": test_rate();
      "late_lock": test_late_lock();
      "handoff": test_handoff();
      "commands": test_commands();
      "stress": test_stress();
      "reset": test_reset();
      "fill": test_fill();
      "purge": test_purge();
      "purge_race": test_purge_race();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("FAIL %0d errors", errors);
    end
    $finish;
  end

  initial begin
    #50ms;
    $display("FAIL time-out");
    $finish;
  end

endmodule
