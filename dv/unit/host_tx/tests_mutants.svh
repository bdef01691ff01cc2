  // pin prediction table of dispatch against its own model
  localparam int PIN_ENTRIES = 32;
  bit pin_check = 0;
  int pin_count[int];
  int pin_port[int];
  bit pin_dec_valid = 0;
  int pin_dec_flow = 0;
  int pin_compares = 0;
  int pin_most = 0;

  // the table sees an ordered send in the cycle its update is presented and an
  // ack or timeout a cycle after brg_e2e gives it; a flow it does not hold takes
  // no decrement
  task automatic pin_table_step();
    int seen[int];
    int valid_count;

    valid_count = 0;
    for (int i = 0; i < PIN_ENTRIES; i++) begin
      if (u_dut.u_dispatch.recent_valid_r[i]) begin
        int f;
        f = int'(u_dut.u_dispatch.recent_flow_r[i]);
        valid_count++;
        if (seen.exists(f)) fail($sformatf("pin table holds flow %0d twice", f));
        seen[f] = 1;
        if (!pin_count.exists(f)) begin
          fail($sformatf("pin table holds flow %0d, which has no packets out in the model", f));
        end else begin
          if (int'(u_dut.u_dispatch.recent_out_r[i]) != pin_count[f])
            fail($sformatf("pin table counts %0d packets out for flow %0d, model %0d",
                           u_dut.u_dispatch.recent_out_r[i], f, pin_count[f]));
          if (int'(u_dut.u_dispatch.recent_port_r[i]) != pin_port[f])
            fail($sformatf("pin table gives port %0d for flow %0d, model %0d",
                           u_dut.u_dispatch.recent_port_r[i], f, pin_port[f]));
        end
      end
    end
    if (valid_count != pin_count.size())
      fail($sformatf("pin table holds %0d flows, model %0d", valid_count, pin_count.size()));
    pin_compares++;

    if (flow_upd_valid && flow_upd_send) begin
      int f;
      f = int'(flow_upd_flow);
      if (pin_count.exists(f)) begin
        pin_count[f]++;
      end else begin
        pin_count[f] = 1;
      end
      pin_port[f] = int'(flow_upd_port);
      if (pin_count[f] > pin_most) pin_most = pin_count[f];
      if (pin_count[f] > 14)
        fail($sformatf("flow %0d has %0d packets out, past the test's range", f, pin_count[f]));
    end
    if (pin_dec_valid && pin_count.exists(pin_dec_flow)) begin
      pin_count[pin_dec_flow]--;
      if (pin_count[pin_dec_flow] == 0) begin
        pin_count.delete(pin_dec_flow);
        pin_port.delete(pin_dec_flow);
      end
    end
    pin_dec_valid = flow_dec_valid;
    pin_dec_flow  = int'(flow_dec_flow);
  endtask

  initial begin
    forever begin
      @(negedge clk);
      #3;
      if (pin_check && rst_n) pin_table_step();
    end
  end

  // ordered packets of eight flows, acked late enough that flows hold several
  // packets out
  task automatic test_pin_table();
    p_gap = 40;
    p_id = 100;
    p_evt_ready = 100;
    p_drain = 100;
    p_mismatch = 0;
    p_bad = 0;
    p_ack = 100;
    ack_delay = 16;
    pin_check = 1;
    for (int i = 0; i < 600; i++) begin
      void'(make_packet(rnd(NS), rnd(2), 1, 1 + rnd(64), 'h700 + rnd(4)));
    end
    run_until_done(40000);
    $display("pin_table: %0d cycles compared, at most %0d packets out in one flow", pin_compares,
             pin_most);
    if (pin_compares == 0 || pin_most < 2) fail("pin table never held a flow with two packets out");
  endtask

  // flow lookups only for ordered choices in S1
  bit lookup_check = 0;
  bit lookup_none = 0;  // no ordered packet can be in S1
  int lookup_count = 0;
  int lookup_choices = 0;

  initial begin
    forever begin
      @(negedge clk);
      #3;
      if (lookup_check && rst_n) begin
        if (adapt_req_valid) lookup_choices++;
        if (flow_lk_valid) begin
          lookup_count++;
          if (!adapt_req_valid) fail("flow lookup requested with no choice in S1");
          if (lookup_none) fail($sformatf("flow lookup of flow %0d for an unordered packet",
                                          flow_lk_flow));
        end
      end
    end
  end

  // mixed traffic, an idle stretch after it and then unordered traffic alone;
  // the unit document makes the S1 lookup request for ordered packets only
  task automatic test_lookup_ordered();
    int mixed_lookups;
    p_gap = 5;
    p_id = 100;
    p_evt_ready = 100;
    p_drain = 100;
    p_mismatch = 0;
    p_bad = 0;
    p_ordered = 60;
    lookup_check = 1;
    gen_random(300);
    run_until_done(100000);
    mixed_lookups = lookup_count;
    if (mixed_lookups == 0) fail("no flow lookup in the mixed part");
    lookup_none = 1;
    repeat (200) step();
    p_ordered = 0;
    gen_random(300);
    run_until_done(100000);
    $display("lookup_ordered: %0d lookups in the mixed part, %0d choices in S1 in all",
             mixed_lookups, lookup_choices);
    if (lookup_count != mixed_lookups) fail("flow lookups after the last ordered packet");
  endtask
