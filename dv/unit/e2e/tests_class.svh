  // Ordered packets per class: allocations, decrements on o_flow_dec_cls and
  // the events that report the frees. Every ordered free must give exactly one
  // decrement of its class, ahead of or with its event.
  int cls_alloc[NUM_CLASSES];
  int cls_dec[NUM_CLASSES];
  int cls_resolved[NUM_CLASSES];
  int cls_lag_most;
  // the last op of each ID in F1, to see an ack and a timeout of one ID meet
  longint f1_ack_cycle[int];
  longint f1_tmo_cycle[int];
  int f1_ack_gen[int];
  int f1_tmo_gen[int];
  bit f1_ack_ord[int];
  bit f1_tmo_ord[int];
  int meet_ack_first;
  int meet_tmo_first;
  // acks aimed at the scan of their ID: cycle to present each, by ID
  longint aim_cycle[int];
  int aim_gen[int];
  int aimed;

  function automatic void class_clear();
    for (int c = 0; c < NUM_CLASSES; c++) begin
      cls_alloc[c] = 0;
      cls_dec[c] = 0;
      cls_resolved[c] = 0;
    end
    cls_lag_most = 0;
    f1_ack_cycle.delete();
    f1_tmo_cycle.delete();
    f1_ack_gen.delete();
    f1_tmo_gen.delete();
    f1_ack_ord.delete();
    f1_tmo_ord.delete();
    meet_ack_first = 0;
    meet_tmo_first = 0;
    aim_cycle.delete();
    aim_gen.delete();
    aimed = 0;
  endfunction

  task automatic class_sample();
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (cls_resolved[c] > cls_dec[c]) begin
        fail($sformatf("class %0d: %0d ordered frees reported, %0d class decrements", c,
                       cls_resolved[c], cls_dec[c]));
        cls_resolved[c] = cls_dec[c];
      end
      if (cls_dec[c] - cls_resolved[c] > cls_lag_most) cls_lag_most = cls_dec[c] - cls_resolved[c];
    end
    if (u_dut.u_track.f1_valid_r) begin
      int fid;
      int fgen;
      bit ord;
      fid  = int'(u_dut.u_track.f1_id_r);
      fgen = int'(u_dut.u_track.f1_gen_r);
      ord  = live.exists(fid) && live[fid].gen == fgen && live[fid].ordered;
      if (u_dut.u_track.f1_timeout_r) begin
        if (!f1_tmo_cycle.exists(fid) || f1_tmo_cycle[fid] != cycle - 1 || f1_tmo_gen[fid] != fgen)
        begin
          if (f1_ack_cycle.exists(fid) && f1_ack_gen[fid] == fgen && (ord || f1_ack_ord[fid]) &&
              cycle - f1_ack_cycle[fid] <= 3)
            meet_ack_first++;
        end
        f1_tmo_cycle[fid] = cycle;
        f1_tmo_gen[fid]   = fgen;
        f1_tmo_ord[fid]   = ord;
      end else if (fid < IDS) begin
        if (!f1_ack_cycle.exists(fid) || f1_ack_cycle[fid] != cycle - 1 || f1_ack_gen[fid] != fgen)
        begin
          if (f1_tmo_cycle.exists(fid) && f1_tmo_gen[fid] == fgen && (ord || f1_tmo_ord[fid]) &&
              cycle - f1_tmo_cycle[fid] <= 3)
            meet_tmo_first++;
        end
        f1_ack_cycle[fid] = cycle;
        f1_ack_gen[fid]   = fgen;
        f1_ack_ord[fid]   = ord;
      end
    end
  endtask

  task automatic check_classes();
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (cls_dec[c] != cls_resolved[c]) begin
        fail($sformatf("class %0d: %0d decrements for %0d ordered frees", c, cls_dec[c],
                       cls_resolved[c]));
      end
      if (inst.size() == 0 && cls_dec[c] != cls_alloc[c]) begin
        fail($sformatf("class %0d: %0d decrements for %0d ordered allocations", c, cls_dec[c],
                       cls_alloc[c]));
      end
    end
  endtask

  // Ordered IDs with a TIMEOUT of one tick. Most are acked well before it, and
  // most of the others 0 to 12 cycles ahead of the scan that times them out,
  // so that ack and timeout meet in the free pipeline in both orders. Each must decrement its class
  // exactly once.
  task automatic class_race();
    int ahead;
    reset_dut(0);
    cfg.timeout = 16'd1;
    ord_pct = 90;
    take_enable = 1'b1;
    take_pct = 40;
    pairs_per_flit = 1;
    ack_delay_min = 50;
    ack_delay_max = 400;
    ack_pct = 80;
    ahead = 28;
    for (int n = 0; n < 40000; n++) begin
      int sp;
      int x;
      @(negedge clk);
      #1;
      if (n >= 30000) take_enable = 1'b0;
      sp = int'(u_dut.u_track.scan_ptr_r);
      // an ID that will be expired when the scanner reaches it
      x  = (sp + ahead) % IDS;
      if (live.exists(x) && !aim_cycle.exists(x) && live[x].ordered &&
          cycle - live[x].alloc_cycle > 3 * TIME_TICK_CYCLES && $urandom_range(99) < 70) begin
        aim_cycle[x] = cycle + longint'($urandom_range(ahead, ahead - 12));
        aim_gen[x]   = live[x].gen;
      end
      foreach (aim_cycle[i]) begin
        if (aim_cycle[i] == cycle) begin
          schedule_ack(i, aim_gen[i], cycle);
          acks_sent++;
          aimed++;
        end
      end
      begin
        int old[$];
        foreach (aim_cycle[i]) if (aim_cycle[i] < cycle - 64) old.push_back(i);
        foreach (old[i]) begin
          aim_cycle.delete(old[i]);
          aim_gen.delete(old[i]);
        end
      end
    end
    drain(20000);
    wait_cycles(3 * TIME_TICK_CYCLES + IDS);
    if (inst.size() != 0) fail($sformatf("%0d packets neither acked nor timed out", inst.size()));
    if (stales + ack_frees != acks_sent)
      fail($sformatf("%0d stale and %0d freeing acks for %0d sent", stales, ack_frees, acks_sent));
    check_decrements();
    check_pool();
    $display("class_race: %0d acks aimed at the scan, %0d freed by ack, %0d timeouts, %0d stale",
             aimed, ack_frees, timeouts, stales);
    $display("class_race: ack and timeout of one ordered ID met in F1 %0d times ack first, %0d timeout first",
             meet_ack_first, meet_tmo_first);
    for (int c = 0; c < NUM_CLASSES; c++)
      $display("class_race: class %0d, %0d ordered allocations, %0d decrements", c, cls_alloc[c],
               cls_dec[c]);
    if (meet_ack_first < 10 || meet_tmo_first < 10)
      fail("ack and timeout of one ordered ID did not meet in the free pipeline in both orders");
  endtask
