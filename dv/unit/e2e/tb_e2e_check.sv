// brg_e2e against a reference model of the tracking rules. Inputs change on
// the falling edge and handshakes are sampled just before the rising edge.
module tb_e2e_check;
  import brg_pkg::*;

  localparam int IDS = NUM_PKT_IDS;
  localparam int PORTS = NUM_PORTS;

  logic                       clk;
  logic                       rst_n;
  logic                       init_done;
  logic                       run;
  cfg_t                       cfg;

  logic                       id_valid;
  logic     [   PKT_ID_W-1:0] id;
  logic     [      GEN_W-1:0] id_gen;
  logic                       id_take;
  trk_rec_t                   id_rec;
  logic     [      PORTS-1:0] ack_valid;
  ack_t     [      PORTS-1:0] ack;
  logic     [      PORTS-1:0] ack_ready;
  logic     [NUM_STREAMS-1:0] dlv_valid;
  dlv_ack_t [NUM_STREAMS-1:0] dlv;
  logic     [NUM_STREAMS-1:0] dlv_ready;
  logic     [            1:0] ack_port_valid;
  logic     [1:0][PORT_W-1:0] ack_port;
  logic     [      PORTS-1:0] ackrec_valid;
  ack_rec_t [      PORTS-1:0] ackrec;
  logic     [      PORTS-1:0] ackrec_ready;
  logic                       dec_valid;
  logic     [     FLOW_W-1:0] dec_flow;
  logic     [    CLASS_W-1:0] dec_cls;
  logic                       dec_timeout;
  logic                       evt_valid;
  evt_t                       evt;
  logic                       evt_ready;
  logic     [     PKT_ID_W:0] ids_free;
  logic                       stale_ack;

  brg_e2e u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .o_init_done       (init_done),
      .i_run             (run),
      .i_cfg             (cfg),
      .o_id_valid        (id_valid),
      .o_id              (id),
      .o_id_gen          (id_gen),
      .i_id_take         (id_take),
      .i_id_rec          (id_rec),
      .i_ack_valid       (ack_valid),
      .i_ack             (ack),
      .o_ack_ready       (ack_ready),
      .i_dlv_valid       (dlv_valid),
      .i_dlv             (dlv),
      .o_dlv_ready       (dlv_ready),
      .i_ack_port_valid  (ack_port_valid),
      .i_ack_port        (ack_port),
      .o_ackrec_valid    (ackrec_valid),
      .o_ackrec          (ackrec),
      .i_ackrec_ready    (ackrec_ready),
      .o_flow_dec_valid  (dec_valid),
      .o_flow_dec_flow   (dec_flow),
      .o_flow_dec_cls    (dec_cls),
      .o_flow_dec_timeout(dec_timeout),
      .o_evt_valid       (evt_valid),
      .o_evt             (evt),
      .i_evt_ready       (evt_ready),
      .o_ids_free        (ids_free),
      .o_stale_ack       (stale_ack)
  );

  typedef struct {
    int id;
    int gen;
    int cookie;
    bit ordered;
    int flow;
    int cls;
    int dst;
    longint alloc_cycle;
  } live_t;

  typedef struct {
    longint due;
    int id;
    int gen;
  } sched_t;

  // model state
  live_t live[int];  // by ID, the newest allocation of each ID
  live_t inst[int];  // by cookie, every allocation not yet reported
  int retired;  // allocations whose ID was reused before their event came
  int last_gen[int];  // generation of the last allocation of an ID
  sched_t sched[$];  // acks to send, in due order
  ack_t ackq[PORTS][$];
  dlv_ack_t dlvq[NUM_STREAMS][$];
  ack_rec_t recs[$];
  int rec_ports[$];
  int exp_dec[int];  // expected decrements per flow
  int exp_dec_to[int];
  int got_dec[int];
  int got_dec_to[int];

  int errors;
  longint cycle;
  longint run_cycle;
  int allocs;
  int ack_frees;
  int timeouts;
  int ack_events;
  int stales;
  int exp_stales;
  int starved;
  int max_live;
  int next_port;
  int acks_sent;
  int near_races;
  longint ack_taken[int];
  longint quiet_first;
  bit log_ids;
  int alloc_log[$];  // IDs in the order they were taken
  int free_log[$];  // IDs in the order their ack events name them

  // knobs
  bit take_enable;
  int take_pct;
  int ack_delay_min;
  int ack_delay_max;
  int ack_wrong_gen_pct;
  int evt_ready_pct;
  int rec_ready_pct;
  int pairs_per_flit;
  int ord_pct;
  int ack_pct;
  longint quiet_start;
  longint first_valid;
  int ack_lanes;  // port choices offered: none, the first, or both
  int port_change;  // cycles between new port choices
  logic [1:0] port_prev_valid;
  logic [1:0][PORT_W-1:0] port_prev;
  bit rec_held[PORTS];
  ack_rec_t rec_prev[PORTS];
  ack_rec_t loaded[$];
  int dlv_idle_mode;  // bus while no delivery: 0 zero, 1 last value, 2 an earlier delivery

  // coalescing model: pairs delivered and not yet flushed, per source
  typedef struct {
    dlv_ack_t d;
    longint   cycle;
  } pend_t;
  localparam int COAL_SLOTS = 8;  // ACK_SLOTS of brg_e2e
  bit coal_check;
  pend_t pend[int][$];
  ack_rec_t coal_out[$];  // flushed records, in queue order
  dlv_ack_t recent[$];
  int coal_dlvs;
  int coal_acked;
  int cov_full;
  int cov_timer;
  int cov_slot;
  int cov_idle_hit7;  // timer flush while the idle bus names a seven-pair source
  int cov_eighth_at_timer;  // eighth pair in the cycle the timer expires
  int cov_victim7;  // slot flush of a seven-pair record
  int cov_dual;  // cycles with two deliveries taken
  int cov_dual_full;  // record filled by two pairs of one source
  int cov_dual_timer;  // timer flush in a cycle with two deliveries
  int cov_dual_slot;  // slot flush in a cycle with two deliveries
  int bad_cause;
  int bad_count;
  int bad_pair;
  int bad_zero;

  task automatic fail(string msg);
    errors++;
    if (errors < 30) $display("FAIL e2e cycle %0d: %s", cycle, msg);
  endtask

  // acks due this cycle are packed into flits and spread over the ports
  task automatic pack_acks();
    ack_t f;
    int   n;
    while (sched.size() > 0 && sched[0].due <= cycle) begin
      f = '0;
      n = 0;
      while (sched.size() > 0 && sched[0].due <= cycle && n < pairs_per_flit) begin
        f.pairs[n].pkt_id = PKT_ID_W'(sched[0].id);
        f.pairs[n].gen = GEN_W'(sched[0].gen);
        void'(sched.pop_front());
        n++;
      end
      f.count = 4'(n);
      ackq[next_port].push_back(f);
      next_port = (next_port + 1) % PORTS;
    end
  endtask

  task automatic schedule_ack(int ack_id, int ack_gen, longint due);
    sched_t s;
    int k;
    s.due = due;
    s.id = ack_id;
    s.gen = ack_gen;
    k = sched.size();
    while (k > 0 && sched[k-1].due > due) k--;
    sched.insert(k, s);
  endtask

  function automatic trk_rec_t make_rec();
    trk_rec_t r;
    r.flow = FLOW_W'($urandom_range(3) * 1000);
    r.ordered = $urandom_range(99) < ord_pct;
    // the class follows the allocation count, so the random sequence of every test is kept
    r.cls = CLASS_W'((allocs * 3) ^ (allocs >> 3));
    r.cookie = COOKIE_W'(allocs);
    r.dst_nid = NID_W'($urandom);
    return r;
  endfunction

  // an allocation is resolved by the event that reports its free
  task automatic resolve(int cookie, bit by_timeout);
    live_t l;
    l = inst[cookie];
    if (l.ordered) cls_resolved[l.cls]++;
    if (l.ordered) begin
      if (by_timeout) exp_dec_to[l.flow] = (exp_dec_to.exists(l.flow) ? exp_dec_to[l.flow] : 0) + 1;
      else exp_dec[l.flow] = (exp_dec.exists(l.flow) ? exp_dec[l.flow] : 0) + 1;
    end
    inst.delete(cookie);
    if (live.exists(l.id) && live[l.id].cookie == cookie) live.delete(l.id);
    else retired--;
  endtask

  task automatic on_event(evt_t e);
    evt_ack_t a;
    evt_timeout_t t;
    int c;
    live_t l;
    if (e.kind == EVT_ACK) begin
      a = evt_ack_t'(e.body);
      ack_events++;
      if (a.count == 0) fail($sformatf("ACK event with %0d cookies", a.count));
      for (int i = 0; i < int'(a.count); i++) begin
        c = int'(a.cookies[i]);
        if (!inst.exists(c)) begin
          fail($sformatf("ACK cookie %0d not outstanding", c));
        end else begin
          if (log_ids) free_log.push_back(inst[c].id);
          resolve(c, 1'b0);
          ack_frees++;
        end
      end
    end else if (e.kind == EVT_TIMEOUT) begin
      t = evt_timeout_t'(e.body);
      c = int'(t.cookie);
      if (!inst.exists(
              c
          ) || inst[c].id != int'(t.pkt_id) || inst[c].gen != int'(t.gen) ||
              inst[c].dst != int'(t.dst_nid)) begin
        fail($sformatf(
             "TIMEOUT for ID %0d gen %0d cookie %0d that is not outstanding", t.pkt_id, t.gen, c));
      end else begin
        l = inst[c];
        // older than the timeout, and found within a scan pass after it
        if (cycle - l.alloc_cycle <= longint'(cfg.timeout) * TIME_TICK_CYCLES)
          fail($sformatf("ID %0d timed out after %0d cycles", l.id, cycle - l.alloc_cycle));
        if (evt_ready_pct == 100 && cycle - l.alloc_cycle
            > (longint'(cfg.timeout) + 1) * TIME_TICK_CYCLES + longint'(IDS) + 64)
          fail($sformatf("ID %0d timed out late, after %0d cycles", l.id, cycle - l.alloc_cycle));
        // the ack of this packet reached the tracker next to its timeout
        if (ack_taken.exists(c) && cycle - ack_taken[c] < 12) near_races++;
        resolve(c, 1'b1);
        timeouts++;
      end
    end else begin
      fail($sformatf("unexpected event kind %0d", e.kind));
    end
  endtask

  // harness
  always begin
    @(negedge clk);
    cycle++;
    if (run) run_cycle++;
    pack_acks();
    for (int p = 0; p < PORTS; p++) begin
      ack_valid[p] = ackq[p].size() > 0;
      ack[p] = ackq[p].size() > 0 ? ackq[p][0] : '0;
    end
    for (int s = 0; s < NUM_STREAMS; s++) begin
      dlv_valid[s] = dlvq[s].size() > 0;
      if (dlvq[s].size() > 0) dlv[s] = dlvq[s][0];
      else if (dlv_idle_mode == 0) dlv[s] = '0;
      else if (dlv_idle_mode == 2 && recent.size() > 0)
        dlv[s] = recent[$urandom_range(recent.size()-1)];
    end
    id_take = take_enable && id_valid && ($urandom_range(99) < take_pct);
    id_rec = make_rec();
    evt_ready = $urandom_range(99) < evt_ready_pct;
    for (int p = 0; p < PORTS; p++) ackrec_ready[p] = $urandom_range(99) < rec_ready_pct;
    if (cycle % longint'(port_change) == 0) begin
      ack_port[0] = PORT_W'($urandom_range(PORTS - 1));
      ack_port[1] = PORT_W'((int'(ack_port[0]) + $urandom_range(PORTS - 1, 1)) % PORTS);
    end
    ack_port_valid = {ack_lanes > 1, ack_lanes > 0};
    #4;
    if (rst_n) begin
      if (id_valid && first_valid < 0) first_valid = run_cycle;
      if (take_enable && quiet_start >= 0 && run_cycle > quiet_start && !id_valid) starved++;
      // allocation
      if (id_take) begin
        // an ID can come back before the event of its free has been taken
        if (live.exists(int'(id))) begin
          retired++;
          if (retired > 3 * ACK_EVT_COOKIES + 4)
            fail($sformatf("ID %0d handed out while outstanding", id));
        end
        if (last_gen.exists(int'(id)) && int'(id_gen) != (last_gen[int'(id)] + 1) % 16)
          fail($sformatf(
               "ID %0d reused with generation %0d after %0d", id, id_gen, last_gen[int'(id)]));
        live[int'(id)] = '{
            id: int'(id),
            gen: int'(id_gen),
            cookie: int'(id_rec.cookie),
            ordered: id_rec.ordered,
            flow : int'(id_rec.flow),
            cls: int'(id_rec.cls),
            dst: int'(id_rec.dst_nid),
            alloc_cycle: cycle
        };
        if (inst.exists(int'(id_rec.cookie)))
          fail($sformatf("test reused cookie %0d", id_rec.cookie));
        inst[int'(id_rec.cookie)] = live[int'(id)];
        last_gen[int'(id)] = int'(id_gen);
        if (id_rec.ordered) cls_alloc[int'(id_rec.cls)]++;
        if (log_ids) alloc_log.push_back(int'(id));
        allocs++;
        if (inst.size() > max_live) max_live = inst.size();
        if (ack_delay_max > 0 && (ack_pct == 100 || $urandom_range(99) < ack_pct)) begin
          if ($urandom_range(99) < ack_wrong_gen_pct) begin
            schedule_ack(int'(id), (int'(id_gen) + 7) % 16, cycle + longint'(ack_delay_min));
            exp_stales++;
          end
          schedule_ack(int'(id), int'(id_gen), cycle + longint'($urandom_range(
                       ack_delay_max, ack_delay_min)));
          acks_sent++;
        end
      end
      for (int p = 0; p < PORTS; p++) begin
        if (ack_ready[p] && ack_valid[p]) begin
          // remember when the pair of a one-pair flit reached the tracker
          if (ackq[p][0].count == 4'd1 && live.exists(
                  int'(ackq[p][0].pairs[0].pkt_id)
              ) && live[int'(ackq[p][0].pairs[0].pkt_id)].gen == int'(ackq[p][0].pairs[0].gen))
            ack_taken[live[int'(ackq[p][0].pairs[0].pkt_id)].cookie] = cycle;
          void'(ackq[p].pop_front());
        end
      end
      if (dual_check) dual_sample();
      if (coal_check) coal_sample();
      for (int s = 0; s < NUM_STREAMS; s++)
      if (dlv_ready[s] && dlv_valid[s]) void'(dlvq[s].pop_front());
      if (evt_valid && evt_ready) on_event(evt);
      if (stale_ack) stales++;
      if (dec_valid) begin
        cls_dec[int'(dec_cls)]++;
        if (cls_dec[int'(dec_cls)] > cls_alloc[int'(dec_cls)])
          fail($sformatf("class %0d decremented past its ordered allocations", dec_cls));
        if (dec_timeout)
          got_dec_to[int'(dec_flow)] = (got_dec_to.exists(
            int'(dec_flow)
          ) ? got_dec_to[int'(dec_flow)] : 0) + 1;
        else
          got_dec[int'(dec_flow)] = (got_dec.exists(
            int'(dec_flow)
          ) ? got_dec[int'(dec_flow)] : 0) + 1;
      end
      // A record new in the output stage was loaded at the last edge with the
      // port choices of the cycle before, the older of two on the first port.
      // Two loaded together must be for different destinations.
      loaded.delete();
      for (int l = 0; l < 2; l++) begin
        for (int p = 0; p < PORTS; p++) begin
          if (ackrec_valid[p] && !rec_held[p] && port_prev_valid[l] && int'(port_prev[l]) == p) begin
            if (coal_check) coal_out_check(ackrec[p]);
            loaded.push_back(ackrec[p]);
          end
        end
      end
      if (loaded.size() == 2 && loaded[0].dst_nid == loaded[1].dst_nid)
        fail($sformatf("two records for %0d loaded in one cycle", loaded[0].dst_nid));
      for (int p = 0; p < PORTS; p++) begin
        if (ackrec_valid[p] && !rec_held[p] &&
            !(port_prev_valid[0] && int'(port_prev[0]) == p) &&
            !(port_prev_valid[1] && int'(port_prev[1]) == p))
          fail($sformatf(
               "record on port %0d, port choices %0b %0d %0d", p, port_prev_valid, port_prev[0],
               port_prev[1]));
        if (rec_held[p] && (!ackrec_valid[p] || ackrec[p] != rec_prev[p]))
          fail($sformatf("record on port %0d changed while waiting", p));
        if (ackrec_valid[p] && ackrec_ready[p]) begin
          recs.push_back(ackrec[p]);
          rec_ports.push_back(p);
        end
        rec_held[p] = ackrec_valid[p] && !ackrec_ready[p];
        rec_prev[p] = ackrec[p];
      end
    end else begin
      for (int p = 0; p < PORTS; p++) rec_held[p] = 1'b0;
    end
    if (rst_n) class_sample();
    port_prev = ack_port;
    port_prev_valid = ack_port_valid;
  end

  task automatic defaults();
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.timeout = 16'hffff;
    cfg.quiet = 16'd0;
    cfg.ack_timer = 16'd64;
    cfg.evt_enable = '1;
    take_enable = 1'b0;
    take_pct = 100;
    ack_delay_min = 0;
    ack_delay_max = 0;
    ack_wrong_gen_pct = 0;
    evt_ready_pct = 100;
    rec_ready_pct = 100;
    pairs_per_flit = ACK_PAIRS;
    ord_pct = 60;
    ack_pct = 100;
    ack_lanes = 2;
    port_change = 64;
    quiet_start = -1;
    dlv_idle_mode = 0;
    coal_check = 1'b0;
    dual_check = 1'b0;
  endtask

  task automatic clear_model();
    live.delete();
    inst.delete();
    retired = 0;
    last_gen.delete();
    sched.delete();
    for (int p = 0; p < PORTS; p++) ackq[p].delete();
    for (int s = 0; s < NUM_STREAMS; s++) dlvq[s].delete();
    recs.delete();
    rec_ports.delete();
    ack_taken.delete();
    exp_dec.delete();
    exp_dec_to.delete();
    got_dec.delete();
    got_dec_to.delete();
    class_clear();
    log_ids = 1'b0;
    alloc_log.delete();
    free_log.delete();
    pend.delete();
    coal_out.delete();
    recent.delete();
    coal_dlvs = 0;
    coal_acked = 0;
    cov_full = 0;
    cov_timer = 0;
    cov_slot = 0;
    cov_idle_hit7 = 0;
    cov_eighth_at_timer = 0;
    cov_victim7 = 0;
    cov_dual = 0;
    cov_dual_full = 0;
    cov_dual_timer = 0;
    cov_dual_slot = 0;
    bad_cause = 0;
    bad_count = 0;
    bad_pair = 0;
    bad_zero = 0;
  endtask

  task automatic reset_dut(int quiet);
    int waited;
    rst_n = 1'b0;
    run = 1'b0;
    cfg.quiet = 16'(quiet);
    repeat (5) @(negedge clk);
    rst_n  = 1'b1;
    waited = 0;
    while (!init_done) begin
      @(negedge clk);
      waited++;
      if (waited > 5000) begin
        fail("init sweep longer than 5,000 cycles");
        break;
      end
    end
    repeat (20) @(negedge clk);
    run = 1'b1;
    run_cycle = 0;
    quiet_start = longint'(quiet) * TIME_TICK_CYCLES + 4;
    first_valid = -1;
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic drain(int limit);
    int waited;
    waited = 0;
    while ((sched.size() > 0 || ackq[0].size() + ackq[1].size() + ackq[2].size() + ackq[3].size() > 0
            || evt_valid) && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    // partial events and decrements in flight
    wait_cycles(40);
  endtask

  task automatic check_decrements();
    check_classes();
    foreach (exp_dec[f]) begin
      if (!got_dec.exists(f) || got_dec[f] != exp_dec[f])
        fail($sformatf(
             "flow %0d: %0d ack decrements, expected %0d",
             f,
             got_dec.exists(
                 f
             ) ? got_dec[f] : 0,
             exp_dec[f]
             ));
    end
    foreach (got_dec[f])
      if (!exp_dec.exists(f)) fail($sformatf("flow %0d: unexpected decrements", f));
    foreach (exp_dec_to[f]) begin
      if (!got_dec_to.exists(f) || got_dec_to[f] != exp_dec_to[f])
        fail($sformatf(
             "flow %0d: %0d timeout decrements, expected %0d",
             f,
             got_dec_to.exists(
                 f
             ) ? got_dec_to[f] : 0,
             exp_dec_to[f]
             ));
    end
    foreach (got_dec_to[f])
      if (!exp_dec_to.exists(f)) fail($sformatf("flow %0d: unexpected timeout decrements", f));
  endtask

  task automatic check_pool();
    if (int'(ids_free) != IDS - inst.size())
      fail($sformatf("%0d IDs free, expected %0d", ids_free, IDS - inst.size()));
  endtask

  // allocation at one per cycle with acks returning at full rate
  task automatic full_rate();
    reset_dut(0);
    take_enable   = 1'b1;
    ack_delay_min = 2300;
    ack_delay_max = 2300;
    take_enable   = 1'b1;
    wait_cycles(20000);
    take_enable = 1'b0;
    drain(10000);
    if (starved != 0) fail($sformatf("ID pool ran dry in %0d cycles", starved));
    if (max_live < 2300) fail($sformatf("only %0d packets in flight", max_live));
    if (inst.size() != 0) fail($sformatf("%0d packets never acked", inst.size()));
    if (ack_events > ack_frees / ACK_EVT_COOKIES + 8)
      fail($sformatf("%0d ACK events for %0d acks", ack_events, ack_frees));
    check_decrements();
    check_pool();
    $display("full_rate: %0d allocated, %0d in flight at most, %0d ACK events", allocs, max_live,
             ack_events);
  endtask

  // acks land around the moment their ID times out
  task automatic ack_timeout_race();
    reset_dut(0);
    cfg.timeout = 16'd1;
    take_enable = 1'b1;
    take_pct = 40;
    ack_delay_min = 1000;
    ack_delay_max = 7200;
    pairs_per_flit = 1;
    wait_cycles(30000);
    take_enable = 1'b0;
    drain(20000);
    wait_cycles(3 * TIME_TICK_CYCLES + IDS);
    if (inst.size() != 0) fail($sformatf("%0d packets neither acked nor timed out", inst.size()));
    if (timeouts == 0 || ack_frees == 0 || near_races == 0)
      fail($sformatf("race window not reached (%0d acks next to their timeout)", near_races));
    if (stales + ack_frees != acks_sent)
      fail($sformatf("%0d stale and %0d freeing acks for %0d sent", stales, ack_frees, acks_sent));
    check_decrements();
    check_pool();
    $display(
        "ack_timeout_race: %0d acks freed, %0d timeouts, %0d stale, %0d acks next to their timeout",
        ack_frees, timeouts, stales, near_races);
  endtask

  // acks with a wrong generation are counted and free nothing
  task automatic stale_gen();
    reset_dut(0);
    take_enable = 1'b1;
    take_pct = 50;
    ack_delay_min = 200;
    ack_delay_max = 900;
    ack_wrong_gen_pct = 30;
    wait_cycles(8000);
    take_enable = 1'b0;
    drain(10000);
    if (stales != exp_stales)
      fail($sformatf("%0d stale acks counted, expected %0d", stales, exp_stales));
    if (inst.size() != 0) fail($sformatf("%0d packets never acked", inst.size()));
    check_decrements();
    check_pool();
    $display("stale_gen: %0d stale acks", stales);
  endtask

  // events held back: the free pipeline waits and nothing is lost
  task automatic event_stall();
    reset_dut(0);
    cfg.timeout = 16'd1;
    take_enable = 1'b1;
    take_pct = 60;
    ack_delay_min = 100;
    ack_delay_max = 6000;
    evt_ready_pct = 15;
    wait_cycles(20000);
    take_enable = 1'b0;
    drain(60000);
    evt_ready_pct = 100;
    wait_cycles(3 * TIME_TICK_CYCLES + 2 * IDS);
    if (inst.size() != 0) fail($sformatf("%0d packets unresolved", inst.size()));
    check_decrements();
    check_pool();
    $display("event_stall: %0d acks freed, %0d timeouts", ack_frees, timeouts);
  endtask

  // after reset: acks dropped and no ID offered until QUIET ticks after run
  task automatic quiet_after_reset();
    ack_t f;
    cfg.quiet = 16'd3;
    reset_dut(3);
    f = '0;
    f.count = 4'd2;
    f.pairs[0].pkt_id = 12'd5;
    f.pairs[1].pkt_id = 12'd6;
    for (int i = 0; i < 20; i++) ackq[i%PORTS].push_back(f);
    take_enable = 1'b1;
    wait_cycles(2 * TIME_TICK_CYCLES);
    // a larger QUIET written during the wait applies
    cfg.quiet = 16'd5;
    wait_cycles(6 * TIME_TICK_CYCLES);
    take_enable = 1'b0;
    if (first_valid < 5 * TIME_TICK_CYCLES || first_valid > 5 * TIME_TICK_CYCLES + 8)
      fail($sformatf(
           "first ID offered %0d cycles after run, expected %0d", first_valid, 5 * TIME_TICK_CYCLES
           ));
    if (ackq[0].size() + ackq[1].size() + ackq[2].size() + ackq[3].size() != 0)
      fail("acks not taken during the quiet time");
    if (stales != 0) fail("acks during the quiet time reached the tracker");
    quiet_first = first_valid;
    // reset in mid-traffic, then a take in the first cycle IDs are offered
    clear_model();
    ack_delay_min = 50;
    ack_delay_max = 300;
    take_enable   = 1'b1;
    wait_cycles(3000);
    reset_dut(0);
    clear_model();
    wait_cycles(4000);
    take_enable = 1'b0;
    drain(4000);
    if (inst.size() != 0)
      fail($sformatf("%0d packets unresolved after the second reset", inst.size()));
    check_pool();
    $display("quiet: first ID %0d cycles after run", quiet_first);
  endtask

  // coalescing: flush by count, by timer and by slot
  function automatic dlv_ack_t mk_dlv(int src, int pid);
    dlv_ack_t d;
    d.src_nid = NID_W'(src);
    d.pkt_id = PKT_ID_W'(pid);
    d.gen = GEN_W'(pid % 16);
    return d;
  endfunction

  task automatic expect_rec(int src, int first_pid, int n, string why);
    ack_rec_t r;
    if (recs.size() == 0) begin
      fail($sformatf("%s: no record", why));
      return;
    end
    r = recs.pop_front();
    void'(rec_ports.pop_front());
    if (int'(r.dst_nid) != src || int'(r.count) != n)
      fail($sformatf(
           "%s: record for %0d with %0d pairs, expected %0d with %0d",
           why,
           r.dst_nid,
           r.count,
           src,
           n
           ));
    for (int i = 0; i < n && i < ACK_PAIRS; i++) begin
      if (int'(r.pairs[i].pkt_id) != first_pid + i || int'(r.pairs[i].gen) != (first_pid + i) % 16)
        fail($sformatf("%s: pair %0d is %0d/%0d", why, i, r.pairs[i].pkt_id, r.pairs[i].gen));
    end
  endtask

  task automatic coalesce();
    longint t0;
    reset_dut(0);
    // by count: eight from one source, split over both streams
    cfg.ack_timer = 16'd1000;
    for (int i = 0; i < 8; i++) dlvq[0].push_back(mk_dlv(100, 10 + i));
    wait_cycles(30);
    expect_rec(100, 10, 8, "flush by count");
    // by timer
    cfg.ack_timer = 16'd100;
    for (int i = 0; i < 3; i++) dlvq[1].push_back(mk_dlv(200, 40 + i));
    t0 = cycle;
    wait_cycles(90);
    if (recs.size() != 0) fail("timer flush too early");
    wait_cycles(30);
    expect_rec(200, 40, 3, "flush by timer");
    // by slot: nine sources, eight slots, no timer
    cfg.ack_timer = 16'hffff;
    for (int s = 0; s < 9; s++) dlvq[s%2].push_back(mk_dlv(300 + s, 60 + s));
    wait_cycles(30);
    if (recs.size() != 1) fail($sformatf("slot flush: %0d records, expected 1", recs.size()));
    else begin
      ack_rec_t r;
      r = recs[0];
      if (r.count != 4'd1 || int'(r.dst_nid) < 300 || int'(r.dst_nid) > 307)
        fail("slot flush: wrong record");
      recs.delete();
      rec_ports.delete();
    end
    // random deliveries from a few sources with backpressure: every pair
    // goes out once, in order per source
    cfg.ack_timer = 16'd40;
    rec_ready_pct = 40;
    begin
      int sent_cnt[int];
      int got_cnt [int];
      int pid;
      pid = 0;
      for (int i = 0; i < 3000; i++) begin
        int src;
        src = 500 + $urandom_range(11);
        dlvq[$urandom_range(1)].push_back(mk_dlv(src, pid % IDS));
        pid++;
        sent_cnt[src] = (sent_cnt.exists(src) ? sent_cnt[src] : 0) + 1;
        if ($urandom_range(3) == 0) wait_cycles(1);
      end
      wait_cycles(4000);
      foreach (recs[i]) begin
        if (recs[i].count == 0 || recs[i].count > 4'(ACK_PAIRS)) fail("record with a bad count");
        if (int'(recs[i].dst_nid) >= 500)
          got_cnt[int'(recs[i].dst_nid)] = (got_cnt.exists(
              int'(recs[i].dst_nid)
          ) ? got_cnt[int'(recs[i].dst_nid)] : 0) + int'(recs[i].count);
      end
      foreach (sent_cnt[s]) begin
        if (!got_cnt.exists(s) || got_cnt[s] != sent_cnt[s])
          fail($sformatf(
               "source %0d: %0d pairs acked, %0d delivered",
               s,
               got_cnt.exists(
                   s
               ) ? got_cnt[s] : 0,
               sent_cnt[s]
               ));
      end
    end
    // no port available: records wait
    recs.delete();
    ack_lanes = 0;
    cfg.ack_timer = 16'd10;
    dlvq[0].push_back(mk_dlv(900, 1));
    wait_cycles(100);
    if (recs.size() != 0) fail("record sent without a port choice");
    ack_lanes = 2;
    wait_cycles(20);
    expect_rec(900, 1, 1, "record after the port choice returns");
    $display("coalesce: done");
  endtask

  // coalescing race: the flush strobe of the record queue gives the cycle of
  // each flush, and the record pushed then must hold exactly the pairs of its
  // source delivered up to and including that cycle and not flushed before
  function automatic string pair_str(ack_pair_t p);
    return $sformatf("%0d/%0d", p.pkt_id, p.gen);
  endfunction

  function automatic int pend_size(int src);
    return pend.exists(src) ? pend[src].size() : 0;
  endfunction

  task automatic coal_sample();
    dlv_ack_t d[$];
    bit consumed[$];
    bit d_used;
    pend_t exp[$];
    pend_t left[$];
    ack_rec_t r;
    int src;
    int busy;
    int opening;
    bit timer_due;
    bit slot_need;
    string got;
    string want;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (dlv_ready[s] && dlv_valid[s]) begin
        d.push_back(dlv[s]);
        consumed.push_back(1'b0);
      end
    end
    if (d.size() > 1) cov_dual++;
    // sources holding pairs, and sources that open a slot, before this cycle's flushes
    busy = 0;
    foreach (pend[k]) if (pend[k].size() > 0) busy++;
    opening = 0;
    foreach (d[i]) begin
      bit seen;
      seen = 1'b0;
      for (int j = 0; j < i; j++) if (d[j].src_nid == d[i].src_nid) seen = 1'b1;
      if (!seen && pend_size(int'(d[i].src_nid)) == 0) opening++;
    end
    // up to two records per cycle, lane 0 ahead of lane 1 in the queue
    for (int l = 0; l < NUM_STREAMS; l++) begin
      if (!u_dut.u_coal.lane_push[l]) continue;
      r = u_dut.u_coal.lane_rec[l];
      src = int'(r.dst_nid);
      d_used = 1'b0;
      exp.delete();
      left.delete();
      if (pend.exists(src)) exp = pend[src];
      // pairs of the flushed source taken now join it up to eight, stream 0 first
      foreach (d[i]) begin
        if (int'(d[i].src_nid) == src && !consumed[i]) begin
          if (exp.size() < ACK_PAIRS) begin
            exp.push_back('{d: d[i], cycle: cycle});
            d_used = 1'b1;
          end else begin
            left.push_back('{d: d[i], cycle: cycle});
          end
          consumed[i] = 1'b1;
        end
      end
      timer_due = exp.size() > 0 && cycle - exp[0].cycle >= longint'(cfg.ack_timer);
      slot_need = !d_used && opening > 0 && busy + opening > COAL_SLOTS;
      // cause of the flush
      if (exp.size() == ACK_PAIRS && d_used) begin
        cov_full++;
        if (timer_due) cov_eighth_at_timer++;
        if (d.size() > 1 && d[0].src_nid == d[1].src_nid) cov_dual_full++;
      end else if (exp.size() > 0 && exp.size() < ACK_PAIRS && !d_used && slot_need) begin
        cov_slot++;
        if (exp.size() == ACK_PAIRS - 1) cov_victim7++;
        if (d.size() > 1) cov_dual_slot++;
      end else if (exp.size() > 0 && exp.size() < ACK_PAIRS && !d_used && timer_due) begin
        cov_timer++;
        if (d.size() == 0 && (dlv_valid == '0) && pend_size(int'(dlv[0].src_nid)) == ACK_PAIRS - 1)
          cov_idle_hit7++;
        if (d.size() > 1) cov_dual_timer++;
      end else begin
        bad_cause++;
        fail($sformatf(
             "record for %0d flushed with %0d pairs pending (delivery joins %0b, timer %0b, slot %0b)",
             src,
             exp.size(),
             d_used,
             timer_due,
             slot_need
             ));
      end
      // the record against the pending pairs
      got  = "";
      want = "";
      for (int i = 0; i < ACK_PAIRS; i++) got = {got, " ", pair_str(r.pairs[i])};
      foreach (exp[i]) want = {want, " ", pair_str(exp[i].d[PKT_ID_W+GEN_W-1:0])};
      if (int'(r.count) != exp.size()) begin
        bad_count++;
        fail($sformatf(
             "record for %0d has count %0d, %0d pairs pending: got%s, expected%s",
             src,
             r.count,
             exp.size(),
             got,
             want
             ));
      end else begin
        for (int i = 0; i < ACK_PAIRS; i++) begin
          if (i < exp.size()) begin
            if (r.pairs[i].pkt_id != exp[i].d.pkt_id || r.pairs[i].gen != exp[i].d.gen) begin
              bad_pair++;
              fail($sformatf("record for %0d, pair %0d: got%s, expected%s", src, i, got, want));
            end
          end else if (r.pairs[i] != '0) begin
            bad_zero++;
            fail($sformatf(
                 "record for %0d, pair %0d above count %0d is %s",
                 src,
                 i,
                 r.count,
                 pair_str(
                     r.pairs[i]
                 )
                 ));
          end
        end
      end
      for (int i = 0; i < ACK_PAIRS; i++)
      for (int j = 0; j < i && j < int'(r.count); j++)
      if (i < int'(r.count) && r.pairs[i] == r.pairs[j]) begin
        bad_pair++;
        fail($sformatf("record for %0d holds pair %s twice", src, pair_str(r.pairs[i])));
      end
      if (pend.exists(src)) pend.delete(src);
      foreach (left[i]) pend[src].push_back(left[i]);
      coal_acked += exp.size();
      coal_out.push_back(r);
    end
    foreach (d[i]) begin
      coal_dlvs++;
      recent.push_back(d[i]);
      if (recent.size() > 32) void'(recent.pop_front());
      if (!consumed[i]) pend[int'(d[i].src_nid)].push_back('{d: d[i], cycle: cycle});
    end
  endtask

  task automatic coal_out_check(ack_rec_t r);
    if (coal_out.size() == 0) begin
      fail($sformatf("record for %0d loaded that was never flushed", r.dst_nid));
      return;
    end
    if (r != coal_out[0])
      fail($sformatf(
           "record for %0d count %0d loaded, the oldest flushed is for %0d count %0d",
           r.dst_nid,
           r.count,
           coal_out[0].dst_nid,
           coal_out[0].count
           ));
    for (int i = 0; i < ACK_PAIRS; i++)
      if (i >= int'(r.count) && r.pairs[i] != '0)
        fail($sformatf("record loaded for %0d with pair %0d above its count", r.dst_nid, i));
    void'(coal_out.pop_front());
  endtask

  // wait until no delivery, pending pair or record is left
  task automatic coal_settle(int limit);
    int waited;
    int left;
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
      left = dlvq[0].size() + dlvq[1].size() + coal_out.size() + $countones(ackrec_valid);
      foreach (pend[k]) left += pend[k].size();
    end while (left > 0 && waited < limit);
    if (left > 0)
      fail($sformatf("%0d deliveries, pairs or records left after %0d cycles", left, limit));
  endtask

  task automatic coal_race();
    int pid;
    reset_dut(0);
    coal_check = 1'b1;
    dlv_idle_mode = 1;
    pid = 0;

    // timer flush of k pairs, the idle bus still showing the last one
    cfg.ack_timer = 16'd20;
    for (int k = 1; k <= ACK_PAIRS + 1; k++) begin
      for (int st = 0; st < NUM_STREAMS; st++) begin
        for (int i = 0; i < k; i++) begin
          dlvq[st].push_back(mk_dlv(1000 + k, pid % IDS));
          pid++;
        end
        coal_settle(200);
      end
    end

    // another pair of the source arrives around the expiry of its timer,
    // with a delivery of a second source next to it
    for (int k = 1; k < ACK_PAIRS; k++) begin
      for (int off = -3; off <= 3; off++) begin
        for (int i = 0; i < k; i++) begin
          dlvq[0].push_back(mk_dlv(1100, pid % IDS));
          pid++;
        end
        wait_cycles(k - 1 + int'(cfg.ack_timer) + off);
        dlvq[0].push_back(mk_dlv(1100, pid % IDS));
        pid++;
        if (off % 2 == 0) begin
          dlvq[1].push_back(mk_dlv(1101, pid % IDS));
          pid++;
        end
        coal_settle(200);
      end
    end

    // slot need: eight sources hold seven pairs each, a ninth arrives before
    // and while their timers run out; queue held back at times
    for (int off = 0; off <= 12; off++) begin
      cfg.ack_timer = 16'd80;
      rec_ready_pct = (off % 2 == 0) ? 100 : 30;
      for (int s = 0; s < COAL_SLOTS; s++) begin
        for (int i = 0; i < ACK_PAIRS - 1; i++) begin
          dlvq[s%2].push_back(mk_dlv(1200 + s, pid % IDS));
          pid++;
        end
      end
      wait_cycles(COAL_SLOTS * (ACK_PAIRS - 1) + 3 * off);
      dlvq[0].push_back(mk_dlv(1300 + off, pid % IDS));
      pid++;
      dlvq[0].push_back(mk_dlv(1200 + $urandom_range(COAL_SLOTS - 1), pid % IDS));
      pid++;
      coal_settle(2000);
    end

    // random bursts over twelve sources with short timers and backpressure
    for (int round = 0; round < 40; round++) begin
      cfg.ack_timer = 16'($urandom_range(24, 3));
      rec_ready_pct = $urandom_range(100, 15);
      dlv_idle_mode = $urandom_range(2, 1);
      for (int i = 0; i < 100; i++) begin
        int src;
        src = 1400 + (($urandom_range(3) == 0) ? $urandom_range(11) : $urandom_range(2));
        dlvq[$urandom_range(1)].push_back(mk_dlv(src, pid % IDS));
        pid++;
        if ($urandom_range(3) == 0) wait_cycles($urandom_range(int'(cfg.ack_timer) + 2));
      end
    end
    rec_ready_pct = 100;
    coal_settle(5000);

    $display("coal_race: %0d delivered, %0d acked, flushes: %0d full, %0d timer, %0d slot",
             coal_dlvs, coal_acked, cov_full, cov_timer, cov_slot);
    $display(
        "coal_race: %0d idle hits on seven pairs, %0d eighth pairs at expiry, %0d seven-pair victims",
        cov_idle_hit7, cov_eighth_at_timer, cov_victim7);
    $display("coal_race: bad records: %0d cause, %0d count, %0d pair, %0d nonzero above count",
             bad_cause, bad_count, bad_pair, bad_zero);
    if (coal_acked != coal_dlvs)
      fail($sformatf("%0d pairs acked, %0d delivered", coal_acked, coal_dlvs));
    if (cov_full == 0 || cov_timer == 0 || cov_slot == 0 || cov_idle_hit7 == 0 ||
        cov_eighth_at_timer == 0 || cov_victim7 == 0)
      fail("a flush race was not reached");
  endtask

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // held in reset unless its test runs
  initial begin
    rst_n = 1'b0;
    run = 1'b0;
    id_take = 1'b0;
    cfg = '0;
    ack_port_valid = '0;
    ack_port = {PORT_W'(1), PORT_W'(0)};
    ack_lanes = 0;
    port_change = 64;
    take_enable = 1'b0;
  end

  `include "tests_class.svh"
  `include "tests_cov.svh"
  `include "tests_coal_dual.svh"

  task automatic run_test(string test, int unsigned seed);
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    next_port = 0;
    defaults();
    clear_model();
    rst_n = 1'b0;
    run = 1'b0;
    id_take = 1'b0;
    case (test)
      "e2e_full_rate": full_rate();
      "e2e_ack_timeout_race": ack_timeout_race();
      "e2e_stale_gen": stale_gen();
      "e2e_event_stall": event_stall();
      "e2e_quiet": quiet_after_reset();
      "e2e_coalesce": coalesce();
      "e2e_coal_race": coal_race();
      "e2e_ack_events_off": ack_events_off();
      "e2e_id_exhaust": id_exhaust();
      "e2e_coal_dual": coal_dual();
      "e2e_coal_combos": coal_combos();
      "e2e_coal_drain": coal_drain();
      "e2e_coal_sixteen": coal_sixteen();
      "e2e_class_race": class_race();
      default: fail($sformatf("unknown test %s", test));
    endcase
  endtask

endmodule
