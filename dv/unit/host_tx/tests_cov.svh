  // early tlast on long packets while a slow egress keeps the buffer full
  task automatic test_pad_stall();
    compliant = 0;
    p_drain = 4;
    p_gap = 0;
    p_bad = 0;
    p_mismatch = 60;
    len_mode = 2;
    n_pkts = 120;
    test_random();
  endtask

  // length and command errors while the event output is held off
  task automatic test_event_stall();
    p_evt_ready = 2;
    p_gap = 0;
    p_bad = 20;
    p_mismatch = 50;
    n_pkts = 300;
    test_random();
  endtask
