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

  // every ID taken back to back, none offered while all are out, freed IDs
  // offered again in the order they were freed, then a run of recycled IDs
  // taken back to back
  task automatic id_exhaust();
    int waited;
    int dry_starved;
    int most_out;
    int ids[$];
    longint span;
    reset_dut(0);
    log_ids = 1'b1;
    take_enable = 1'b1;
    waited = 0;
    while (allocs < IDS && waited < IDS + 64) begin
      @(negedge clk);
      waited++;
    end
    if (allocs != IDS) fail($sformatf("%0d IDs taken, expected %0d", allocs, IDS));
    else if (live[alloc_log[IDS-1]].alloc_cycle - live[alloc_log[0]].alloc_cycle != longint'(IDS) - 1)
      fail($sformatf("%0d IDs taken in %0d cycles", IDS,
                     live[alloc_log[IDS-1]].alloc_cycle - live[alloc_log[0]].alloc_cycle + 1));
    if (starved != 0) fail($sformatf("no ID offered in %0d cycles before the pool ran out", starved));
    most_out = max_live;
    if (most_out != IDS) fail($sformatf("%0d IDs outstanding at most, expected %0d", most_out, IDS));

    // nothing offered while every ID is out
    dry_starved = starved;
    wait_cycles(300);
    if (allocs != IDS) fail($sformatf("%0d IDs taken from an empty pool", allocs - IDS));
    if (starved - dry_starved != 300)
      fail($sformatf("ID offered in %0d of 300 cycles with none free", 300 - (starved - dry_starved)));
    check_pool();

    // freed IDs come back in the order of their frees, each with its next generation
    foreach (live[i]) ids.push_back(i);
    ids.shuffle();
    for (int i = 0; i < 40; i++) schedule_ack(ids[i], live[ids[i]].gen, cycle + 1);
    alloc_log.delete();
    waited = 0;
    while (allocs < IDS + 40 && waited < 2000) begin
      @(negedge clk);
      waited++;
    end
    wait_cycles(20);
    if (allocs != IDS + 40) fail($sformatf("%0d of 40 freed IDs taken again", allocs - IDS));
    if (alloc_log != free_log) fail("freed IDs not offered again in the order of their frees");
    check_pool();

    // freed while nothing is taken, then taken one per cycle from the recycled queue
    take_enable = 1'b0;
    ids.delete();
    foreach (live[i]) ids.push_back(i);
    ids.shuffle();
    for (int i = 0; i < 64; i++) schedule_ack(ids[i], live[ids[i]].gen, cycle + 1);
    wait_cycles(400);
    check_pool();
    free_log.delete();
    alloc_log.delete();
    take_enable = 1'b1;
    waited = 0;
    while (allocs < IDS + 104 && waited < 400) begin
      @(negedge clk);
      waited++;
    end
    if (allocs != IDS + 104) begin
      fail($sformatf("%0d of 64 freed IDs taken again", allocs - IDS - 40));
    end else begin
      span = live[alloc_log[63]].alloc_cycle - live[alloc_log[0]].alloc_cycle;
      if (span != 63) fail($sformatf("64 recycled IDs taken in %0d cycles", span + 1));
    end

    // every ID back
    take_enable = 1'b0;
    ids.delete();
    foreach (live[i]) ids.push_back(i);
    foreach (ids[i]) schedule_ack(ids[i], live[ids[i]].gen, cycle + 1 + longint'(i) / 4);
    drain(20000);
    if (inst.size() != 0) fail($sformatf("%0d packets never acked", inst.size()));
    check_decrements();
    check_pool();
    $display("id_exhaust: %0d allocated, %0d outstanding when the pool ran out", allocs, most_out);
  endtask
