// brg_ord_tbl against a reference model of the flow rules. Inputs change on
// the falling edge; every result is compared with the model as it stood after
// the events of the request cycle had been applied.
module tb_ord_tbl_check;
  import brg_pkg::*;

  localparam int FLOWS = NUM_FLOWS;
  localparam int FW = FLOW_W;

  logic              clk;
  logic              rst_n;
  logic              init_done;
  logic              lk_valid;
  logic [    FW-1:0] lk_flow;
  logic              lk_out_valid;
  logic [PORT_W-1:0] lk_port;
  logic              lk_busy;
  logic              lk_frozen;
  logic              upd_valid;
  logic [    FW-1:0] upd_flow;
  logic [PORT_W-1:0] upd_port;
  logic              upd_send;
  logic              upd_freeze;
  logic              dec_valid;
  logic [    FW-1:0] dec_flow;
  logic              dec_timeout;
  logic              resume_valid;
  logic [    FW-1:0] resume_flow;
  logic              resume_repin;

  brg_ord_tbl u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .o_init_done   (init_done),
      .i_lk_valid    (lk_valid),
      .i_lk_flow     (lk_flow),
      .o_lk_valid    (lk_out_valid),
      .o_lk_port     (lk_port),
      .o_lk_busy     (lk_busy),
      .o_lk_frozen   (lk_frozen),
      .i_upd_valid   (upd_valid),
      .i_upd_flow    (upd_flow),
      .i_upd_port    (upd_port),
      .i_upd_send    (upd_send),
      .i_upd_freeze  (upd_freeze),
      .i_dec_valid   (dec_valid),
      .i_dec_flow    (dec_flow),
      .i_dec_timeout (dec_timeout),
      .i_resume_valid(resume_valid),
      .i_resume_flow (resume_flow),
      .i_resume_repin(resume_repin)
  );

  // reference model
  int m_out       [int];
  int m_pin       [int];
  bit m_frozen    [int];
  bit m_kept      [int];
  int errors;
  int checks;
  int busy_seen;
  int idle_seen;
  int frozen_seen;
  int kept_seen;
  typedef struct {
    int flow;  // -1 for no lookup
    bit busy;
    bit frozen;
    bit kept;
    int pin;
  } snap_t;
  snap_t lk_hist[$];  // each cycle's lookup with the model entry of that cycle
  int cycle;

  function automatic int out_of(int f);
    return m_out.exists(f) ? m_out[f] : 0;
  endfunction

  task automatic fail(string msg);
    errors++;
    if (errors < 20) $display("FAIL ord_tbl cycle %0d: %s", cycle, msg);
  endtask

  task automatic idle_inputs();
    lk_valid = 1'b0;
    lk_flow = '0;
    upd_valid = 1'b0;
    upd_flow = '0;
    upd_port = '0;
    upd_send = 1'b0;
    upd_freeze = 1'b0;
    dec_valid = 1'b0;
    dec_flow = '0;
    dec_timeout = 1'b0;
    resume_valid = 1'b0;
    resume_flow = '0;
    resume_repin = 1'b0;
  endtask

  // the rules, applied in presentation order within one cycle
  task automatic model_apply();
    bit set_frozen;
    bit set_kept;
    if (upd_valid && upd_send) begin
      m_out[int'(upd_flow)] = out_of(int'(upd_flow)) + 1;
      m_pin[int'(upd_flow)] = int'(upd_port);
    end
    if (upd_valid && upd_freeze) m_frozen[int'(upd_flow)] = 1'b1;
    if (dec_valid) begin
      if (out_of(int'(dec_flow)) == 0)
        fail($sformatf("test drove a decrement of flow %0d at zero", dec_flow));
      m_out[int'(dec_flow)] = out_of(int'(dec_flow)) - 1;
      if (dec_timeout) begin
        m_frozen[int'(dec_flow)] = 1'b1;
        m_kept[int'(dec_flow)]   = 1'b1;
      end
    end
    if (resume_valid) begin
      // a freeze presented in the same cycle wins
      set_frozen = (upd_valid && upd_freeze && upd_flow == resume_flow)
          || (dec_valid && dec_timeout && dec_flow == resume_flow);
      set_kept = dec_valid && dec_timeout && dec_flow == resume_flow;
      if (!set_frozen) m_frozen[int'(resume_flow)] = 1'b0;
      if (resume_repin && !set_kept) m_kept[int'(resume_flow)] = 1'b0;
    end
  endtask

  function automatic snap_t snap_of(int f);
    snap_t e;
    e.flow = f;
    e.busy = 1'b0;
    e.frozen = 1'b0;
    e.kept = 1'b0;
    e.pin = 0;
    if (f >= 0) begin
      e.kept = m_kept.exists(f) && m_kept[f];
      e.busy = out_of(f) != 0 || e.kept;
      e.frozen = m_frozen.exists(f) && m_frozen[f];
      e.pin = m_pin.exists(f) ? m_pin[f] : 0;
    end
    return e;
  endfunction

  task automatic check_result();
    snap_t e;
    e = lk_hist.size() >= 3 ? lk_hist[lk_hist.size()-3] : snap_of(-1);
    if (lk_out_valid !== (e.flow >= 0)) begin
      fail($sformatf("lookup valid %0b, expected %0b", lk_out_valid, e.flow >= 0));
      return;
    end
    if (e.flow < 0) return;
    checks++;
    if (lk_busy !== e.busy)
      fail($sformatf("flow %0d busy %0b, expected %0b", e.flow, lk_busy, e.busy));
    if (lk_frozen !== e.frozen)
      fail($sformatf("flow %0d frozen %0b, expected %0b", e.flow, lk_frozen, e.frozen));
    if (e.busy && lk_port !== PORT_W'(e.pin))
      fail($sformatf("flow %0d port %0d, expected %0d", e.flow, lk_port, e.pin));
    if (e.busy) busy_seen++;
    else idle_seen++;
    if (lk_frozen) frozen_seen++;
    if (e.kept) kept_seen++;
  endtask

  // one cycle: inputs are already set; the model and the check run before
  // the rising edge
  task automatic step();
    #4;
    model_apply();
    lk_hist.push_back(snap_of(lk_valid ? int'(lk_flow) : -1));
    if (lk_hist.size() > 3) void'(lk_hist.pop_front());
    check_result();
    @(negedge clk);
    cycle++;
    idle_inputs();
  endtask

  task automatic reset_and_sweep();
    int waited;
    idle_inputs();
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n  = 1'b1;
    waited = 0;
    while (!init_done) begin
      @(negedge clk);
      waited++;
      if (waited > 5000) begin
        fail("init sweep longer than 5,000 cycles");
        return;
      end
    end
    m_out.delete();
    m_pin.delete();
    m_frozen.delete();
    m_kept.delete();
    lk_hist.delete();
  endtask

  // random traffic over a few flows; every kind of access may meet every
  // other on one entry in any cycle
  // With one_word set, the four flows share one word of the flag banks
  // (32 flows a word), so writes to different lanes of one word meet. With
  // count_word set, they are the four lanes of one word of the count tables.
  task automatic random_traffic(int unsigned seed, int flows_used, int cycles, bit one_word = 0,
                                bit count_word = 0);
    int flow_set[4];
    int f;
    void'($urandom(seed));
    flow_set[0] = 7;
    flow_set[1] = FLOWS - 1;
    flow_set[2] = 0;
    flow_set[3] = 1234 % FLOWS;
    if (one_word) begin
      flow_set[0] = 5 * 32;
      flow_set[1] = 5 * 32 + 1;
      flow_set[2] = 5 * 32 + 17;
      flow_set[3] = 5 * 32 + 31;
    end
    if (count_word) begin
      for (int i = 0; i < 4; i++) flow_set[i] = 4 * 213 + i;
    end
    for (int c = 0; c < cycles; c++) begin
      if ($urandom_range(99) < 70) begin
        lk_valid = 1'b1;
        lk_flow  = FW'(flow_set[$urandom_range(flows_used-1)]);
      end
      if ($urandom_range(99) < 60) begin
        f = flow_set[$urandom_range(flows_used-1)];
        upd_valid = 1'b1;
        upd_flow = FW'(f);
        if ($urandom_range(99) < 5) begin
          upd_freeze = 1'b1;
        end else if (out_of(f) < NUM_PKT_IDS - 2) begin
          upd_send = 1'b1;
          upd_port = PORT_W'($urandom_range(NUM_PORTS - 1));
        end else begin
          upd_valid = 1'b0;
        end
      end
      if ($urandom_range(99) < 62) begin
        f = flow_set[$urandom_range(flows_used-1)];
        if (out_of(f) + ((upd_valid && upd_send && int'(upd_flow) == f) ? 1 : 0) > 0) begin
          dec_valid = 1'b1;
          dec_flow = FW'(f);
          dec_timeout = $urandom_range(999) < 15;
        end
      end
      if ($urandom_range(99) < 4) begin
        resume_valid = 1'b1;
        resume_flow  = FW'(flow_set[$urandom_range(flows_used-1)]);
        resume_repin = $urandom_range(99) < 70;
      end
      step();
    end
  endtask

  task automatic lookup_now(int f);
    lk_valid = 1'b1;
    lk_flow  = FW'(f);
    step();
    step();
  endtask

  // a timeout keeps the pin at count zero until a resume with re-pin
  task automatic timeout_keep();
    int a;
    int b;
    a = 77;
    b = 77;  // two flows that hash to one entry share it
    upd_valid = 1'b1;
    upd_flow = FW'(a);
    upd_send = 1'b1;
    upd_port = 2'd1;
    step();
    upd_valid = 1'b1;
    upd_flow  = FW'(b);
    upd_send  = 1'b1;
    upd_port  = 2'd1;
    step();
    // first packet acked, second times out in the same cycle as a lookup
    dec_valid = 1'b1;
    dec_flow  = FW'(a);
    lk_valid  = 1'b1;
    lk_flow   = FW'(a);
    step();
    dec_valid = 1'b1;
    dec_flow = FW'(b);
    dec_timeout = 1'b1;
    step();
    step();
    lookup_now(a);
    if (!(lk_busy && lk_frozen && lk_port == 2'd1))
      fail("entry not kept and frozen after a timeout at count zero");
    // resume without re-pin: not frozen, still pinned to port 1
    resume_valid = 1'b1;
    resume_flow = FW'(a);
    lk_valid = 1'b1;
    lk_flow = FW'(a);
    step();
    step();
    if (!(lk_busy && !lk_frozen && lk_port == 2'd1)) fail("resume without re-pin released the pin");
    // a packet on the kept pin, acked, still kept
    upd_valid = 1'b1;
    upd_flow  = FW'(a);
    upd_send  = 1'b1;
    upd_port  = 2'd1;
    step();
    dec_valid = 1'b1;
    dec_flow  = FW'(a);
    step();
    lookup_now(a);
    if (!lk_busy) fail("kept pin lost after the count returned to zero");
    // resume with re-pin in the cycle of the result
    lk_valid = 1'b1;
    lk_flow  = FW'(a);
    step();
    step();
    resume_valid = 1'b1;
    resume_flow  = FW'(a);
    resume_repin = 1'b1;
    step();
    lookup_now(a);
    if (lk_busy) fail("resume with re-pin left the entry busy");
    // timeout and resume of one flow in one cycle: the timeout wins
    upd_valid = 1'b1;
    upd_flow  = FW'(a);
    upd_send  = 1'b1;
    upd_port  = 2'd3;
    step();
    dec_valid = 1'b1;
    dec_flow = FW'(a);
    dec_timeout = 1'b1;
    resume_valid = 1'b1;
    resume_flow = FW'(a);
    resume_repin = 1'b1;
    step();
    lookup_now(a);
    if (!(lk_busy && lk_frozen && lk_port == 2'd3))
      fail("resume in the cycle of a timeout cleared it");
  endtask

  // aliasing flows after a timeout of a packet still in the fabric: the
  // next packet of the entry must stay on the kept port
  task automatic alias_reorder();
    int f0;
    f0 = 300;
    upd_valid = 1'b1;
    upd_flow = FW'(f0);
    upd_send = 1'b1;
    upd_port = 2'd0;
    step();
    upd_valid = 1'b1;
    upd_flow  = FW'(f0);
    upd_send  = 1'b1;
    upd_port  = 2'd0;
    step();
    dec_valid = 1'b1;
    dec_flow = FW'(f0);
    dec_timeout = 1'b1;
    step();
    dec_valid = 1'b1;
    dec_flow  = FW'(f0);
    step();
    resume_valid = 1'b1;
    resume_flow  = FW'(f0);
    step();
    lookup_now(f0);
    if (!lk_busy || lk_port != 2'd0)
      fail("aliased flow may move after a timeout and a plain resume");
  endtask

  // one lookup of flow f in this cycle, with whatever else is set
  task automatic look(int f);
    lk_valid = 1'b1;
    lk_flow  = FW'(f);
  endtask

  // Updates and decrements of one flow and of its word neighbours, gap cycles
  // apart, so that each one meets the one before in U1, U2, the last write or
  // the RAM. Every cycle carries a lookup of one of the flows.
  task automatic bypass_depth();
    int f;
    int n;
    f = 4 * 97 + 1;
    for (int gap = 0; gap <= 4; gap++) begin
      for (int lane_step = 0; lane_step <= 1; lane_step++) begin
        // sends, alternating between the flow and its neighbour lane
        for (int i = 0; i < 6; i++) begin
          n = (lane_step != 0 && i % 2 == 1) ? f + 1 : f;
          upd_valid = 1'b1;
          upd_flow = FW'(n);
          upd_send = 1'b1;
          upd_port = PORT_W'(i % NUM_PORTS);
          look(f);
          step();
          for (int g = 0; g < gap; g++) begin
            look(g % 2 == 0 ? f : f + 1);
            step();
          end
        end
        // decrements back, one of them with a send in the same cycle
        for (int i = 0; i < 6; i++) begin
          n = (lane_step != 0 && i % 2 == 1) ? f + 1 : f;
          dec_valid = 1'b1;
          dec_flow = FW'(n);
          if (i == 2) begin
            upd_valid = 1'b1;
            upd_flow  = FW'(n);
            upd_send  = 1'b1;
            upd_port  = PORT_W'(gap % NUM_PORTS);
          end
          if (i == 4) begin
            dec_valid = 1'b0;
          end
          look(n);
          step();
          for (int g = 0; g < gap; g++) begin
            look(g % 2 == 0 ? f + 1 : f);
            step();
          end
        end
        // what is left drains on the flow and its neighbour
        while (out_of(
            f
        ) > 0 || out_of(
            f + 1
        ) > 0) begin
          dec_valid = 1'b1;
          dec_flow  = FW'(out_of(f) > 0 ? f : f + 1);
          look(f);
          step();
        end
        look(f + 1);
        step();
      end
    end
    for (int i = 0; i < 3; i++) begin
      look(f);
      step();
    end
  endtask

  // A freeze, a timeout or a resume of a flow, then one of the others
  // gap cycles later on the same flow or on another lane of its word, while
  // the first is still in the flag write pipeline.
  task automatic flag_in_flight();
    int f;
    int other;
    f = 32 * 9 + 2;
    // a packet outstanding, so that a timeout has a decrement to take
    for (int first = 0; first < 3; first++) begin
      for (int second = 0; second < 3; second++) begin
        for (int gap = 0; gap <= 4; gap++) begin
          for (int same = 0; same <= 1; same++) begin
            other = same != 0 ? f : f + 1;
            for (int i = 0; i < 2; i++) begin
              upd_valid = 1'b1;
              upd_flow  = FW'(i == 0 ? f : other);
              upd_send  = 1'b1;
              upd_port  = PORT_W'(gap % NUM_PORTS);
              look(f);
              step();
            end
            flag_event(first, f);
            look(f);
            step();
            for (int g = 0; g < gap; g++) begin
              look(g % 2 == 0 ? f : other);
              step();
            end
            flag_event(second, other);
            look(other);
            step();
            for (int g = 0; g < 4; g++) begin
              look(g % 2 == 0 ? f : other);
              step();
            end
            // back to idle: drain, then resume with re-pin
            while (out_of(
                f
            ) > 0 || out_of(
                other
            ) > 0) begin
              dec_valid = 1'b1;
              dec_flow  = FW'(out_of(f) > 0 ? f : other);
              look(f);
              step();
            end
            resume_valid = 1'b1;
            resume_flow  = FW'(f);
            resume_repin = 1'b1;
            step();
            resume_valid = 1'b1;
            resume_flow  = FW'(other);
            resume_repin = 1'b1;
            look(f);
            step();
            look(other);
            step();
          end
        end
      end
    end
    step();
    step();
  endtask

  // 0 update freeze, 1 timeout with a decrement, 2 resume without re-pin
  task automatic flag_event(int kind, int f);
    case (kind)
      0: begin
        upd_valid  = 1'b1;
        upd_flow   = FW'(f);
        upd_freeze = 1'b1;
      end
      1: begin
        if (out_of(f) > 0) begin
          dec_valid   = 1'b1;
          dec_flow    = FW'(f);
          dec_timeout = 1'b1;
        end
      end
      default: begin
        resume_valid = 1'b1;
        resume_flow  = FW'(f);
      end
    endcase
  endtask

  // every entry is idle after the sweep
  task automatic sweep_check();
    for (int i = 0; i < 64; i++) begin
      lk_valid = 1'b1;
      lk_flow  = FW'($urandom_range(FLOWS - 1));
      step();
    end
    step();
    step();
  endtask

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // held in reset unless its test runs
  initial begin
    rst_n = 1'b0;
    idle_inputs();
  end

  task automatic run(string test, int unsigned seed);
    errors = 0;
    checks = 0;
    cycle  = 0;
    @(negedge clk);
    reset_and_sweep();
    // random RAM contents are swept: entries must read idle
    sweep_check();
    case (test)
      "ord_hazard": random_traffic(seed, 1, 30000);
      "ord_alias": random_traffic(seed, 4, 30000);
      "ord_flag_word": random_traffic(seed, 4, 30000, 1);
      "ord_count_word": random_traffic(seed, 4, 30000, 0, 1);
      "ord_bypass_depth": bypass_depth();
      "ord_flag_flight": flag_in_flight();
      "ord_timeout_keep": begin
        timeout_keep();
        alias_reorder();
      end
      "ord_reset_traffic": begin
        random_traffic(seed, 2, 2000);
        // reset in mid-traffic, then an access in the first cycle after it
        reset_and_sweep();
        lk_valid = 1'b1;
        lk_flow  = FW'(7);
        step();
        step();
        step();
        random_traffic(seed + 1, 2, 2000);
      end
      default: fail($sformatf("unknown test %s", test));
    endcase
    step();
    step();
    if (checks < 20) fail($sformatf("only %0d lookups checked", checks));
    if (test != "ord_timeout_keep" && (idle_seen < checks / 50 || busy_seen < checks / 50))
      fail($sformatf("traffic too one-sided: %0d idle and %0d busy results", idle_seen, busy_seen));
    $display("ord_tbl: %0d lookups checked, %0d busy, %0d idle, %0d frozen, %0d kept", checks,
             busy_seen, idle_seen, frozen_seen, kept_seen);
  endtask

endmodule
