  // acks free their IDs with the ACK event type disabled, and no ACK event is sent
  task automatic ack_events_off();
    int cookies[$];
    reset_dut(0);
    cfg.evt_enable[EVT_ACK] = 1'b0;
    ack_delay_min = 1200;
    ack_delay_max = 2400;
    take_pct = 50;
    take_enable = 1'b1;
    wait_cycles(1000);
    take_enable = 1'b0;
    drain(10000);
    if (ack_events != 0) fail($sformatf("%0d ACK events with the ACK type disabled", ack_events));
    if (allocs < 200) fail($sformatf("only %0d packets allocated", allocs));

    // every allocation was acked well inside the timeout
    foreach (inst[c]) cookies.push_back(c);
    foreach (cookies[i]) begin
      resolve(cookies[i], 1'b0);
      ack_frees++;
    end
    check_decrements();
    check_pool();
    $display("ack_events_off: %0d allocated and acked, %0d ACK events", allocs, ack_events);
  endtask
