  // tag ignore masks at B. a test offers commands and messages in separate phases, each
  // phase taking effect in the engine and in the model before the next starts
  localparam int MK_SETTLE = 400;
  localparam bit [31:0] MK_ONES = 32'hFFFF_FFFF;
  localparam int MK_OVERFLOW_POSTS = 2200;
  localparam int MK_CTXS = 12;
  localparam int MK_ROUNDS = 24;

  int mk_resumes[int];

  function match_model mk_model();
    return sb.matcher[1].ref_model;
  endfunction

  function void mk_post(int ctx, bit [23:0] rank, bit [31:0] tag, bit [31:0] cookie,
                        bit any_src = 0, bit any_tag = 0, bit [31:0] mask = 0);
    env.post_cmd(1, RC_POST, 16'(ctx), rank, tag, cookie, any_src, any_tag, 0, mask);
  endfunction

  function void mk_cancel(int ctx, bit [23:0] rank, bit [31:0] tag, bit [31:0] cookie,
                          bit any_src = 0, bit any_tag = 0, bit [31:0] mask = 0);
    env.post_cmd(1, RC_CANCEL, 16'(ctx), rank, tag, cookie, any_src, any_tag, 0, mask);
  endfunction

  // every queued command taken, and the engine given time to apply it
  task mk_settle();
    int waited;
    waited = 0;
    while (waited < 200000 && (env.cmd[1].queue.size() > 0 || env.cmd[1].valid)) begin
      env.wait_cycles(10);
      waited += 10;
    end
    need(waited < 200000, "receive commands not taken");
    env.wait_cycles(MK_SETTLE);
  endtask

  // a message from A to B on one ordered class, so that B takes them in sending order
  function brg_pkt mk_msg(int ctx, bit [23:0] rank, bit [31:0] tag, int cls = 1, int len = 0);
    return message(cls, ctx, rank, tag, len, 1);
  endfunction

  // zero in want is a message to be stored, any other value the cookie it must match
  function void mk_expect(brg_pkt msgs[$], bit [31:0] want[$], string what);
    foreach (msgs[i]) begin
      if (!msgs[i].delivered) begin
        need(0, $sformatf("%s: message %0d not delivered", what, i));
        continue;
      end
      if (want[i] == 0)
        need(msgs[i].seen_status == ST_UNEXPECTED, $sformatf(
             "%s: message %0d status %0d, expected UNEXPECTED", what, i, msgs[i].seen_status));
      else
        need(msgs[i].seen_status == ST_MATCHED && msgs[i].seen_handle == want[i], $sformatf(
             "%s: message %0d status %0d handle %h, expected MATCHED with %h",
             what,
             i,
             msgs[i].seen_status,
             msgs[i].seen_handle,
             want[i]
             ));
    end
  endfunction

  // stamp of the nth MATCH event of a context at B, or all ones
  function bit [31:0] mk_match_stamp(int ctx, int nth);
    int n;
    n = 0;
    foreach (sb.ev_log[1][k]) begin
      if (sb.ev_log[1][k][127:124] != EV_MATCH || int'(sb.ev_log[1][k][15:0]) != ctx) continue;
      if (n == nth) return sb.ev_log[1][k][79:48];
      n++;
    end
    return '1;
  endfunction

  function bit [31:0] mk_match_cookie(int ctx, int nth);
    int n;
    n = 0;
    foreach (sb.ev_log[1][k]) begin
      if (sb.ev_log[1][k][127:124] != EV_MATCH || int'(sb.ev_log[1][k][15:0]) != ctx) continue;
      if (n == nth) return sb.ev_log[1][k][47:16];
      n++;
    end
    return '1;
  endfunction

  // MATCH events the model expects and B never raised, which the scoreboard does not pair
  function void mk_no_match_left();
    match_model m;
    int n;
    m = mk_model();
    n = 0;
    foreach (m.events[k]) if (m.events[k].kind == EV_MATCH) n++;
    need(n == 0, $sformatf("%0d MATCH events expected by the model never raised", n));
  endfunction

  task mk_finish();
    env.drain(100000);
    env.wait_cycles(1000);
    mk_no_match_left();
    finish();
  endtask

  // hand-off done, resume, and the context back in hardware
  task mk_resume(int ctx);
    wait_event(1, EV_HANDOFF_DONE, ctx, 1 + (mk_resumes.exists(ctx) ? mk_resumes[ctx] : 0), 20000);
    env.post_cmd(1, RC_RESUME_CTX, 16'(ctx));
    mk_resumes[ctx] = mk_resumes.exists(ctx) ? mk_resumes[ctx] + 1 : 1;
    wait_event(1, EV_RESUME_DONE, ctx, mk_resumes[ctx], 40000);
    need(event_count(1, EV_RESUME_DONE, ctx) == mk_resumes[ctx], $sformatf(
         "context %0d: no RESUME_DONE", ctx));
    env.wait_cycles(MK_SETTLE);
  endtask

  // masked posts older and younger than exact posts that the same message matches
  task mask_order();
    brg_pkt msgs[$];
    bit [31:0] want[$];
    env.bringup();
    enable_ctx(1, 70);
    env.wait_cycles(100);

    // masked older
    mk_post(70, 24'h10, 32'h1200, 32'hA100_0001, 0, 0, 32'h0000_00FF);
    mk_post(70, 24'h10, 32'h1234, 32'hA100_0002);
    mk_settle();
    msgs.push_back(mk_msg(70, 24'h10, 32'h1234));
    want.push_back(32'hA100_0001);
    msgs.push_back(mk_msg(70, 24'h10, 32'h1234));
    want.push_back(32'hA100_0002);
    env.drain(40000);

    // masked younger
    mk_post(70, 24'h10, 32'h1234, 32'hA100_0003);
    mk_post(70, 24'h10, 32'h1200, 32'hA100_0004, 0, 0, 32'h0000_00FF);
    mk_settle();
    msgs.push_back(mk_msg(70, 24'h10, 32'h1234));
    want.push_back(32'hA100_0003);
    msgs.push_back(mk_msg(70, 24'h10, 32'h1234));
    want.push_back(32'hA100_0004);
    env.drain(40000);

    // masked ANY_SOURCE, ANY_SOURCE, exact and masked, one message key for all four
    mk_post(70, 24'h0, 32'h3400, 32'hA100_0005, 1, 0, 32'h0000_00FF);
    mk_post(70, 24'h0, 32'h3456, 32'hA100_0006, 1, 0, 32'h0);
    mk_post(70, 24'h11, 32'h3456, 32'hA100_0007);
    mk_post(70, 24'h11, 32'h3000, 32'hA100_0008, 0, 0, 32'h0000_0FFF);
    mk_settle();
    for (int n = 0; n < 4; n++) begin
      msgs.push_back(mk_msg(70, 24'h11, 32'h3456));
      want.push_back(32'hA100_0005 + 32'(n));
    end
    env.drain(40000);

    // the same four posted youngest first
    mk_post(70, 24'h11, 32'h3000, 32'hA100_0009, 0, 0, 32'h0000_0FFF);
    mk_post(70, 24'h11, 32'h3456, 32'hA100_000A);
    mk_post(70, 24'h0, 32'h3456, 32'hA100_000B, 1, 0, 32'h0);
    mk_post(70, 24'h0, 32'h3400, 32'hA100_000C, 1, 0, 32'h0000_00FF);
    mk_settle();
    for (int n = 0; n < 4; n++) begin
      msgs.push_back(mk_msg(70, 24'h11, 32'h3456));
      want.push_back(32'hA100_0009 + 32'(n));
    end
    env.drain(40000);

    // a bit the mask leaves clear must be equal, and so must the rank
    mk_post(70, 24'h12, 32'h5500, 32'hA100_0010, 0, 0, 32'h0000_00F0);
    mk_settle();
    msgs.push_back(mk_msg(70, 24'h12, 32'h5501));
    want.push_back(0);
    msgs.push_back(mk_msg(70, 24'h13, 32'h55F0));
    want.push_back(0);
    msgs.push_back(mk_msg(70, 24'h12, 32'h55F0));
    want.push_back(32'hA100_0010);
    env.drain(40000);
    mk_expect(msgs, want, "mask_order");
    mk_finish();
  endtask

  // all-ones and zero masks with any_tag set and clear, against ANY_TAG and exact posts
  task mask_any_tag();
    brg_pkt msgs[$];
    bit [31:0] want[$];
    env.bringup();
    enable_ctx(1, 71);
    env.wait_cycles(100);

    // all ones with any_tag clear, ANY_TAG with zero and nonzero mask fields, then exact
    mk_post(71, 24'h20, 32'hDEAD, 32'hB100_0001, 0, 0, MK_ONES);
    mk_post(71, 24'h20, 32'h0, 32'hB100_0002, 0, 1, 32'h0);
    mk_post(71, 24'h20, 32'h77, 32'hB100_0003, 0, 1, 32'h0000_F00F);
    mk_post(71, 24'h20, 32'h77, 32'hB100_0004);
    mk_post(71, 24'h20, 32'h77, 32'hB100_0005, 0, 0, 32'h0);
    mk_settle();
    for (int n = 0; n < 5; n++) begin
      msgs.push_back(mk_msg(71, 24'h20, 32'h77));
      want.push_back(32'hB100_0001 + 32'(n));
    end
    env.drain(40000);

    // ANY_SOURCE with the mask field all ones, and with any_tag, while no header is stored
    mk_post(71, 24'h0, 32'h1, 32'hB100_000A, 1, 0, MK_ONES);
    mk_post(71, 24'h0, 32'h0, 32'hB100_000B, 1, 1, 32'h0);
    mk_settle();
    msgs.push_back(mk_msg(71, 24'h23, 32'hAAAA));
    want.push_back(32'hB100_000A);
    msgs.push_back(mk_msg(71, 24'h24, 32'hBBBB));
    want.push_back(32'hB100_000B);
    env.drain(40000);

    // a zero mask is exact
    mk_post(71, 24'h21, 32'h80, 32'hB100_0006, 0, 0, 32'h0);
    mk_settle();
    msgs.push_back(mk_msg(71, 24'h21, 32'h81));
    want.push_back(0);
    msgs.push_back(mk_msg(71, 24'h21, 32'h80));
    want.push_back(32'hB100_0006);
    env.drain(40000);

    // an exact post older than the all-ones posts
    mk_post(71, 24'h22, 32'h90, 32'hB100_0007);
    mk_post(71, 24'h22, 32'h1234_5678, 32'hB100_0008, 0, 0, MK_ONES);
    mk_post(71, 24'h22, 32'h0, 32'hB100_0009, 0, 1, 32'hFFFF_0000);
    mk_settle();
    msgs.push_back(mk_msg(71, 24'h22, 32'h90));
    want.push_back(32'hB100_0007);
    msgs.push_back(mk_msg(71, 24'h22, 32'h91));
    want.push_back(32'hB100_0008);
    msgs.push_back(mk_msg(71, 24'h22, 32'h92));
    want.push_back(32'hB100_0009);
    env.drain(40000);

    // posts against stored headers (0x21, 0x81) and the three below, in arrival order
    msgs.push_back(mk_msg(71, 24'h25, 32'h100));
    want.push_back(0);
    msgs.push_back(mk_msg(71, 24'h26, 32'h200));
    want.push_back(0);
    msgs.push_back(mk_msg(71, 24'h25, 32'h300));
    want.push_back(0);
    env.drain(40000);
    mk_post(71, 24'h25, 32'hFFFF, 32'hB100_0010, 0, 0, MK_ONES);
    mk_post(71, 24'h0, 32'h0, 32'hB100_0011, 1, 0, MK_ONES);
    mk_post(71, 24'h25, 32'h301, 32'hB100_0012, 0, 0, 32'h0);
    mk_post(71, 24'h26, 32'h0, 32'hB100_0013, 0, 1, 32'h1);
    mk_post(71, 24'h0, 32'h5, 32'hB100_0014, 1, 1, 32'h0);
    mk_settle();
    env.wait_cycles(400);
    need(event_count(1, EV_MATCH, 71) == 4, $sformatf(
         "%0d MATCH events for four posts that take stored headers", event_count(1, EV_MATCH, 71)));
    need(mk_match_stamp(71, 0) == msgs[12].seen_handle &&
         mk_match_stamp(71, 1) == msgs[7].seen_handle &&
         mk_match_stamp(71, 2) == msgs[13].seen_handle &&
         mk_match_stamp(71, 3) == msgs[14].seen_handle,
         "posts with all-ones masks took other headers than the oldest eligible");
    msgs.push_back(mk_msg(71, 24'h25, 32'h301));
    want.push_back(32'hB100_0012);
    env.drain(40000);
    mk_expect(msgs, want, "mask_any_tag");
    mk_finish();
  endtask

  // masked posts fill the ANY_TAG and both-wildcards chains, unmasked ones do not
  task mask_chain();
    bit [10:0] bin;
    env.bringup();
    enable_ctx(1, 72);
    enable_ctx(1, 73);
    env.wait_cycles(100);

    // exact posts of the rank, then 16 masked posts on the ANY_TAG chain of (72, 0x30)
    for (int n = 0; n < 3; n++) mk_post(72, 24'h30, 32'h100 + 32'(n), 32'hC100_0000 + 32'(n));
    for (int n = 0; n < 16; n++) begin
      case (n % 4)
        0: mk_post(72, 24'h30, 32'(n) << 8, 32'hC100_0010 + 32'(n), 0, 0, 32'h1);
        1: mk_post(72, 24'h30, 32'(n) << 8, 32'hC100_0010 + 32'(n), 0, 0, 32'hF0);
        2: mk_post(72, 24'h30, 32'(n) << 8, 32'hC100_0010 + 32'(n), 0, 0, MK_ONES);
        default: mk_post(72, 24'h30, 32'h0, 32'hC100_0010 + 32'(n), 0, 1, 32'h0);
      endcase
    end
    mk_settle();
    bin = match_model::bin_any_tag(16'd72, 24'h30);
    need(mk_model().posted_chain(match_model::IDX_ANY_TAG, bin) == 16,
         "the model does not hold 16 posts on the ANY_TAG chain");
    need(event_count(1, EV_HANDOFF, 72) == 0, "hand-off before the ANY_TAG chain was full");
    mk_post(72, 24'h30, 32'h7700, 32'hC100_0030, 0, 0, 32'h2);
    mk_settle();
    need(reason_of(1, 72) == 1, $sformatf(
         "masked post past a full ANY_TAG chain: hand-off reason %0d, expected 1", reason_of(1, 72)));
    need(event_count(1, EV_POST_REJECTED, 72) == 1, "masked post past a full chain not rejected");

    // ANY_SOURCE posts with mask zero, then 16 masked ANY_SOURCE posts on the both-wildcards chain
    for (int n = 0; n < 4; n++)
      mk_post(73, 24'h0, 32'h200 + 32'(n), 32'hC200_0000 + 32'(n), 1, 0, 32'h0);
    for (int n = 0; n < 16; n++)
      mk_post(73, 24'h0, 32'(n) << 12, 32'hC200_0010 + 32'(n), 1, n == 15, 32'hFF);
    mk_settle();
    bin = match_model::bin_both(16'd73);
    need(mk_model().posted_chain(match_model::IDX_BOTH, bin) == 16,
         "the model does not hold 16 posts on the both-wildcards chain");
    need(event_count(1, EV_HANDOFF, 73) == 0, "hand-off before the both-wildcards chain was full");
    mk_post(73, 24'h0, 32'h0, 32'hC200_0030, 1, 0, 32'h8000_0000);
    mk_settle();
    need(reason_of(1, 73) == 1, $sformatf(
         "masked ANY_SOURCE post past a full chain: hand-off reason %0d, expected 1", reason_of(1,
                                                                                                73)));
    need(event_count(1, EV_POST_REJECTED, 73) == 1, "ANY_SOURCE post past a full chain not rejected");
    wait_event(1, EV_HANDOFF_DONE, 72, 1, 20000);
    wait_event(1, EV_HANDOFF_DONE, 73, 1, 20000);
    mk_finish();
  endtask

  // overlapping masked posts, taken oldest first
  task mask_overlap();
    brg_pkt msgs[$];
    bit [31:0] want[$];
    env.bringup();
    enable_ctx(1, 74);
    env.wait_cycles(100);

    // all four eligible for 0x0105 from rank 0x40
    mk_post(74, 24'h40, 32'h0100, 32'hD100_0001, 0, 0, 32'h0000_00FF);
    mk_post(74, 24'h40, 32'h0005, 32'hD100_0002, 0, 0, 32'h0000_0F00);
    mk_post(74, 24'h0, 32'h0105, 32'hD100_0003, 1, 0, 32'h0000_0F0F);
    mk_post(74, 24'h40, 32'h0, 32'hD100_0004, 0, 0, 32'hFFFF_0FFF);
    mk_settle();
    for (int n = 0; n < 4; n++) begin
      msgs.push_back(mk_msg(74, 24'h40, 32'h0105));
      want.push_back(32'hD100_0001 + 32'(n));
    end
    env.drain(40000);

    // posted in the other order, 0x01FF eligible for the first and last, 0x0F05 for the middle
    mk_post(74, 24'h40, 32'h0, 32'hD100_0014, 0, 0, 32'hFFFF_0FFF);
    mk_post(74, 24'h0, 32'h0105, 32'hD100_0013, 1, 0, 32'h0000_0F0F);
    mk_post(74, 24'h40, 32'h0005, 32'hD100_0012, 0, 0, 32'h0000_0F00);
    mk_post(74, 24'h40, 32'h0100, 32'hD100_0011, 0, 0, 32'h0000_00FF);
    mk_settle();
    msgs.push_back(mk_msg(74, 24'h40, 32'h01FF));
    want.push_back(32'hD100_0014);
    msgs.push_back(mk_msg(74, 24'h40, 32'h01FF));
    want.push_back(32'hD100_0011);
    msgs.push_back(mk_msg(74, 24'h40, 32'h0F05));
    want.push_back(32'hD100_0013);
    msgs.push_back(mk_msg(74, 24'h40, 32'h0F05));
    want.push_back(32'hD100_0012);
    msgs.push_back(mk_msg(74, 24'h41, 32'h1005));
    want.push_back(0);
    env.drain(40000);

    // the stored header is taken by the one post of three whose mask covers the difference
    mk_post(74, 24'h41, 32'h1000, 32'hD100_0021, 0, 0, 32'h0000_00F0);
    mk_post(74, 24'h0, 32'h0005, 32'hD100_0022, 1, 0, 32'h0000_0F00);
    mk_post(74, 24'h0, 32'h1004, 32'hD100_0023, 1, 0, 32'h0000_0003);
    mk_settle();
    need(event_count(1, EV_MATCH, 74) == 1 && mk_match_cookie(74, 0) == 32'hD100_0023 &&
         mk_match_stamp(74, 0) == msgs[msgs.size()-1].seen_handle,
         "the overlapping posts did not leave the header to the third post");
    mk_expect(msgs, want, "mask_overlap");
    mk_finish();
  endtask

  // masked posts against stored headers of which only the later ones are eligible
  task mask_unexp();
    brg_pkt msgs[$];
    bit [31:0] want[$];
    env.bringup();
    enable_ctx(1, 75);
    env.wait_cycles(100);
    msgs.push_back(mk_msg(75, 24'h50, 32'h100));
    msgs.push_back(mk_msg(75, 24'h50, 32'h200));
    msgs.push_back(mk_msg(75, 24'h51, 32'h305));
    msgs.push_back(mk_msg(75, 24'h50, 32'h301));
    msgs.push_back(mk_msg(75, 24'h50, 32'h302));
    for (int n = 0; n < 5; n++) want.push_back(0);
    env.drain(40000);

    // the ANY_TAG walk, two age-list walks, and a post that finds nothing
    mk_post(75, 24'h50, 32'h300, 32'hE100_0001, 0, 0, 32'h0000_000F);
    mk_post(75, 24'h0, 32'h300, 32'hE100_0002, 1, 0, 32'h0000_000F);
    mk_post(75, 24'h0, 32'h300, 32'hE100_0003, 1, 0, 32'h0000_000F);
    mk_post(75, 24'h50, 32'h0, 32'hE100_0004, 0, 0, 32'h0000_00F0);
    mk_settle();
    need(event_count(1, EV_MATCH, 75) == 3, $sformatf(
         "%0d MATCH events for three masked posts with eligible headers", event_count(1, EV_MATCH,
                                                                                     75)));
    need(mk_match_cookie(75, 0) == 32'hE100_0001 && mk_match_stamp(75, 0) == msgs[3].seen_handle,
         "masked post took another header than the first eligible on the ANY_TAG chain");
    need(mk_match_cookie(75, 1) == 32'hE100_0002 && mk_match_stamp(75, 1) == msgs[2].seen_handle,
         "masked ANY_SOURCE post took another header than the first eligible on the age list");
    need(mk_match_cookie(75, 2) == 32'hE100_0003 && mk_match_stamp(75, 2) == msgs[4].seen_handle,
         "masked ANY_SOURCE post took another header than the last eligible on the age list");
    msgs.push_back(mk_msg(75, 24'h50, 32'h0F0));
    want.push_back(32'hE100_0004);
    msgs.push_back(mk_msg(75, 24'h50, 32'h0F0));
    want.push_back(0);
    env.drain(40000);
    mk_expect(msgs, want, "mask_unexp");
    mk_finish();
  endtask

  // n stored headers of distinct ranks and tags, with tag 0x5000 at position eligible_at
  task mk_fill_age(int ctx, int n, int eligible_at, ref brg_pkt msgs[$]);
    for (int k = 0; k < n; k++)
      msgs.push_back(mk_msg(ctx, 24'h600 + 24'(k), k == eligible_at ? 32'h5000 : 32'h1000 + 32'(k)));
    env.drain(60000);
  endtask

  // masked ANY_SOURCE posts over age lists at and past AGE_WALK_LIMIT
  task mask_age_walk();
    brg_pkt msgs[$];
    brg_pkt late[$];
    bit [31:0] want[$];
    env.bringup();
    for (int c = 76; c <= 80; c++) enable_ctx(1, c);
    env.wait_cycles(100);
    mk_fill_age(76, 16, 15, msgs);
    mk_fill_age(77, 17, -1, msgs);
    mk_fill_age(78, 17, 16, msgs);
    mk_fill_age(79, 20, 3, msgs);
    mk_fill_age(80, 20, -1, msgs);
    need(count_status(msgs, ST_UNEXPECTED) == 90, $sformatf(
         "%0d of 90 headers stored", count_status(msgs, ST_UNEXPECTED)));

    // exactly AGE_WALK_LIMIT headers: walked to the end, stored or matched at the last
    mk_post(76, 24'h0, 32'h7000, 32'hF100_0001, 1, 0, 32'h0000_000F);
    mk_post(76, 24'h0, 32'h5000, 32'hF100_0002, 1, 0, 32'h0000_000F);

    // one header more and none eligible in the first AGE_WALK_LIMIT: hand-off reason 4
    mk_post(77, 24'h0, 32'h7000, 32'hF100_0003, 1, 0, 32'h0000_000F);
    mk_post(78, 24'h0, 32'h5000, 32'hF100_0004, 1, 0, 32'h0000_000F);

    // past the limit with an eligible header early, and all-ones masks that take the head
    mk_post(79, 24'h0, 32'h5000, 32'hF100_0005, 1, 0, 32'h0000_000F);
    mk_post(80, 24'h0, 32'h7000, 32'hF100_0006, 1, 0, MK_ONES);
    mk_post(80, 24'h0, 32'h7000, 32'hF100_0007, 1, 1, 32'h0000_000F);
    mk_settle();
    env.wait_cycles(400);

    need(event_count(1, EV_MATCH, 76) == 1 && mk_match_cookie(76, 0) == 32'hF100_0002 &&
         mk_match_stamp(76, 0) == msgs[15].seen_handle,
         "the post eligible for the sixteenth header did not take it");
    need(reason_of(1, 76) < 0, "hand-off at an age list of AGE_WALK_LIMIT headers");
    need(reason_of(1, 77) == 4 && event_count(1, EV_POST_REJECTED, 77) == 1, $sformatf(
         "age walk past the limit with no eligible header: reason %0d, %0d rejections",
         reason_of(1, 77),
         event_count(1, EV_POST_REJECTED, 77)
         ));
    need(reason_of(1, 78) == 4 && event_count(1, EV_POST_REJECTED, 78) == 1, $sformatf(
         "age walk past the limit with only the seventeenth eligible: reason %0d, %0d rejections",
         reason_of(1, 78),
         event_count(1, EV_POST_REJECTED, 78)
         ));
    need(reason_of(1, 79) < 0 && event_count(1, EV_MATCH, 79) == 1 &&
         mk_match_stamp(79, 0) == msgs[16+17+17+3].seen_handle,
         "masked post past the limit with the fourth header eligible did not take it");
    need(reason_of(1, 80) < 0 && event_count(1, EV_MATCH, 80) == 2 &&
         mk_match_stamp(80, 0) == msgs[16+17+17+20].seen_handle &&
         mk_match_stamp(80, 1) == msgs[16+17+17+20+1].seen_handle,
         "all-ones ANY_SOURCE posts did not take the head of the age list");

    // the stored post of 76 matches, and 77 works again after its resume
    late.push_back(mk_msg(76, 24'h999, 32'h7003));
    want.push_back(32'hF100_0001);
    env.drain(40000);
    mk_resume(77);
    mk_resume(78);
    mk_post(77, 24'h0, 32'h7000, 32'hF100_0008, 1, 0, 32'h0000_000F);
    mk_settle();
    late.push_back(mk_msg(77, 24'h998, 32'h700C));
    want.push_back(32'hF100_0008);
    env.drain(40000);
    mk_expect(late, want, "mask_age_walk");
    mk_finish();
  endtask

  // an age walk cut while the post's chain is also full gives reason 4
  task mask_age_first();
    brg_pkt msgs[$];
    env.bringup();
    enable_ctx(1, 83);
    env.wait_cycles(100);
    for (int n = 0; n < 16; n++)
      mk_post(83, 24'h0, 32'hC000_0000 | 32'(n) << 8, 32'hAD00_0000 + 32'(n), 1, 0,
              32'h0000_000F);
    mk_settle();
    need(mk_model().posted_chain(match_model::IDX_BOTH, match_model::bin_both(16'd83)) == 16,
         "the model does not hold 16 posts on the both-wildcards chain");
    mk_fill_age(83, 17, -1, msgs);
    need(count_status(msgs, ST_UNEXPECTED) == 17, $sformatf(
         "%0d of 17 headers stored", count_status(msgs, ST_UNEXPECTED)));
    mk_post(83, 24'h0, 32'h7000, 32'hAD00_0010, 1, 0, 32'h0000_000F);
    mk_settle();
    need(reason_of(1, 83) == 4 && event_count(1, EV_POST_REJECTED, 83) == 1, $sformatf(
         "age walk cut with a full chain: reason %0d, %0d rejections",
         reason_of(1, 83),
         event_count(1, EV_POST_REJECTED, 83)
         ));
    wait_event(1, EV_HANDOFF_DONE, 83, 1, 20000);
    mk_finish();
  endtask

  // cancels that name masked posts by their effective mask
  task mask_cancel();
    brg_pkt msgs[$];
    bit [31:0] want[$];
    int done;
    int miss;
    env.bringup();
    enable_ctx(1, 81);
    env.wait_cycles(100);

    // a masked post named with other bits under the mask, and misses on mask, tag, any_tag, rank
    mk_post(81, 24'h60, 32'h4400, 32'hAB00_0001, 0, 0, 32'h0000_00FF);
    mk_post(81, 24'h60, 32'h4400, 32'hAB00_0002, 0, 0, 32'h0000_00FF);
    mk_post(81, 24'h0, 32'h10, 32'hAB00_0007, 1, 0, 32'h0000_0003);
    mk_post(81, 24'h0, 32'h20, 32'hAB00_0008, 1, 0, 32'h0000_0003);
    mk_settle();
    mk_cancel(81, 24'h60, 32'h44AB, 32'hAB00_0001, 0, 0, 32'h0000_00FF);
    mk_cancel(81, 24'h60, 32'h4400, 32'hAB00_0002, 0, 0, 32'h0000_000F);
    mk_cancel(81, 24'h60, 32'h4400, 32'hAB00_0002, 0, 0, 32'h0);
    mk_cancel(81, 24'h60, 32'h4400, 32'hAB00_0002, 0, 1, 32'h0);
    mk_cancel(81, 24'h60, 32'h4500, 32'hAB00_0002, 0, 0, 32'h0000_00FF);
    mk_cancel(81, 24'h61, 32'h4400, 32'hAB00_0002, 0, 0, 32'h0000_00FF);
    mk_cancel(81, 24'h77, 32'h13, 32'hAB00_0007, 1, 0, 32'h0000_0003);
    mk_cancel(81, 24'h60, 32'h20, 32'hAB00_0008, 0, 0, 32'h0000_0003);
    mk_settle();
    need(event_count(1, EV_CANCEL_DONE, 81) == 2 && event_count(1, EV_CANCEL_MISS, 81) == 6,
         $sformatf(
         "masked cancels: %0d done and %0d missed, expected 2 and 6",
         event_count(1, EV_CANCEL_DONE, 81),
         event_count(1, EV_CANCEL_MISS, 81)
         ));

    // ANY_TAG posted with a zero mask field, and all-ones masks named either way
    mk_post(81, 24'h62, 32'h0, 32'hAB00_0003, 0, 1, 32'h0);
    mk_post(81, 24'h62, 32'h55, 32'hAB00_0004, 0, 0, MK_ONES);
    mk_post(81, 24'h62, 32'h0, 32'hAB00_0005, 0, 1, 32'h0);
    mk_post(81, 24'h62, 32'h0, 32'hAB00_0006, 0, 1, 32'h0);
    mk_settle();
    mk_cancel(81, 24'h62, 32'h0, 32'hAB00_0003, 0, 1, 32'h0000_1234);
    mk_cancel(81, 24'h62, 32'h99, 32'hAB00_0004, 0, 1, 32'h0);
    mk_cancel(81, 24'h62, 32'h0, 32'hAB00_0005, 0, 0, MK_ONES);
    mk_cancel(81, 24'h62, 32'h0, 32'hAB00_0006, 0, 0, 32'h0);
    mk_cancel(81, 24'h62, 32'h0, 32'hAB00_0006, 0, 0, 32'h7FFF_FFFF);
    mk_settle();
    done = event_count(1, EV_CANCEL_DONE, 81);
    miss = event_count(1, EV_CANCEL_MISS, 81);
    need(done == 5 && miss == 8, $sformatf(
         "all-ones cancels: %0d done and %0d missed in all, expected 5 and 8", done, miss));

    // a cancel of each any_src and mask kind for a cookie never posted
    for (int k = 0; k < 8; k++)
      mk_cancel(81, 24'h60, 32'h4400, 32'hAB00_00FF, k / 4 == 1, k % 4 == 3,
                k % 4 == 0 ? 32'h0 : k % 4 == 1 ? 32'h0000_0FF0 : MK_ONES);
    mk_settle();
    need(event_count(1, EV_CANCEL_MISS, 81) == 16, "cancels of a cookie never posted did not miss");

    // what is left: the post missed by every cancel, the ANY_SOURCE post with the wrong rank,
    // and the ANY_TAG post named with other masks
    msgs.push_back(mk_msg(81, 24'h60, 32'h44CD));
    want.push_back(32'hAB00_0002);
    msgs.push_back(mk_msg(81, 24'h60, 32'h44CD));
    want.push_back(0);
    msgs.push_back(mk_msg(81, 24'h63, 32'h11));
    want.push_back(0);
    msgs.push_back(mk_msg(81, 24'h63, 32'h22));
    want.push_back(32'hAB00_0008);
    msgs.push_back(mk_msg(81, 24'h62, 32'hFEED));
    want.push_back(32'hAB00_0006);
    msgs.push_back(mk_msg(81, 24'h62, 32'hFEED));
    want.push_back(0);
    env.drain(40000);
    mk_expect(msgs, want, "mask_cancel");
    mk_finish();
  endtask

  // one message per post, eligible for that post only, sent in one burst. the rate is the
  // decisions between the first and the last header beat at B over the cycles of that
  // span in which some message had reached B and was not yet ejected
  task mk_burst(brg_pkt msgs[$], output real rate, output int worst);
    longint first_head;
    longint last_eject;
    longint first_eject;
    int starved;
    env.drain(100000);
    first_head = -1;
    first_eject = -1;
    last_eject = -1;
    worst = 0;
    foreach (msgs[i]) begin
      if (!msgs[i].delivered) continue;
      if (first_head < 0 || msgs[i].t_rx_head < first_head) first_head = msgs[i].t_rx_head;
      if (first_eject < 0 || msgs[i].t_eject < first_eject) first_eject = msgs[i].t_eject;
      if (msgs[i].t_eject > last_eject) last_eject = msgs[i].t_eject;
      if (int'(msgs[i].t_eject - msgs[i].t_rx_head) > worst)
        worst = int'(msgs[i].t_eject - msgs[i].t_rx_head);
    end
    need(count_status(msgs, ST_MATCHED) == msgs.size(), $sformatf(
         "%0d of %0d burst messages matched", count_status(msgs, ST_MATCHED), msgs.size()));
    starved = 0;
    for (longint t = first_eject; t < last_eject; t++) begin
      bit waiting;
      waiting = 0;
      foreach (msgs[i]) if (msgs[i].t_rx_head <= t && msgs[i].t_eject > t) waiting = 1;
      if (!waiting) starved++;
    end
    rate = (last_eject > first_eject + longint'(starved)) ?
        real'(msgs.size() - 1) / real'(last_eject - first_eject - longint'(starved)) : 0.0;
    $display(
        "%s: %0d messages, first header flit at B cycle %0d, header beats from %0d to %0d, %0d cycles with none waiting",
        name, msgs.size(), first_head, first_eject, last_eject, starved);
  endtask

  // latency of single matched messages, from the header flit at B to the header beat
  task mk_single(int ctx, bit [23:0] rank, bit [31:0] tag, bit [31:0] cookie, int n,
                 inout int worst);
    brg_pkt p;
    bit [511:0] head;
    int lat;
    env.ej[1].header_beats.delete();
    env.ej[1].header_cycles.delete();
    p = env.send_cmd(0, n % 2, env.cmd_of(1, n % 4, 0, 64 * (n % 8), OPC_MSG, 16'(ctx), rank, tag));
    env.drain(20000);
    env.wait_cycles(100);
    need(p.delivered && p.t_rx_head != 0 && env.ej[1].header_beats.size() == 1, $sformatf(
         "message %0d not delivered alone", n));
    if (!p.delivered || p.t_rx_head == 0 || env.ej[1].header_beats.size() != 1) return;
    head = env.ej[1].header_beats[0];
    need(head[258:256] == ST_MATCHED && head[290:259] == cookie, $sformatf(
         "message %0d status %0d handle %h, expected MATCHED with %h",
         n,
         head[258:256],
         head[290:259],
         cookie
         ));
    lat = int'(env.ej[1].header_cycles[0] - p.t_rx_head);
    $display("%s: message %0d to context %0d, header flit cycle %0d, header beat cycle %0d, %0d cycles",
             name, n, ctx, p.t_rx_head, env.ej[1].header_cycles[0], lat);
    if (lat > worst) worst = lat;
  endtask

  // matched latency with masked ANY_SOURCE posts over an age list of 2 and a chain of 2
  task mask_lat();
    bit [31:0] status;
    bit [10:0] bin;
    brg_pkt msgs[$];
    int worst;
    env.bringup();
    env.ej[1].log_headers = 1;
    enable_ctx(1, 82, 32'd1000);
    env.wait_cycles(100);
    msgs.push_back(mk_msg(82, 24'h700, 32'h00A0_0000));
    msgs.push_back(mk_msg(82, 24'h700, 32'h00B0_0000));
    env.drain(20000);
    need(count_status(msgs, ST_UNEXPECTED) == 2, "two headers not stored");
    mk_post(82, 24'h0, 32'hF000_0000, 32'hE200_0000, 1, 0, 32'h0000_00FF);
    bin = match_model::bin_both(16'd82);
    worst = 0;
    for (int n = 0; n < 8; n++) begin
      bit [31:0] cookie;
      cookie = 32'hE200_0010 + 32'(n);
      mk_post(82, 24'h0, 32'h0005_A500, cookie, 1, 0, 32'h0000_00FF);
      mk_settle();
      env.read_ok(1, R_STORE_STATUS, status);
      need(int'(status[13:0]) == 8190 && int'(status[29:16]) == 8190, $sformatf(
           "store status %h before message %0d, expected 8,190 free posted and unexpected",
           status,
           n
           ));
      need(mk_model().posted_chain(match_model::IDX_BOTH, bin) == 2 &&
           mk_model().live_headers(82) == 2, "the model does not hold a chain and an age list of 2");
      mk_single(82, 24'h321 + 24'(n), 32'h0005_A500 | 32'(n * 29), cookie, n, worst);
    end
    need(sb.ev_count[1][EV_HANDOFF] == 0 && sb.ev_count[1][EV_MATCH] == 0,
         "a post took a header or the context was handed off");
    $display("%s: worst %0d cycles over 8 messages at a chain and an age list of 2 (target 16)",
             name, worst);
    need(worst <= 16, $sformatf("matched ejection latency %0d above 16", worst));
    mk_finish();
  endtask

  // match rate over 64 contexts, two masked ANY_SOURCE posts each over an age list of 1
  task mask_rate();
    int worst;
    int worst_all;
    real rate;
    real low;
    int used[bit [10:0]];
    env.bringup();
    env.fab.min_delay = 40;
    env.fab.max_delay = 40;
    env.evt[1].ready_pct = 100;
    for (int c = 128; c < 192; c++) enable_ctx(1, c);
    env.wait_cycles(200);
    for (int c = 128; c < 192; c++) begin
      bit [10:0] bin;
      bin = match_model::bin_both(16'(c));
      used[bin] = used.exists(bin) ? used[bin] + 1 : 1;
      void'(mk_msg(c, 24'h800, 32'hFFFF_0000 + 32'(c)));
    end
    need(used.num() == 64, "two of the 64 contexts share a both-wildcards bin");
    env.drain(60000);
    low = 1.0;
    worst_all = 0;
    for (int round = 0; round < 4; round++) begin
      brg_pkt msgs[$];
      for (int c = 128; c < 192; c++)
        for (int j = 0; j < 2; j++)
          mk_post(c, 24'h0, {8'(round), 8'(j), 8'(c), 8'h0}, {16'hAC00, 8'(c), 6'(round), 2'(j)}, 1,
                  0, 32'h0000_00FF);
      mk_settle();
      for (int c = 128; c < 192; c++)
        need(mk_model().posted_chain(match_model::IDX_BOTH, match_model::bin_both(16'(c))) == 2 &&
             mk_model().live_headers(c) == 1, $sformatf(
             "context %0d: chain or age list other than 2 and 1", c));
      for (int k = 0; k < 128; k++) begin
        int c;
        int j;
        c = 128 + (k * 37) % 64;
        j = k / 64;
        msgs.push_back(env.send_cmd(0, k % 2, env.cmd_of(1, $urandom_range(3), 0, 0, OPC_MSG, 16'(c),
                                                          24'($urandom), {8'(round), 8'(j), 8'(c),
                                                                          8'($urandom)})));
      end
      mk_burst(msgs, rate, worst);
      $display("%s: round %0d, %0.3f decisions per cycle (target 0.25), worst latency %0d cycles",
               name, round, rate, worst);
      if (rate < low) low = rate;
      if (worst > worst_all) worst_all = worst;
    end
    need(sb.ev_count[1][EV_HANDOFF] == 0 && sb.ev_count[1][EV_MATCH] == 0,
         "a post took a header or a context was handed off");
    $display("%s: lowest rate %0.3f decisions per cycle over 4 rounds of 128, worst latency %0d cycles",
             name, low, worst_all);
    need(low >= 0.25, $sformatf("match rate %0.3f below one decision per 4 cycles", low));
    mk_finish();
  endtask

  // more than 2,048 masked posts on the ANY_TAG index with chains of at most 2: rate and latency
  task mask_overflow();
    int filled[bit [10:0]];
    int post_ctx[$];
    bit [23:0] post_rank[$];
    bit [31:0] post_tag[$];
    bit [31:0] post_cookie[$];
    bit taken[int];
    bit [31:0] status;
    int worst;
    int worst_burst;
    real rate;
    real low;
    env.bringup();
    env.ej[1].log_headers = 1;
    env.fab.min_delay = 40;
    env.fab.max_delay = 40;
    env.evt[1].ready_pct = 100;
    for (int c = 128; c < 192; c++) enable_ctx(1, c);
    env.wait_cycles(200);

    // ranks chosen so that no ANY_TAG bin holds more than two posts
    for (int n = 0; n < MK_OVERFLOW_POSTS; n++) begin
      int c;
      bit [23:0] rank;
      bit [10:0] bin;
      c = 128 + n % 64;
      do begin
        rank = 24'($urandom);
        bin  = match_model::bin_any_tag(16'(c), rank);
      end while (filled.exists(bin) && filled[bin] >= 2);
      filled[bin] = filled.exists(bin) ? filled[bin] + 1 : 1;
      post_ctx.push_back(c);
      post_rank.push_back(rank);
      post_tag.push_back($urandom & 32'hFFFF_FF00);
      post_cookie.push_back(32'hB000_0000 + 32'(n));
      mk_post(c, rank, post_tag[n], post_cookie[n], 0, 0, 32'h0000_00FF);
    end
    mk_settle();
    env.read_ok(1, R_STORE_STATUS, status);
    need(int'(status[13:0]) == 8192 - MK_OVERFLOW_POSTS, $sformatf(
         "%0d free posted entries after %0d masked posts", status[13:0], MK_OVERFLOW_POSTS));
    need(sb.ev_count[1][EV_HANDOFF] == 0, "a context was handed off while posting");

    // latency of eight single messages
    worst = 0;
    for (int n = 0; n < 8; n++) begin
      int k;
      k = n * 263;
      taken[k] = 1;
      mk_single(post_ctx[k], post_rank[k], post_tag[k] | 32'(n), post_cookie[k], n, worst);
    end
    $display("%s: worst %0d cycles over 8 messages with %0d masked posts (target 16)", name, worst,
             MK_OVERFLOW_POSTS);
    need(worst <= 16, $sformatf("matched ejection latency %0d above 16", worst));

    // four bursts of 128 messages, each eligible for one post only
    low = 1.0;
    for (int round = 0; round < 4; round++) begin
      brg_pkt msgs[$];
      for (int j = 0; j < 128; j++) begin
        int k;
        do k = $urandom_range(MK_OVERFLOW_POSTS - 1); while (taken.exists(k));
        taken[k] = 1;
        msgs.push_back(env.send_cmd(0, j % 2, env.cmd_of(1, $urandom_range(3), 0, 0, OPC_MSG,
                                                          16'(post_ctx[k]), post_rank[k],
                                                          post_tag[k] | 32'($urandom_range(255)))));
      end
      mk_burst(msgs, rate, worst_burst);
      $display("%s: round %0d, %0.3f decisions per cycle (target 0.25), worst latency %0d cycles",
               name, round, rate, worst_burst);
      if (rate < low) low = rate;
    end
    $display("%s: lowest rate %0.3f decisions per cycle over 4 rounds of 128 with %0d masked posts",
             name, low, MK_OVERFLOW_POSTS);
    need(low >= 0.25, $sformatf("match rate %0.3f below one decision per 4 cycles", low));
    need(sb.ev_count[1][EV_HANDOFF] == 0, "a context was handed off");
    mk_finish();
  endtask

  // random posts, cancels and messages with masks over MK_CTXS contexts, in alternate phases
  task mask_random();
    int ctxs[MK_CTXS];
    bit [23:0] ranks[MK_CTXS][3];
    bit [31:0] bases[MK_CTXS][3];
    bit [31:0] masks[10];
    rcmd_t issued[bit [31:0]];
    bit [31:0] cookie;
    brg_pkt msgs[$];
    int planned[int];
    int posts;
    int masked;
    int cancels;
    int age_cuts;
    int deep;
    env.bringup();
    masks = '{32'h0, 32'h0, 32'h0, 32'hF, 32'hF0, 32'hFF, 32'h3, 32'h100, 32'hFFFF_FF00, MK_ONES};
    for (int i = 0; i < MK_CTXS; i++) begin
      ctxs[i] = 200 + i;
      for (int k = 0; k < 3; k++) begin
        ranks[i][k] = 24'($urandom);
        bases[i][k] = $urandom & 32'hFFFF_FE00;
      end
      enable_ctx(1, ctxs[i]);
    end
    env.wait_cycles(200);
    cookie = 32'h7000_0000;
    posts = 0;
    masked = 0;
    cancels = 0;

    deep = -1;
    for (int round = 0; round < MK_ROUNDS; round++) begin
      match_model m;
      int deep_prev;
      m = mk_model();
      deep_prev = deep;
      deep = (round % 6 == 4) ? int'($urandom_range(MK_CTXS - 1)) : -1;

      // handed-off contexts come back first
      for (int i = 0; i < MK_CTXS; i++)
        if (m.state_of(ctxs[i]) == match_model::CTX_HANDED_OFF) mk_resume(ctxs[i]);

      // commands
      planned.delete();
      for (int i = 0; i < MK_CTXS; i++) begin
        int c;
        c = ctxs[i];
        if (m.state_of(c) != match_model::CTX_ON) continue;
        for (int n = $urandom_range(4); n > 0; n--) begin
          if ($urandom_range(9) < 7 || m.live_posts(c) == 0) begin
            rcmd_t r;
            int index;
            bit [10:0] bin;
            r.op = RC_POST;
            r.ctx = 16'(c);
            r.any_src = $urandom_range(9) < 3;
            r.any_tag = $urandom_range(9) == 0;
            r.mask = masks[$urandom_range(9)];
            if ($urandom_range(9) == 0) r.mask = $urandom & $urandom;
            r.rank = ranks[i][$urandom_range(2)];
            r.tag = bases[i][$urandom_range(2)] ^ ($urandom & 32'h1FF);
            r.cookie = cookie++;
            index = match_model::post_index(r.any_src, r.any_tag, r.mask);
            bin = match_model::post_bin(r.ctx, r.rank, r.any_src, r.tag, r.any_tag, r.mask);
            if (!planned.exists(index * 2048 + int'(bin))) planned[index*2048+int'(bin)] = 0;
            if (m.posted_chain(index, bin) + planned[index*2048+int'(bin)] >= 14 ||
                m.live_posts(c) >= 12)
              continue;
            planned[index*2048+int'(bin)]++;
            issued[r.cookie] = r;
            posts++;
            if (r.any_tag || r.mask != 0) masked++;
            mk_post(c, r.rank, r.tag, r.cookie, r.any_src, r.any_tag, r.mask);
          end else begin
            rcmd_t r;
            r = issued[m.posts[c][$urandom_range(m.posts[c].size() - 1)].cookie];
            r.tag = r.tag ^ ($urandom & (r.any_tag ? MK_ONES : r.mask));
            if (r.any_src) r.rank = 24'($urandom);
            case ($urandom_range(9))
              0: r.mask = r.mask ^ (32'h1 << $urandom_range(31));
              1: r.any_tag = !r.any_tag;
              2: r.any_src = !r.any_src;
              3: r.rank = r.rank + 24'd1;
              4: r.tag = r.tag ^ (32'h1 << $urandom_range(8));
              5: r.cookie = r.cookie ^ 32'h0100_0000;
              default: ;
            endcase
            cancels++;
            mk_cancel(c, r.rank, r.tag, r.cookie, r.any_src, r.any_tag, r.mask);
          end
        end
        // a masked ANY_SOURCE post over the long age list of the last message phase
        if (i == deep_prev) begin
          bit [31:0] tag;
          tag = $urandom;
          issued[cookie] = '{repin: 0, any_src: 1, any_tag: 0, ctx: 16'(c), rank: 24'h0, tag: tag,
                             cookie: cookie, op: RC_POST, mask: 32'h0000_000F};
          mk_post(c, 24'h0, tag, cookie, 1, 0, 32'h0000_000F);
          cookie++;
        end
      end
      mk_settle();

      // messages, one ordered class per context
      planned.delete();
      for (int i = 0; i < MK_CTXS; i++) begin
        int c;
        int count;
        c = ctxs[i];
        count = (i == deep) ? 18 : $urandom_range(5);
        for (int n = 0; n < count; n++) begin
          bit [23:0] rank;
          bit [31:0] tag;
          bit [10:0] key_bins[3];
          bit fits;
          rank = (i == deep || $urandom_range(9) == 0) ? 24'($urandom) : ranks[i][$urandom_range(2)];
          tag = bases[i][$urandom_range(2)] ^ ($urandom & 32'h1FF);

          // half of the others aimed at a live post, with random bits under its mask
          if (i != deep && m.live_posts(c) > 0 && $urandom_range(1) == 0) begin
            match_model::post_t p;
            p = m.posts[c][$urandom_range(m.live_posts(c) - 1)];
            if (!p.any_src) rank = p.rank;
            tag = p.tag | ($urandom & p.mask);
          end
          key_bins[0] = match_model::bin_exact(16'(c), rank, tag);
          key_bins[1] = match_model::bin_any_src(16'(c), tag);
          key_bins[2] = match_model::bin_any_tag(16'(c), rank);
          fits = m.live_headers(c) + n < 22;
          for (int k = 0; k < 3; k++) begin
            if (!planned.exists(k * 2048 + int'(key_bins[k]))) planned[k*2048+int'(key_bins[k])] = 0;
            if (m.unexp_chain(k, key_bins[k]) + planned[k*2048+int'(key_bins[k])] >= 14) fits = 0;
          end
          if (!fits) continue;
          for (int k = 0; k < 3; k++) planned[k*2048+int'(key_bins[k])]++;
          msgs.push_back(mk_msg(c, rank, tag, c % 4));
        end
      end
      env.drain(100000);
      $display("%s: round %0d, %0d posts (%0d masked), %0d cancels, %0d messages", name, round,
               posts, masked, cancels, msgs.size());
    end

    // every count below is raised by B and paired by the scoreboard with the model
    age_cuts = 0;
    foreach (sb.ev_log[1][k])
      if (sb.ev_log[1][k][127:124] == EV_HANDOFF && sb.ev_log[1][k][19:16] == 4'd4) age_cuts++;
    $display("%s: %0d MATCH, %0d CANCEL_DONE, %0d CANCEL_MISS, %0d age walk hand-offs, %0d of %0d messages matched",
             name, sb.ev_count[1][EV_MATCH], sb.ev_count[1][EV_CANCEL_DONE],
             sb.ev_count[1][EV_CANCEL_MISS], age_cuts, count_status(msgs, ST_MATCHED), msgs.size());
    need(masked >= 100 && msgs.size() >= 300, "too few masked posts or messages offered");
    need(count_status(msgs, ST_MATCHED) >= 50 && count_status(msgs, ST_UNEXPECTED) >= 50,
         "too few messages matched or stored");
    need(sb.ev_count[1][EV_MATCH] >= 20, "too few posts took stored headers");
    need(sb.ev_count[1][EV_CANCEL_DONE] >= 5 && sb.ev_count[1][EV_CANCEL_MISS] >= 5,
         "too few cancels done or missed");
    need(age_cuts >= 1, "no age walk hand-off");
    mk_finish();
  endtask

  // B reset in mid-traffic while masked posts are live and more are queued
  task mask_reset();
    brg_axil_req first;
    brg_pkt msgs[$];
    bit [31:0] want[$];
    bit [31:0] status;
    env.timeout_ticks = 8;
    env.bringup();
    sb.allow_timeout = 1;
    sb.allow_loss = 1;
    sb.allow_drop = 1;
    sb.allow_rx_err[ERR_FRAMING] = 1;
    for (int c = 90; c < 94; c++) enable_ctx(1, c);
    env.wait_cycles(200);
    for (int c = 90; c < 94; c++)
      for (int n = 0; n < 6; n++)
        mk_post(c, 24'h90 + 24'(n % 3), 32'(c) << 16 | 32'(n) << 8, 32'h9000_0000 + 32'(c * 16 + n),
                n % 2 == 1, n == 5, n < 3 ? 32'h0000_00FF : 32'h0000_0F0F);
    mk_settle();

    // messages to the contexts and data both ways, then more posts, then the reset
    for (int n = 0; n < 160; n++) begin
      int c;
      c = 90 + n % 4;
      void'(mk_msg(c, 24'h90 + 24'($urandom_range(3)), 32'(c) << 16 | 32'($urandom_range(16'h7FF)),
                   c % 4, 64 * $urandom_range(3)));
      if (n % 2 == 0) begin
        int src;
        src = (n / 2) % 2;
        void'(env.send(src, $urandom_range(1), 1 - src, $urandom_range(7), 0, random_len()));
      end
    end
    env.wait_cycles(1500);
    for (int n = 0; n < 24; n++)
      mk_post(90 + n % 4, 24'h0, 32'h00FF_0000, 32'h9100_0000 + 32'(n), 1, 0, 32'h0000_FFFF);
    env.wait_cycles(5);
    first = env.make_req(0, R_ID);
    for (int p = 0; p < M_PORTS; p++) env.fab.link[0][p].restart(env.cycle);
    env.reset_inst(1, 20, first);
    env.wait_req(1, first, 6000);
    need(first.done && first.data == 32'h4252_4754, "ID read in the first cycle after reset failed");
    env.configure(1);
    env.wait_ports(1, 4'hF);
    env.wait_cycles(env.timeout_ticks * M_TICK_CYCLES + 5000);
    for (int c = 0; c < M_CLASSES; c++)
      env.post_cmd(0, RC_RESUME_FLOW, 0, 24'(sb.nid[1]), 32'(c), 0, 0, 0, 1);
    env.wait_cycles(500);
    env.read_ok(1, R_STORE_STATUS, status);
    need(status == 32'h2000_2000, $sformatf("STORE_STATUS %h after the reset", status));

    // fresh masked posts, and keys of the posts before the reset find nothing
    for (int c = 90; c < 94; c++) enable_ctx(1, c);
    env.wait_cycles(200);
    for (int c = 90; c < 94; c++) mk_post(c, 24'h0, 32'(c) << 16, 32'h9200_0000 + 32'(c), 1, 0,
                                          32'h0000_0F0F);
    mk_settle();
    for (int c = 90; c < 94; c++) begin
      msgs.push_back(mk_msg(c, 24'h91, 32'(c) << 16 | 32'h0000_10A0, c % 4));
      want.push_back(0);
      msgs.push_back(mk_msg(c, 24'h91, 32'(c) << 16 | 32'h0000_0505, c % 4));
      want.push_back(32'h9200_0000 + 32'(c));
      msgs.push_back(mk_msg(c, 24'h77, 32'h00FF_1234, c % 4));
      want.push_back(0);
    end
    env.drain(100000);
    mk_expect(msgs, want, "mask_reset");
    mk_finish();
  endtask

  // the first receive command after a reset carries a mask
  task mask_first_cmd();
    brg_pkt msgs[$];
    bit [31:0] want[$];
    env.bringup();

    // CTX_ENABLE with a mask field, which it ignores, then a masked post
    env.cmd_after_reset[1].push_back(match_model::encode(RC_CTX_ENABLE, 16'd5, 24'h0, 32'h0,
                                                         32'd7, 0, 0, 0, 32'hFFFF_00F0));
    env.cmd_after_reset[1].push_back(match_model::encode(RC_POST, 16'd5, 24'h55, 32'h5500,
                                                         32'hCAFE_0001, 0, 0, 0, 32'h0000_00FF));
    for (int p = 0; p < M_PORTS; p++) env.fab.link[0][p].restart(env.cycle);
    env.reset_inst(1, 20);
    env.configure(1);
    env.wait_ports(1, 4'hF);
    env.wait_cycles(2000);
    msgs.push_back(mk_msg(5, 24'h55, 32'h55AB));
    want.push_back(32'hCAFE_0001);
    msgs.push_back(mk_msg(5, 24'h55, 32'h55AB));
    want.push_back(0);
    env.drain(40000);
    mk_expect(msgs, want, "mask_first_cmd");

    // a masked post to a context the reset disabled, then a masked cancel
    env.cmd_after_reset[1].push_back(match_model::encode(RC_POST, 16'd6, 24'h66, 32'h6600,
                                                         32'hCAFE_0002, 1, 0, 0, 32'h0000_00F0));
    env.cmd_after_reset[1].push_back(match_model::encode(RC_CANCEL, 16'd5, 24'h55, 32'h5500,
                                                         32'hCAFE_0001, 0, 0, 0, 32'h0000_00FF));
    for (int p = 0; p < M_PORTS; p++) env.fab.link[0][p].restart(env.cycle);
    env.reset_inst(1, 20);
    env.configure(1);
    env.wait_ports(1, 4'hF);
    env.wait_cycles(2000);
    need(event_count(1, EV_POST_REJECTED, 6) == 1, "masked post after reset not rejected");
    need(event_count(1, EV_CANCEL_MISS, 5) == 1, "masked cancel after reset did not miss");
    mk_finish();
  endtask
