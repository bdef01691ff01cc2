  // wildcard, cancel, purge and resume tests

  task automatic test_wild_smoke();
    enable(40, 32'h0);
    enable(41, 32'h0);
    wait_commands();

    // each wildcard form takes a message
    post(40, 24'h11, 32'h22, new_cookie(), 1'b1, 1'b0);
    post(40, 24'h11, 32'h22, new_cookie(), 1'b0, 1'b1);
    post(40, 24'h11, 32'h22, new_cookie(), 1'b1, 1'b1);
    wait_commands();
    send(0, 40, 24'h99, 32'h22);
    send(0, 40, 24'h11, 32'h98);
    send(0, 40, 24'h97, 32'h96);
    send(0, 40, 24'h95, 32'h94);
    wait_idle();

    // wildcard posts take the oldest header that fits
    send(1, 41, 24'h1, 32'h10);
    send(1, 41, 24'h2, 32'h20);
    send(1, 41, 24'h1, 32'h20);
    send(1, 41, 24'h3, 32'h30);
    send(1, 41, 24'h2, 32'h10);
    wait_idle();
    post(41, 24'h0, 32'h20, new_cookie(), 1'b1, 1'b0);
    post(41, 24'h2, 32'h0, new_cookie(), 1'b0, 1'b1);
    post(41, 24'h0, 32'h0, new_cookie(), 1'b1, 1'b1);
    post(41, 24'h0, 32'h0, new_cookie(), 1'b1, 1'b1);
    post(41, 24'h3, 32'h30, new_cookie());
    post(41, 24'h0, 32'h0, new_cookie(), 1'b1, 1'b1);
    wait_idle();
    send(2, 41, 24'h5, 32'h50);
    wait_idle();
    need(n_status[match_model::ST_MATCHED] == 4, "wildcard matches of messages");
    need(n_kind[match_model::EV_MATCH] == 5, "wildcard matches of headers");
  endtask

  // an ANY_SOURCE post older than an exact post for the same tag, and the
  // other forms against each other
  task automatic test_wild_older();
    bit any_src[4] = '{1'b0, 1'b1, 1'b0, 1'b1};
    bit any_tag[4] = '{1'b0, 1'b0, 1'b1, 1'b1};
    enable(42, 32'h0);
    wait_commands();
    for (int older = 0; older < 4; older++) begin
      for (int newer = 0; newer < 4; newer++) begin
        if (older == newer) continue;
        post(42, 24'h7, 32'h8, new_cookie(), any_src[older], any_tag[older]);
        post(42, 24'h7, 32'h8, new_cookie(), any_src[newer], any_tag[newer]);
        wait_commands();
        send(older % PORTS, 42, 24'h7, 32'h8);
        send(older % PORTS, 42, 24'h7, 32'h8);
        wait_idle();
      end
    end
    need(n_status[match_model::ST_MATCHED] == 24, "ordered wildcard matches");
  endtask

  task automatic test_random_wild();
    int ctxs[$];
    bit [23:0] rank_base[int];
    bit [31:0] tag_base[int];
    int wild[int];
    int balance[int];
    int c;
    int r;
    int t;
    int k;
    int form;
    gap_pct = 10;
    evt_ready_pct = 70;
    deliver_delay = 20;
    pick_contexts(64, ctxs);
    enable_all(ctxs);
    foreach (ctxs[i]) begin
      rank_base[ctxs[i]] = 24'($urandom);
      tag_base[ctxs[i]] = $urandom;
      wild[ctxs[i]] = 0;
    end
    for (int i = 0; i < 6000; i++) begin
      c = ctxs[$urandom_range(ctxs.size()-1)];
      r = $urandom_range(3);
      t = $urandom_range(3);
      k = c * 65536 + r * 256 + t;
      if (!balance.exists(k)) balance[k] = 0;
      form = $urandom_range(9);
      if (form < 3 && wild[c] < 3) begin
        post(16'(c), rank_base[c] + 24'(r), tag_base[c] + 32'(t), new_cookie(), form != 1,
             form != 0);
        wild[c]++;
      end else if (balance[k] < 3 && (balance[k] <= -3 || $urandom_range(1) == 1)) begin
        post(16'(c), rank_base[c] + 24'(r), tag_base[c] + 32'(t), new_cookie());
        balance[k]++;
      end else begin
        send($urandom_range(PORTS - 1), 16'(c), rank_base[c] + 24'(r), tag_base[c] + 32'(t));
        if (wild[c] > 0) wild[c]--;
        else balance[k]--;
      end
      if (i % 32 == 31) wait_queued_below(24);
    end
    wait_idle();
    need(n_status[match_model::ST_MATCHED] >= 500, "matched messages");
    need(n_kind[match_model::EV_MATCH] >= 500, "MATCH events");
  endtask

  // exact and wildcard posts interleaved across the wrap of the sequence
  task automatic test_seq_wrap_wild();
    bit [31:0] start[3] = '{32'hffff_fff0, 32'h7fff_fff0, 32'hffff_ffff};
    bit [1:0] forms[$];
    for (int c = 0; c < 3; c++) enable(16'(50 + c), start[c]);
    wait_commands();
    for (int c = 0; c < 3; c++) begin
      forms.delete();
      for (int n = 0; n < 24; n++) forms.push_back(2'(n % 4));
      forms.shuffle();
      foreach (forms[n]) post(16'(50 + c), 24'h3, 32'h4, new_cookie(), forms[n][0], forms[n][1]);
      wait_commands();
      for (int n = 0; n < 24; n++) send(c, 16'(50 + c), 24'h3, 32'h4);
      wait_idle();
    end
    need(n_status[match_model::ST_MATCHED] == 72, "every message matched across the wrap");
  endtask

  // wait for every result and every expected event of the contexts, with the
  // delivery reports left as they are
  task automatic wait_results(int settle = 40);
    int quiet;
    int due;
    quiet = 0;
    while (quiet < settle) begin
      @(negedge clk);
      due = expect_error.size();
      foreach (expect_ctx[c]) due += expect_ctx[c].size();
      if (stimulus_left() || in_flight > 0 || due > 0) quiet = 0;
      else quiet++;
    end
  endtask

  task automatic cancel(bit [15:0] ctx, bit [23:0] rank, bit [31:0] tag, bit [31:0] cookie,
                        bit any_src = 1'b0, bit any_tag = 1'b0);
    command(match_model::encode(match_model::OP_CANCEL, ctx, rank, tag, cookie, any_src, any_tag));
  endtask

  // cancels by full key and cookie, posts of one cookie under several keys
  task automatic test_cancel();
    bit [31:0] cookies[8];
    bit [31:0] kept;
    check_done = 1'b1;
    for (int i = 0; i < 8; i++) cookies[i] = new_cookie();
    enable(60, 32'h0);
    enable(62, 32'h0);
    wait_commands();

    // posts, two of them under cookie 0 and two under cookie 1
    post(60, 24'h1, 32'h2, cookies[0]);
    post(60, 24'h1, 32'h2, cookies[1]);
    post(60, 24'h1, 32'h3, cookies[2]);
    post(60, 24'h1, 32'h2, cookies[3], 1'b1, 1'b0);
    post(60, 24'h1, 32'h2, cookies[4]);
    post(60, 24'h1, 32'h2, cookies[5], 1'b0, 1'b1);
    post(60, 24'h1, 32'h2, cookies[6]);
    post(60, 24'h1, 32'h2, cookies[0]);
    post(60, 24'h1, 32'h3, cookies[1]);
    post(60, 24'h1, 32'h2, cookies[7], 1'b1, 1'b1);

    // hits remove the oldest post of the key and cookie
    cancel(60, 24'h1, 32'h2, cookies[0]);
    cancel(60, 24'h1, 32'h2, cookies[3]);
    cancel(60, 24'h1, 32'h2, cookies[3], 1'b1, 1'b0);
    cancel(60, 24'h1, 32'h2, cookies[5], 1'b0, 1'b1);
    cancel(60, 24'h1, 32'h2, cookies[5], 1'b0, 1'b1);
    cancel(60, 24'h1, 32'h3, cookies[1]);
    cancel(60, 24'h1, 32'h2, cookies[2]);
    cancel(60, 24'h2, 32'h2, cookies[4]);
    cancel(60, 24'h1, 32'h2, cookies[7], 1'b1, 1'b0);
    cancel(60, 24'h1, 32'h2, cookies[7], 1'b1, 1'b1);
    cancel(60, 24'h1, 32'h2, 32'hdead_beef);
    cancel(61, 24'h1, 32'h2, cookies[0]);
    cancel(300, 24'h1, 32'h2, cookies[0]);
    wait_commands();

    // the posts left are taken in post order
    for (int i = 0; i < 5; i++) send(0, 60, 24'h1, 32'h2);
    send(0, 60, 24'h1, 32'h3);
    wait_idle();
    check_free();

    // a handed-off context keeps its post, which no cancel reaches
    kept = new_cookie();
    post(62, 24'h5, 32'h6, kept);
    wait_commands();
    for (int i = 0; i < 17; i++) send(1, 62, 24'h7, 32'h8);
    wait_idle();
    if (model.state_of(62) != match_model::CTX_HANDED_OFF) fail("context 62 not handed off");
    cancel(62, 24'h5, 32'h6, kept);
    command(match_model::encode(match_model::OP_RESUME_CTX, 62));
    wait_idle();
    cancel(62, 24'h5, 32'h6, kept);
    wait_idle();

    need(n_kind[match_model::EV_CANCEL_DONE] == 5, "cancelled posts");
    need(n_kind[match_model::EV_CANCEL_MISS] == 10, "missed cancels");
    need(n_status[match_model::ST_MATCHED] == 5, "posts left after the cancels");
    need(n_kind[match_model::EV_RESUME_DONE] == 1, "resume of the handed-off context");
  endtask

  // disable purges the context and frees its chains
  task automatic test_disable_purge();
    bit [23:0] rank;
    bit [31:0] tag;
    check_done = 1'b1;
    deliver_delay = 40;
    rank = 24'($urandom);
    tag = $urandom;
    enable(70, 32'h0);
    wait_commands();
    for (int i = 0; i < 12; i++) post(70, rank, tag, new_cookie(), i % 3 == 1, i % 3 == 2);
    for (int i = 0; i < 12; i++) send(1, 70, rank + 24'd1, tag + 32'd1);
    wait_idle();
    for (int i = 0; i < 4; i++) send(1, 70, rank + 24'd1, tag + 32'd1);
    command(match_model::encode(match_model::OP_CTX_DISABLE, 70));
    wait_idle();
    check_free();
    send(2, 70, rank, tag);
    wait_idle();
    enable(70, 32'h1234);
    wait_commands();
    for (int i = 0; i < 16; i++) post(70, rank, tag, new_cookie());
    for (int i = 0; i < 16; i++) send(3, 70, rank + 24'd1, tag + 32'd1);
    wait_idle();
    need(n_kind[match_model::EV_DISABLE_DONE] == 1, "DISABLE_DONE");
    need(n_kind[match_model::EV_HANDOFF] == 0, "chains freed by the purge");
  endtask

  // hand-off with results in flight, then resume with HANDED_OFF results held
  // back from the host
  task automatic test_resume_ctx();
    bit [23:0] rank;
    bit [31:0] tag;
    check_done = 1'b1;
    deliver_delay = 60;
    rank = 24'($urandom);
    tag = $urandom;
    enable(80, 32'h0);
    enable(81, 32'h0);
    wait_commands();

    // cut by the 17th header, with results still in flight
    for (int i = 0; i < 16; i++) send(0, 80, rank, tag);
    for (int i = 0; i < 4; i++) send(0, 80, rank, tag);
    wait_idle();
    need(n_kind[match_model::EV_HANDOFF_DONE] == 1, "HANDOFF_DONE after the deliveries");
    post(80, rank, tag, new_cookie());
    cancel(80, rank, tag, new_cookie());
    command(match_model::encode(match_model::OP_RESUME_CTX, 81));
    wait_idle();

    // resume while HANDED_OFF results are undelivered
    hold_deliveries = 1'b1;
    send(0, 80, rank, tag);
    send(0, 80, rank, tag);
    wait_results();
    command(match_model::encode(match_model::OP_RESUME_CTX, 80));
    wait_commands();
    post(80, rank, tag, new_cookie());
    send(1, 80, rank, tag);
    cancel(80, rank, tag, new_cookie());
    send(1, 80, rank, tag);
    wait_results(300);
    need(n_kind[match_model::EV_RESUME_DONE] == 0, "a resume held by undelivered results");
    hold_deliveries = 1'b0;
    wait_idle();
    need(n_kind[match_model::EV_RESUME_DONE] == 1, "RESUME_DONE");
    check_free();

    // the purged chains take 16 headers again, and matching works
    post(80, rank, tag, new_cookie());
    wait_commands();
    send(2, 80, rank, tag);
    for (int i = 0; i < 16; i++) send(2, 80, rank, tag);
    wait_idle();
    need(n_status[match_model::ST_MATCHED] == 1, "matching after resume");
    need(n_status[match_model::ST_HANDED_OFF] == 8, "messages of a handed-off context");
    need(n_kind[match_model::EV_POST_REJECTED] == 2, "posts rejected while handed off");
    need(n_kind[match_model::EV_CANCEL_MISS] == 2, "cancels missed while handed off");
    need(n_kind[match_model::EV_HANDOFF] == 1, "chains freed by the purge");
  endtask

  task automatic test_resume_flow();
    for (int i = 0; i < 40; i++)
      command(match_model::encode(match_model::OP_RESUME_FLOW, 16'($urandom), 24'($urandom),
                                  $urandom, '0, 1'b0, 1'b0, 1'($urandom)));
    wait_idle();
    need(n_flow == 40, "flow resumes");
  endtask

  task automatic test_bad_command();
    enable(90, 32'h0);
    wait_commands();
    command(match_model::encode(3'd6, 90));
    command(match_model::encode(3'd7, 300));
    post(91, 24'h1, 32'h1, new_cookie());
    post(300, 24'h1, 32'h1, new_cookie());
    post(16'hffff, 24'h1, 32'h1, new_cookie(), 1'b1, 1'b1);
    enable(90, 32'h0);
    enable(300, 32'h0);
    command(match_model::encode(match_model::OP_RESUME_CTX, 90));
    command(match_model::encode(match_model::OP_RESUME_CTX, 91));
    command(match_model::encode(match_model::OP_RESUME_CTX, 300));
    command(match_model::encode(match_model::OP_CANCEL, 92, 24'h1, 32'h1, 32'h1));
    wait_idle();

    // the context stays usable
    post(90, 24'h1, 32'h1, new_cookie());
    wait_commands();
    send(0, 90, 24'h1, 32'h1);
    wait_idle();
    need(n_kind[match_model::EV_ERROR] == 7, "command errors");
    need(n_kind[match_model::EV_POST_REJECTED] == 3, "posts to disabled contexts rejected");
    need(n_kind[match_model::EV_CANCEL_MISS] == 1, "cancel of a disabled context");
    need(n_status[match_model::ST_MATCHED] == 1, "matching after the errors");
  endtask

  // CTX_DISABLE refused while the context is purging, disabled or out of range
  task automatic test_disable_refused();
    check_done = 1'b1;
    enable(95, 32'h0);
    wait_commands();
    post(95, 24'h1, 32'h1, new_cookie());
    send(0, 95, 24'h2, 32'h2);
    wait_idle();
    command(match_model::encode(match_model::OP_CTX_DISABLE, 95));
    command(match_model::encode(match_model::OP_CTX_DISABLE, 95));
    command(match_model::encode(match_model::OP_CTX_DISABLE, 96));
    command(match_model::encode(match_model::OP_CTX_DISABLE, 300));
    wait_idle();
    command(match_model::encode(match_model::OP_CTX_DISABLE, 95));
    wait_idle();
    need(n_kind[match_model::EV_ERROR] == 4, "refused disables");
  endtask

  // the next post sequence and state read back through the context read
  task automatic check_ctx_read(int ctx);
    bit [1:0] state;
    bit [31:0] seq;
    bit [1:0] want;
    ctx_read(8'(ctx), state, seq);
    want = (model.state_of(ctx) == match_model::CTX_ON) ? 2'd1 : 2'd0;
    if (state != want) fail($sformatf("context %0d read back in state %0d, expected %0d", ctx,
                                      state, want));
    if (want == 2'd1 && seq != model.seq_next[ctx])
      fail($sformatf("context %0d next post sequence 0x%08x, expected 0x%08x", ctx, seq,
                     model.seq_next[ctx]));
  endtask

  task automatic test_ctx_read();
    int ctxs[$];
    bit [23:0] rank[int];
    bit [31:0] tag[int];
    bit stop;
    int reads_before;
    int stored[int];
    check_done = 1'b1;
    pick_contexts(12, ctxs);
    foreach (ctxs[i]) begin
      rank[ctxs[i]] = 24'($urandom);
      tag[ctxs[i]] = $urandom;
      enable(16'(ctxs[i]), (i == 0) ? 32'hffff_fffd : $urandom);
    end
    wait_idle();
    foreach (ctxs[i]) check_ctx_read(ctxs[i]);

    // stored posts advance the sequence, posts that take a header do not; the
    // balance of posts and messages per context stays far from a hand-off
    foreach (ctxs[i]) stored[ctxs[i]] = 0;
    for (int round = 0; round < 6; round++) begin
      foreach (ctxs[i]) begin
        int c;
        int n_send;
        int n_post;
        c = ctxs[i];
        n_send = (stored[c] <= -6) ? 0 : $urandom_range(2);
        n_post = (stored[c] >= 6) ? 0 : $urandom_range(3);
        for (int n = 0; n < n_send; n++) send(i % PORTS, 16'(c), rank[c], tag[c]);
        for (int n = 0; n < n_post; n++) post(16'(c), rank[c], tag[c], new_cookie());
        stored[c] += n_post - n_send;
      end
      wait_idle();
      foreach (ctxs[i]) check_ctx_read(ctxs[i]);
    end

    // reads under traffic are answered in time and leave matching alone
    stop = 1'b0;
    reads_before = n_reads;
    fork
      begin
        bit [1:0] state;
        bit [31:0] seq;
        while (!stop) begin
          ctx_read(8'(ctxs[$urandom_range(ctxs.size() - 1)]), state, seq);
          if (state != 2'd1) fail($sformatf("active context read back in state %0d", state));
          repeat ($urandom_range(3)) @(negedge clk);
        end
      end
      begin
        for (int n = 0; n < 600; n++) begin
          int c;
          c = ctxs[$urandom_range(ctxs.size() - 1)];
          if (stored[c] <= -4 || (stored[c] < 4 && $urandom_range(1) == 0)) begin
            post(16'(c), rank[c], tag[c], new_cookie());
            stored[c]++;
          end else begin
            send(c % PORTS, 16'(c), rank[c], tag[c]);
            stored[c]--;
          end
          if (n % 16 == 15) wait_queued_below(8);
        end
        wait_idle();
        stop = 1'b1;
      end
    join
    foreach (ctxs[i]) check_ctx_read(ctxs[i]);

    // disabled and never enabled contexts
    command(match_model::encode(match_model::OP_CTX_DISABLE, 16'(ctxs[1])));
    wait_idle();
    check_ctx_read(ctxs[1]);
    enable(16'(ctxs[1]), 32'h8000_0000);
    wait_idle();
    check_ctx_read(ctxs[1]);
    post(16'(ctxs[1]), 24'h1, 32'h1, new_cookie());
    wait_idle();
    check_ctx_read(ctxs[1]);
    for (int c = 0; c < 256; c += 37) if (model.state_of(c) == match_model::CTX_OFF) check_ctx_read(c);
    $display("MEASURE ctx_read worst %0d cycles over %0d reads, bound 8", read_worst, n_reads);
    need(n_reads - reads_before >= 50, "context reads under traffic");
    need(n_kind[match_model::EV_DISABLE_DONE] == 1, "a disabled context");
  endtask

  // every context reads DISABLED with next post sequence 0 once the init sweep has ended
  task automatic check_ctx_read_swept(string when);
    bit [1:0] state;
    bit [31:0] seq;
    int wrong;
    wrong = 0;
    for (int c = 0; c < match_model::NUM_CTX; c++) begin
      ctx_read(8'(c), state, seq);
      if (state != 2'd0 || seq != 32'h0) begin
        if (wrong < 4)
          fail($sformatf("%s: context %0d read back state %0d, sequence 0x%08x, expected 0, 0",
                         when, c, state, seq));
        wrong++;
      end
    end
    if (wrong > 0) fail($sformatf("%s: %0d contexts not read back as reset", when, wrong));
  endtask

  // the context read after the sweep of power-up, and after a reset that follows
  // enables and stored posts
  task automatic test_ctx_read_reset();
    int ctxs[$];
    check_ctx_read_swept("after power-up");

    pick_contexts(8, ctxs);
    foreach (ctxs[i]) enable(16'(ctxs[i]), 32'h8000_0000 | $urandom);
    foreach (ctxs[i]) post(16'(ctxs[i]), 24'h3, 32'h9, new_cookie());
    send(0, 16'(ctxs[0]), 24'h3, 32'h9);
    wait_idle();
    foreach (ctxs[i]) check_ctx_read(ctxs[i]);

    @(negedge clk);
    rst_n = 1'b0;
    offers_on = 1'b0;
    clear_stimulus();
    model.reset();
    repeat (6) @(negedge clk);
    offers_on = 1'b1;
    rst_n = 1'b1;
    @(negedge clk);
    while (!init_done) @(negedge clk);
    check_free();
    check_ctx_read_swept("after reset");

    // the contexts stay disabled until enabled again
    for (int i = 0; i < 4; i++) send(i % PORTS, 16'(ctxs[i]), 24'h3, 32'h9);
    wait_idle();
    need(n_status[match_model::ST_NOT_MATCHED] >= 4, "contexts disabled by reset");
    need(n_reads >= 2 * match_model::NUM_CTX + 8, "context reads");
  endtask

  // a purge completes in bounded time under steady traffic on every bin of the
  // purged context: its headers' three bins and its posted row
  task automatic test_purge_bound();
    bit [15:0] d;
    bit [15:0] c[3];
    bit [23:0] rank_d;
    bit [31:0] tag_d;
    bit [23:0] rank_p;
    bit [10:0] key_bins[3];
    bit [23:0] krank[3];
    bit [31:0] ktag[3];
    longint bound;
    longint deadline;
    longint took;
    int frames;
    int headers;
    int posts;
    check_done = 1'b1;
    headers = 8;
    posts = 8;
    d = 16'(120 + $urandom_range(3));
    for (int i = 0; i < 3; i++) c[i] = 16'(130 + 4 * i + $urandom_range(3));
    enable(d, $urandom);
    for (int i = 0; i < 3; i++) enable(c[i], $urandom);
    wait_commands();
    rank_d = 24'($urandom);
    tag_d = $urandom;
    key_bins[0] = match_model::bin_exact(d, rank_d, tag_d);
    key_bins[1] = match_model::bin_any_src(d, tag_d);
    key_bins[2] = match_model::bin_any_tag(d, rank_d);
    for (int i = 0; i < headers; i++) send(0, d, rank_d, tag_d);
    rank_p = rank_d + 24'd1;
    for (int i = 0; i < posts; i++)
      post(d, rank_p, tag_for_exact_bin(d, rank_p, $urandom, key_bins[0]), new_cookie());
    wait_idle();

    // traffic keys: exact on the exact bin, ANY_SOURCE on the (context, tag) bin and
    // ANY_TAG on the (context, rank) bin, so that every operation holds one of them
    krank[0] = 24'($urandom);
    ktag[0] = tag_for_exact_bin(c[0], krank[0], $urandom, key_bins[0]);
    krank[1] = 24'($urandom);
    ktag[1] = tag_for_any_src_bin(c[1], $urandom, key_bins[1]);
    krank[2] = rank_for_any_tag_bin(c[2], 24'($urandom), key_bins[2]);
    ktag[2] = $urandom;

    // bound of the interface specification, in frames of at most 18 cycles here
    // (no chain beyond the limit and no bank overflow), with r = 3 rows and
    // e = posts + 2 entries per traffic key
    frames = 700 + 6 * headers + 4 * 3 + (posts + 6) + posts;
    bound = 18 * (longint'(frames) + 2 + 256) + 256 + 64;
    command(match_model::encode(match_model::OP_CTX_DISABLE, d));
    wait_commands();
    deadline = cycle + bound + 2000;
    while (!done_cycle.exists(int'(d)) && cycle < deadline) begin
      post(c[0], krank[0], ktag[0], new_cookie());
      post(c[1], krank[1], ktag[1], new_cookie(), 1'b1, 1'b0);
      post(c[2], krank[2], ktag[2], new_cookie(), 1'b0, 1'b1);
      for (int i = 0; i < 3; i++) send(i, c[i], krank[i], ktag[i]);
      wait_queued_below(6);
    end
    wait_idle();
    if (!done_cycle.exists(int'(d))) begin
      fail($sformatf("purge of context %0d not done %0d cycles after the disable", d,
                     cycle - disable_cycle[int'(d)]));
    end else begin
      took = done_cycle[int'(d)] - disable_cycle[int'(d)];
      $display("MEASURE purge_bound %0d cycles from disable to DISABLE_DONE, bound %0d, %0d cycles with operations held back",
               took, bound, n_purge_block);
      if (took > bound) fail($sformatf("purge took %0d cycles, bound %0d", took, bound));
    end
    need(n_status[match_model::ST_MATCHED] + n_kind[match_model::EV_MATCH] >= 60,
         "traffic during the purge");
    need(n_purge_block > 0, "a purge holding operations back");
    check_free();
  endtask

  // purge header locks: operations that meet only the posted bins of the header
  // pass at once, messages that meet its unexpected bins wait
  task automatic test_purge_lock();
    bit [15:0] d[2];
    bit [15:0] c[4];
    bit [23:0] rank_d;
    bit [31:0] tag_d;
    bit [10:0] key_bins[3];
    bit [23:0] crank[3];
    bit [31:0] ctag[3];
    int worst;
    check_done = 1'b1;
    d[0] = 16'(140 + $urandom_range(3));
    d[1] = 16'(144 + $urandom_range(3));
    for (int i = 0; i < 4; i++) c[i] = 16'(150 + 4 * i + $urandom_range(3));
    for (int i = 0; i < 2; i++) enable(d[i], $urandom);
    for (int i = 0; i < 4; i++) enable(c[i], $urandom);
    wait_commands();

    // cancels on the header's bins as posted bins, one index each, which meet
    // neither each other nor any lock of the purge
    rank_d = 24'($urandom);
    tag_d = $urandom;
    key_bins[0] = match_model::bin_exact(d[0], rank_d, tag_d);
    key_bins[1] = match_model::bin_any_src(d[0], tag_d);
    key_bins[2] = match_model::bin_any_tag(d[0], rank_d);
    for (int i = 0; i < 12; i++) send(0, d[0], rank_d, tag_d);
    wait_idle();
    crank[0] = 24'($urandom);
    ctag[0] = tag_for_exact_bin(c[0], crank[0], $urandom, key_bins[0]);
    crank[1] = 24'($urandom);
    ctag[1] = tag_for_any_src_bin(c[1], $urandom, key_bins[1]);
    crank[2] = rank_for_any_tag_bin(c[2], 24'($urandom), key_bins[2]);
    ctag[2] = $urandom;
    measure_cmd = 1'b1;
    n_cmd_beside_lock = 0;
    command(match_model::encode(match_model::OP_CTX_DISABLE, d[0]));
    for (int n = 0; n < 240; n++)
      cancel(c[n%3], crank[n%3], ctag[n%3], new_cookie(), n % 3 == 1, n % 3 == 2);
    wait_idle();
    measure_cmd = 1'b0;
    worst = max_of(cmd_waits);
    $display("MEASURE purge_lock command wait %0d cycles at most over %0d commands, %0d cycles beside a header lock",
             worst, cmd_waits.size(), n_cmd_beside_lock);
    if (worst > 4) fail($sformatf("a command waited %0d cycles beside the purge locks", worst));
    need(n_cmd_beside_lock >= 8, "cancels presented while the purge held a header lock");

    // messages on the unexpected bins of a purged header wait for the unlink
    rank_d = 24'($urandom);
    tag_d = $urandom;
    for (int i = 0; i < 12; i++) send(1, d[1], rank_d, tag_d);
    wait_idle();
    crank[0] = 24'($urandom);
    ctag[0] = tag_for_exact_bin(c[3], crank[0], $urandom, match_model::bin_exact(d[1], rank_d,
                                                                                 tag_d));
    command(match_model::encode(match_model::OP_CTX_DISABLE, d[1]));
    for (int n = 0; n < 150; n++) begin
      send(2, c[3], crank[0], ctag[0]);
      post(c[3], crank[0], ctag[0], new_cookie());
      if (n % 8 == 7) wait_queued_below(4);
    end
    wait_idle();
    $display("MEASURE purge_lock %0d head cycles blocked by a purge header lock", n_head_blocked);
    need(n_head_blocked > 0, "a queue head blocked by a purge lock");
    need(n_kind[match_model::EV_DISABLE_DONE] == 2, "both purges");
    check_free();
  endtask

  task automatic run_test_later(string name);
    case (name)
      "wild_smoke": test_wild_smoke();
      "wild_older": test_wild_older();
      "random_wild": test_random_wild();
      "seq_wrap_wild": test_seq_wrap_wild();
      "cancel": test_cancel();
      "disable_purge": test_disable_purge();
      "resume_ctx": test_resume_ctx();
      "resume_flow": test_resume_flow();
      "bad_command": test_bad_command();
      "ctx_read": test_ctx_read();
      "ctx_read_reset": test_ctx_read_reset();
      "purge_bound": test_purge_bound();
      "purge_lock": test_purge_lock();
      "disable_refused": test_disable_refused();
      default: run_test_masks(name);
    endcase
  endtask
