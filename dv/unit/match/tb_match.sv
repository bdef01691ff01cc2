module tb_match;
  import brg_pkg::cfg_t;

  localparam int PORTS = 4;
  localparam int STREAMS = 2;
  localparam int MREQ_W = 82;
  localparam int MRES_W = 45;
  localparam int MDLV_W = 19;
  localparam int STALL_LIMIT = 5000;
  localparam int MAX_ERRORS = 10;

  typedef match_model::result_t result_t;
  typedef match_model::event_t event_t;

  typedef struct {
    bit [15:0] ctx;
    bit [23:0] rank;
    bit [31:0] tag;
  } msg_t;

  typedef struct {
    bit      valid;
    msg_t    msg;
    result_t want;
    longint  accepted;
  } flight_t;

  typedef struct {
    bit [15:0] ctx;
    bit [2:0]  status;
    longint    due;
  } delivery_t;

  // clock, reset and configuration
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic run = 1'b0;
  cfg_t cfg;

  always #5 clk = ~clk;

  // engine ports
  logic init_done;
  logic [PORTS-1:0] mreq_valid = '0;
  logic [PORTS*MREQ_W-1:0] mreq = '0;
  logic [PORTS-1:0] mreq_ready;
  logic cmd_valid = 1'b0;
  logic cmd_ready;
  logic [255:0] cmd_data = '0;
  logic mres_valid;
  logic [MRES_W-1:0] mres;
  logic [STREAMS-1:0] mdlv_valid = '0;
  logic [STREAMS*MDLV_W-1:0] mdlv = '0;
  logic flow_resume_valid;
  logic [11:0] flow_resume_flow;
  logic flow_resume_repin;
  logic evt_valid;
  logic [127:0] evt;
  logic evt_ready = 1'b1;
  logic [13:0] posted_free;
  logic [13:0] unexp_free;
  logic ctx_cnt_valid;
  logic [16:0] ctx_cnt;
  logic ctx_peek_valid = 1'b0;
  logic [7:0] ctx_peek_ctx = '0;
  logic ctx_peek_done;
  logic [33:0] ctx_peek;

  brg_match_harness u_dut (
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
      .o_flow_resume_valid(flow_resume_valid),
      .o_flow_resume_flow (flow_resume_flow),
      .o_flow_resume_repin(flow_resume_repin),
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

  // model and run state
  match_model model;
  string test_name;
  int unsigned seed;
  longint cycle;
  longint max_cycles;
  longint last_progress;
  int errors;

  // stimulus queues and what is presented
  msg_t port_queue[PORTS][$];
  bit [255:0] cmd_queue[$];
  msg_t port_cur[PORTS];
  bit [7:0] ticket_next[PORTS];
  flight_t flight[PORTS][256];
  int in_flight;
  int ctx_active[int];
  int ctx_port[int];
  int ctx_order[int][$];

  // stimulus knobs
  bit hold_deliveries;
  int gap_pct;
  int evt_ready_pct;
  int deliver_delay;
  bit offers_on;
  bit early_commands;
  bit check_done;

  // deliveries
  delivery_t deliveries[STREAMS][$];

  // expected events
  event_t expect_ctx[int][$];
  event_t expect_done[$];
  event_t expect_error[$];

  // counts and measurements
  int n_results;
  int n_status[8];
  int n_events;
  int n_kind[16];
  int n_stamps;
  int n_free_checks;
  int n_flow;
  bit measure;
  int latencies[$];
  longint first_accept;
  longint first_result;
  longint result_cycles[$];
  longint match_cycles[$];
  int n_handoff_reason[16];
  longint last_result;

  // per-context counter increments, seen and worked out from the checked outputs
  localparam int NUM_CNT = 9;
  localparam int CNT_POST = 0;
  localparam int CNT_MSG = 1;
  localparam int CNT_MSG_MATCH = 2;
  localparam int CNT_POST_MATCH = 3;
  localparam int CNT_UNEXP = 4;
  localparam int CNT_HANDOFF = 6;
  localparam int CNT_CANCEL = 7;
  localparam int CNT_REJECT = 8;
  int cnt_seen[int][NUM_CNT];
  int cnt_want[int][NUM_CNT];
  int n_cnt_sets;

  // context reads, command waits and purge locks met by queue heads
  int n_reads;
  int read_worst;
  bit measure_cmd;
  int cmd_wait;
  int cmd_waits[$];
  longint disable_cycle[int];
  longint done_cycle[int];
  int n_head_blocked;
  int n_cmd_beside_lock;
  int n_purge_block;

  function automatic void fail(string reason);
    errors++;
    $display("FAIL %s (cycle %0d)", reason, cycle);
    if (errors >= MAX_ERRORS) $fatal(1, "FAIL too many errors");
  endfunction

  // model events into the expected lists
  function automatic void collect();
    event_t e;
    while (model.events.size() > 0) begin
      e = model.events.pop_front();
      if (e.kind == match_model::EV_ERROR) expect_error.push_back(e);
      else if (e.kind == match_model::EV_HANDOFF_DONE || e.kind == match_model::EV_DISABLE_DONE)
        expect_done.push_back(e);
      else expect_ctx[int'(e.ctx)].push_back(e);
    end
  endfunction

  function automatic int expected_left();
    int n;
    n = expect_error.size() + model.flow_resumes.size();
    if (check_done) n += expect_done.size();
    foreach (expect_ctx[c]) n += expect_ctx[c].size();
    return n;
  endfunction

  function automatic bit [15:0] cmd_ctx(bit [255:0] data);
    return data[106:91];
  endfunction

  // handshakes

  function automatic void take_requests();
    bit [7:0] ticket;
    for (int p = 0; p < PORTS; p++) begin
      if (mreq_valid[p] && mreq_ready[p]) begin
        ticket = mreq[p*MREQ_W+:8];
        flight[p][ticket].valid = 1'b1;
        flight[p][ticket].msg = port_cur[p];
        flight[p][ticket].want =
            model.message(int'(port_cur[p].ctx), port_cur[p].rank, port_cur[p].tag);
        flight[p][ticket].accepted = cycle;
        count_want(int'(port_cur[p].ctx), CNT_MSG);
        ctx_order[int'(port_cur[p].ctx)].push_back(p * 256 + int'(ticket));
        in_flight++;
        if (first_accept < 0) first_accept = cycle;
        last_progress = cycle;
        collect();
      end
    end
    if (cmd_valid && cmd_ready) begin
      if (cmd_data[2:0] == match_model::OP_POST) count_want(int'(cmd_ctx(cmd_data)), CNT_POST);
      if (cmd_data[2:0] == match_model::OP_CANCEL) count_want(int'(cmd_ctx(cmd_data)), CNT_CANCEL);
      if (cmd_data[2:0] == match_model::OP_CTX_DISABLE)
        disable_cycle[int'(cmd_ctx(cmd_data))] = cycle;
      model.command(cmd_data);
      last_progress = cycle;
      collect();
    end
  endfunction

  function automatic void take_result();
    bit [1:0] port;
    bit [7:0] ticket;
    bit [2:0] status;
    bit [31:0] handle;
    int ctx;
    string why;
    delivery_t d;
    if (!mres_valid) return;
    {port, ticket, status, handle} = mres;
    last_progress = cycle;
    if (!flight[port][ticket].valid) begin
      fail($sformatf("result for port %0d ticket %0d, which is not in flight", port, ticket));
      return;
    end
    ctx = int'(flight[port][ticket].msg.ctx);
    if (ctx_order[ctx][0] != int'(port) * 256 + int'(ticket))
      fail($sformatf(
           "context %0d: result for port %0d ticket %0d overtakes port %0d ticket %0d",
           ctx,
           port,
           ticket,
           ctx_order[ctx][0] / 256,
           ctx_order[ctx][0] % 256
           ));
    foreach (ctx_order[ctx][i]) begin
      if (ctx_order[ctx][i] == int'(port) * 256 + int'(ticket)) begin
        ctx_order[ctx].delete(i);
        break;
      end
    end
    if (status != flight[port][ticket].want.status) begin
      fail($sformatf(
           "message ctx %0d rank 0x%06x tag 0x%08x: status %0d, expected %0d (handle 0x%08x)",
           ctx,
           flight[port][ticket].msg.rank,
           flight[port][ticket].msg.tag,
           status,
           flight[port][ticket].want.status,
           handle
           ));
    end else if (status == match_model::ST_UNEXPECTED) begin
      why = model.check_stamp(flight[port][ticket].want.handle, handle);
      if (why != "") fail(why);
      n_stamps++;
    end else if (handle != flight[port][ticket].want.handle) begin
      fail($sformatf(
           "message ctx %0d rank 0x%06x tag 0x%08x: handle 0x%08x, expected 0x%08x",
           ctx,
           flight[port][ticket].msg.rank,
           flight[port][ticket].msg.tag,
           handle,
           flight[port][ticket].want.handle
           ));
    end
    n_results++;
    n_status[status]++;
    if (status == match_model::ST_MATCHED) count_want(ctx, CNT_MSG_MATCH);
    if (status == match_model::ST_UNEXPECTED) count_want(ctx, CNT_UNEXP);
    if (measure) latencies.push_back(int'(cycle - flight[port][ticket].accepted));
    if (first_result < 0) first_result = cycle;
    last_result = cycle;
    result_cycles.push_back(cycle);

    // reported delivered later, on either stream
    d.ctx = 16'(ctx);
    d.status = status;
    d.due = cycle + 1 + longint'($urandom_range(deliver_delay));
    deliveries[$urandom_range(STREAMS-1)].push_back(d);
    flight[port][ticket].valid = 1'b0;
    in_flight--;
    ctx_active[ctx]--;
  endfunction

  function automatic void take_event();
    bit [3:0] kind;
    bit [15:0] ctx;
    event_t e;
    string why;
    bit found;
    if (!(evt_valid && evt_ready)) return;
    last_progress = cycle;
    kind = evt[127:124];
    ctx = evt[15:0];
    if (kind == match_model::EV_HANDOFF)
      $display(
          "note: HANDOFF of context %0d, reason %0d, free posted %0d unexpected %0d (model %0d and %0d)",
          ctx,
          evt[19:16],
          posted_free,
          unexp_free,
          model.posted_free(),
          model.unexp_free()
      );
    n_events++;
    n_kind[kind]++;

    // body bits that the event table does not name are zero
    begin
      bit [123:0] unnamed;
      unnamed = '0;
      case (kind)
        match_model::EV_MATCH: unnamed = ~124'h0 << 80;
        match_model::EV_HANDOFF: unnamed = ~124'h0 << 20;
        match_model::EV_HANDOFF_DONE, match_model::EV_DISABLE_DONE, match_model::EV_RESUME_DONE:
        unnamed = ~124'h0 << 16;
        match_model::EV_POST_REJECTED, match_model::EV_CANCEL_DONE, match_model::EV_CANCEL_MISS:
        unnamed = ~124'h0 << 48;
        default: ;
      endcase
      if ((evt[123:0] & unnamed) != '0)
        fail($sformatf("event type %0d for context %0d with unnamed body bits set: 0x%032x", kind,
                       ctx, evt));
    end
    if (kind == match_model::EV_MATCH) begin
      count_want(int'(ctx), CNT_POST_MATCH);
      match_cycles.push_back(cycle);
    end
    if (kind == match_model::EV_HANDOFF) n_handoff_reason[evt[19:16]]++;
    if (kind == match_model::EV_HANDOFF) count_want(int'(ctx), CNT_HANDOFF);
    if (kind == match_model::EV_POST_REJECTED) count_want(int'(ctx), CNT_REJECT);
    if (kind == match_model::EV_ERROR && evt[7:0] == match_model::ERR_CTX_STATE)
      count_want(int'(evt[43:28]), CNT_REJECT);
    if (kind == match_model::EV_DISABLE_DONE) done_cycle[int'(ctx)] = cycle;
    if (kind == match_model::EV_ERROR) begin
      if (expect_error.size() == 0) begin
        fail($sformatf("unexpected ERROR event 0x%032x", evt));
        return;
      end
      e = expect_error.pop_front();
      if (evt[7:0] != e.code || evt[11:8] != e.source || evt[43:28] != e.ctx || evt[46:44] != e.op)
        fail($sformatf(
             "ERROR event code %0d source %0d context %0d op %0d, expected %0d, %0d, %0d and %0d",
             evt[7:0],
             evt[11:8],
             evt[43:28],
             evt[46:44],
             e.code,
             e.source,
             e.ctx,
             e.op
             ));
      return;
    end

    // done events wait on deliveries, so only their presence is ordered
    if (kind == match_model::EV_HANDOFF_DONE || kind == match_model::EV_DISABLE_DONE) begin
      found = 1'b0;
      foreach (expect_done[i]) begin
        if (expect_done[i].kind == kind && expect_done[i].ctx == ctx) begin
          expect_done.delete(i);
          found = 1'b1;
          break;
        end
      end
      if (!found && (check_done || model.state_of(int'(ctx)) == match_model::CTX_ON))
        fail($sformatf("event type %0d for context %0d, not expected yet", kind, ctx));
      return;
    end

    if (!expect_ctx.exists(int'(ctx)) || expect_ctx[int'(ctx)].size() == 0) begin
      fail($sformatf("unexpected event type %0d for context %0d: 0x%032x", kind, ctx, evt));
      return;
    end
    e = expect_ctx[int'(ctx)].pop_front();
    if (e.kind != kind) begin
      fail($sformatf(
           "context %0d: event type %0d, expected type %0d (cookie 0x%08x)",
           ctx,
           kind,
           e.kind,
           e.cookie
           ));
      return;
    end
    case (kind)
      match_model::EV_MATCH: begin
        if (evt[47:16] != e.cookie)
          fail($sformatf(
               "context %0d: MATCH cookie 0x%08x, expected 0x%08x", ctx, evt[47:16], e.cookie));
        why = model.check_stamp(e.stamp, evt[79:48]);
        if (why != "") fail(why);
        n_stamps++;
      end
      match_model::EV_HANDOFF: begin
        if (evt[19:16] != e.reason)
          fail($sformatf("context %0d: HANDOFF reason %0d, expected %0d", ctx, evt[19:16], e.reason
               ));
      end
      match_model::EV_POST_REJECTED, match_model::EV_CANCEL_DONE, match_model::EV_CANCEL_MISS: begin
        if (evt[47:16] != e.cookie)
          fail($sformatf(
               "context %0d: event type %0d cookie 0x%08x, expected 0x%08x",
               ctx,
               kind,
               evt[47:16],
               e.cookie
               ));
      end
      default: ;
    endcase
  endfunction

  function automatic void take_flow_resume();
    match_model::flow_resume_t f;
    if (!flow_resume_valid) return;
    last_progress = cycle;
    if (model.flow_resumes.size() == 0) begin
      fail($sformatf("unexpected flow resume of flow 0x%03x", flow_resume_flow));
      return;
    end
    f = model.flow_resumes.pop_front();
    if (flow_resume_flow != f.flow || flow_resume_repin != f.repin)
      fail($sformatf(
           "flow resume 0x%03x repin %0d, expected 0x%03x repin %0d",
           flow_resume_flow,
           flow_resume_repin,
           f.flow,
           f.repin
           ));
    n_flow++;
  endfunction

  // deliveries reported back
  function automatic void drive_deliveries();
    for (int s = 0; s < STREAMS; s++) begin
      if (!hold_deliveries && deliveries[s].size() > 0 && deliveries[s][0].due <= cycle) begin
        mdlv_valid[s] <= 1'b1;
        mdlv[s*MDLV_W+:MDLV_W] <= {deliveries[s][0].ctx, deliveries[s][0].status};
        model.delivered(int'(deliveries[s][0].ctx));
        void'(deliveries[s].pop_front());
        collect();
      end else begin
        mdlv_valid[s] <= 1'b0;
      end
    end
  endfunction

  // Offers keep every message of a context that is in flight on one port and
  // never present a command and a message of one context together, so that
  // the order of one context is the order of its handshakes.
  function automatic void drive_offers();
    bit [PORTS-1:0] valid_next;
    bit cmd_next;
    bit [255:0] cmd_next_data;
    bit [7:0] ticket;
    msg_t m;
    int c;
    valid_next = mreq_valid & ~mreq_ready;
    cmd_next = cmd_valid && !cmd_ready;
    cmd_next_data = cmd_data;

    if (!cmd_next && offers_on && cmd_queue.size() > 0 && $urandom_range(99) >= gap_pct) begin
      cmd_next = 1'b1;
      for (int p = 0; p < PORTS; p++)
      if (valid_next[p] && port_cur[p].ctx == cmd_ctx(cmd_queue[0])) cmd_next = 1'b0;
      if (cmd_next) cmd_next_data = cmd_queue.pop_front();
    end
    cmd_valid <= cmd_next;
    cmd_data  <= cmd_next ? cmd_next_data : '0;

    for (int p = 0; p < PORTS; p++) begin
      if (!valid_next[p] && offers_on && init_done && port_queue[p].size() > 0 && $urandom_range(
              99
          ) >= gap_pct) begin
        m = port_queue[p][0];
        c = int'(m.ctx);
        ticket = ticket_next[p];
        if (!flight[p][ticket].valid && !(cmd_next && cmd_ctx(
                cmd_next_data
            ) == m.ctx) && (!ctx_active.exists(
                c
            ) || ctx_active[c] == 0 || ctx_port[c] == p)) begin
          void'(port_queue[p].pop_front());
          port_cur[p] = m;
          if (!ctx_active.exists(c)) ctx_active[c] = 0;
          ctx_active[c]++;
          ctx_port[c] = p;
          mreq[p*MREQ_W+:MREQ_W] <= {m.ctx, m.rank, m.tag, 2'(p), ticket};
          ticket_next[p] = ticket + 8'd1;
          valid_next[p]  = 1'b1;
        end
      end
    end
    mreq_valid <= valid_next;
  endfunction

  function automatic void clear_stimulus();
    for (int p = 0; p < PORTS; p++) begin
      port_queue[p].delete();
      ticket_next[p] = '0;
      for (int t = 0; t < 256; t++) flight[p][t].valid = 1'b0;
    end
    for (int s = 0; s < STREAMS; s++) deliveries[s].delete();
    cmd_queue.delete();
    in_flight = 0;
    ctx_active.delete();
    ctx_port.delete();
    ctx_order.delete();
    expect_ctx.delete();
    expect_done.delete();
    expect_error.delete();
  endfunction

  function automatic bit stimulus_left();
    bit busy;
    busy = cmd_queue.size() > 0 || cmd_valid || mreq_valid != '0;
    for (int p = 0; p < PORTS; p++) busy |= port_queue[p].size() > 0;
    return busy;
  endfunction

  function automatic void report_due();
    foreach (expect_ctx[c])
    foreach (expect_ctx[c][i])
    $display(
        "due: event type %0d for context %0d, cookie 0x%08x",
        expect_ctx[c][i].kind,
        c,
        expect_ctx[c][i].cookie
    );
    foreach (expect_done[i])
    $display("due: event type %0d for context %0d", expect_done[i].kind, expect_done[i].ctx);
    foreach (expect_error[i]) $display("due: ERROR code %0d", expect_error[i].code);
    for (int p = 0; p < PORTS; p++)
    for (int t = 0; t < 256; t++)
    if (flight[p][t].valid)
      $display("due: result for port %0d ticket %0d, context %0d", p, t, flight[p][t].msg.ctx);
  endfunction

  function automatic void count_want(int ctx, int bit_index);
    if (ctx >= match_model::NUM_CTX) return;
    cnt_want[ctx][bit_index]++;
  endfunction

  // counter lane, command waits and the purge header lock
  always @(posedge clk) begin
    if (!rst_n) begin
      cnt_seen.delete();
      cnt_want.delete();
      cmd_wait = 0;
    end else begin
      if (ctx_cnt_valid) begin
        n_cnt_sets++;
        for (int b = 0; b < NUM_CNT; b++) if (ctx_cnt[b]) cnt_seen[int'(ctx_cnt[16:9])][b]++;
      end
      if (cmd_valid) begin
        if (cmd_ready) begin
          if (measure_cmd) cmd_waits.push_back(cmd_wait);
          cmd_wait = 0;
        end else begin
          cmd_wait++;
        end
      end
      watch_purge_lock();
      if (u_dut.u_match.u_mctl.u_purge.block_r) n_purge_block++;
    end
  end

  // A message head of an active context that meets the bins of the header the
  // purge holds must not be taken.
  function automatic void watch_purge_lock();
    bit [10:0] key_bins[3];
    if (!u_dut.u_match.u_mctl.u_purge.hdr_locked_r) return;
    if (cmd_valid) n_cmd_beside_lock++;
    for (int p = 0; p < PORTS; p++) begin
      if (!mreq_valid[p] || model.state_of(int'(port_cur[p].ctx)) != match_model::CTX_ON) continue;
      key_bins[0] = match_model::bin_exact(port_cur[p].ctx, port_cur[p].rank, port_cur[p].tag);
      key_bins[1] = match_model::bin_any_src(port_cur[p].ctx, port_cur[p].tag);
      key_bins[2] = match_model::bin_any_tag(port_cur[p].ctx, port_cur[p].rank);
      for (int l = 0; l < 3; l++) begin
        if (key_bins[l] == 11'(u_dut.u_match.u_mctl.u_purge.hdr_bin_r[l])) begin
          n_head_blocked++;
          if (mreq_ready[p])
            fail($sformatf(
                 "port %0d message taken into bin 0x%03x held by the purge", p, key_bins[l]));
          break;
        end
      end
    end
  endfunction

  task automatic check_counters();
    int ctxs[int];
    foreach (cnt_seen[c]) ctxs[c] = 1;
    foreach (cnt_want[c]) ctxs[c] = 1;
    foreach (ctxs[c]) begin
      for (int b = 0; b < NUM_CNT; b++) begin
        int seen;
        int want;
        seen = cnt_seen.exists(c) ? cnt_seen[c][b] : 0;
        want = cnt_want.exists(c) ? cnt_want[c][b] : 0;
        if (seen != want)
          fail($sformatf(
               "context %0d counter bit %0d: %0d increments, expected %0d", c, b, seen, want));
      end
    end
  endtask

  // context read through the register window port
  task automatic ctx_read(bit [7:0] ctx, output bit [1:0] state, output bit [31:0] seq);
    int waited;
    ctx_peek_valid = 1'b1;
    ctx_peek_ctx   = ctx;
    @(negedge clk);
    ctx_peek_valid = 1'b0;
    waited = 1;
    while (!ctx_peek_done && waited < 16) begin
      @(negedge clk);
      waited++;
    end
    if (!ctx_peek_done) fail($sformatf("context read of %0d not answered", ctx));
    else if (waited > 8)
      fail($sformatf("context read of %0d answered after %0d cycles", ctx, waited));
    if (waited > read_worst) read_worst = waited;
    state = ctx_peek[33:32];
    seq   = ctx_peek[31:0];
    n_reads++;
  endtask

  // cycle monitor
  always @(posedge clk) begin
    cycle++;
    if (cycle > max_cycles) $fatal(1, "FAIL watchdog: %0d cycles", max_cycles);
    if (!rst_n) begin
      mreq_valid <= '0;
      cmd_valid  <= 1'b0;
      mdlv_valid <= '0;
      last_progress = cycle;
    end else begin
      if (!init_done) begin
        if (cmd_ready) fail("receive command accepted before the init sweep ended");
        if (evt_valid) fail("event raised before the init sweep ended");
        if (mres_valid) fail("result before the init sweep ended");
      end
      take_requests();
      take_result();
      take_event();
      take_flow_resume();
      drive_deliveries();
      if (init_done || early_commands) drive_offers();
      evt_ready <= $urandom_range(99) < evt_ready_pct;
      if ((in_flight > 0 || stimulus_left() || expected_left() > 0) &&
          cycle - last_progress > longint'(STALL_LIMIT)) begin
        report_due();
        $fatal(1, "FAIL stalled for %0d cycles: %0d in flight, %0d commands queued, %0d events due",
               STALL_LIMIT, in_flight, cmd_queue.size(), expected_left());
      end
    end
  end

  // test helpers, run on the falling edge

  task automatic send(int port, bit [15:0] ctx, bit [23:0] rank, bit [31:0] tag);
    msg_t m;
    m.ctx  = ctx;
    m.rank = rank;
    m.tag  = tag;
    port_queue[port].push_back(m);
  endtask

  task automatic command(bit [255:0] data);
    cmd_queue.push_back(data);
  endtask

  task automatic enable(bit [15:0] ctx, bit [31:0] seq);
    command(match_model::encode(match_model::OP_CTX_ENABLE, ctx, '0, '0, seq));
  endtask

  task automatic post(bit [15:0] ctx, bit [23:0] rank, bit [31:0] tag, bit [31:0] cookie,
                      bit any_src = 1'b0, bit any_tag = 1'b0);
    command(match_model::encode(match_model::OP_POST, ctx, rank, tag, cookie, any_src, any_tag));
  endtask

  task automatic wait_commands();
    while (cmd_queue.size() > 0 || cmd_valid) @(negedge clk);
    repeat (2) @(negedge clk);
  endtask

  task automatic wait_idle(int settle = 40);
    int quiet;
    quiet = 0;
    while (quiet < settle) begin
      @(negedge clk);
      if (stimulus_left() || in_flight > 0 || deliveries[0].size() > 0 ||
          deliveries[1].size() > 0 || expected_left() > 0)
        quiet = 0;
      else quiet++;
    end
  endtask

  task automatic wait_queued_below(int limit);
    int n;
    do begin
      @(negedge clk);
      n = cmd_queue.size();
      for (int p = 0; p < PORTS; p++) n += port_queue[p].size();
    end while (n >= limit);
  endtask

  task automatic check_free();
    int waited;
    waited = 0;
    while ((int'(posted_free) != model.posted_free() || int'(unexp_free) != model.unexp_free()) &&
           waited < 64) begin
      @(negedge clk);
      waited++;
    end
    if (int'(posted_free) != model.posted_free() || int'(unexp_free) != model.unexp_free())
      fail($sformatf(
           "free entries posted %0d unexpected %0d, expected %0d and %0d",
           posted_free,
           unexp_free,
           model.posted_free(),
           model.unexp_free()
           ));
    n_free_checks++;
  endtask

  function automatic void need(bit ok, string what);
    if (!ok) fail($sformatf("test did not exercise %s", what));
  endfunction

  task automatic finish_test();
    string why;
    wait_idle();
    check_free();
    why = model.check_stamps();
    if (why != "") fail(why);
    check_counters();
    need(n_results + n_events + n_flow > 0, "anything");
    $display("checked %0d results (matched %0d, unexpected %0d, handed off %0d, not matched %0d)",
             n_results, n_status[1], n_status[2], n_status[3], n_status[4]);
    $display(
        "checked %0d events (match %0d, handoff %0d, handoff done %0d, rejected %0d), %0d stamps, %0d flow resumes",
        n_events, n_kind[2], n_kind[3], n_kind[4], n_kind[7], n_stamps, n_flow);
    $display("checked %0d counter increment sets and %0d context reads", n_cnt_sets, n_reads);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "FAIL %0d errors", errors);
    end
  endtask

  // keys folding to a chosen bin, by the low tag bits of the first slice

  function automatic bit [31:0] tag_for_exact_bin(bit [15:0] ctx, bit [23:0] rank, bit [31:0] tag,
                                                  bit [10:0] bin);
    bit [31:0] t;
    t = {tag[31:11], 11'h0};
    t[10:0] = bin ^ match_model::bin_exact(ctx, rank, t);
    return t;
  endfunction

  function automatic bit [31:0] tag_for_any_src_bin(bit [15:0] ctx, bit [31:0] tag, bit [10:0] bin);
    bit [31:0] t;
    t = {tag[31:11], 11'h0};
    t[10:0] = bin ^ match_model::bin_any_src(ctx, t);
    return t;
  endfunction

  function automatic bit [23:0] rank_for_any_tag_bin(bit [15:0] ctx, bit [23:0] rank,
                                                     bit [10:0] bin);
    bit [23:0] r;
    r = {rank[23:11], 11'h0};
    r[10:0] = bin ^ match_model::bin_any_tag(ctx, r);
    return r;
  endfunction

  function automatic int max_of(int values[$]);
    int m;
    m = 0;
    foreach (values[i]) if (values[i] > m) m = values[i];
    return m;
  endfunction

  `include "tests_exact.svh"
  `include "tests_later.svh"
  `include "tests_masks.svh"

  initial begin
    model = new();
    cycle = 0;
    errors = 0;
    first_accept = -1;
    first_result = -1;
    max_cycles = 400000;
    gap_pct = 0;
    evt_ready_pct = 100;
    deliver_delay = 8;
    offers_on = 1'b0;
    early_commands = 1'b0;
    check_done = 1'b0;
    hold_deliveries = 1'b0;
    cfg = '0;
    cfg.evt_enable = 16'hffff;
    cfg.enable = 1'b1;
    clear_stimulus();
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke_exact";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    $display("test %s seed %0d", test_name, seed);

    rst_n = 1'b0;
    run   = 1'b1;
    repeat (8) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    while (!init_done) @(negedge clk);
    offers_on = 1'b1;
    @(negedge clk);
    run_test(test_name);
    finish_test();
  end

endmodule
