  // exact matching tests

  int cookie_next = 32'h1000_0000;

  function automatic bit [31:0] new_cookie();
    cookie_next++;
    return cookie_next;
  endfunction

  function automatic void pick_contexts(int n, ref int ctxs[$]);
    int all[$];
    for (int c = 0; c < match_model::NUM_CTX; c++) all.push_back(c);
    all.shuffle();
    ctxs.delete();
    for (int i = 0; i < n; i++) ctxs.push_back(all[i]);
  endfunction

  function automatic bit [15:0] idle_context(int ctxs[$]);
    bit [15:0] c;
    bit used;
    if ($urandom_range(1) == 1) return 16'(256 + $urandom_range(65279));
    do begin
      c = 16'($urandom_range(255));
      used = 1'b0;
      foreach (ctxs[i]) if (ctxs[i] == int'(c)) used = 1'b1;
    end while (used);
    return c;
  endfunction

  task automatic test_smoke_exact();
    enable(1, 32'h0);
    enable(2, 32'h100);
    enable(3, 32'h0);
    wait_commands();

    // posts first
    post(1, 24'h5, 32'h7, 32'hc0de_0001);
    post(1, 24'h5, 32'h7, 32'hc0de_0002);
    post(2, 24'h5, 32'h7, 32'hc0de_0003);
    wait_commands();
    send(0, 1, 24'h5, 32'h7);
    send(0, 1, 24'h5, 32'h7);
    send(1, 2, 24'h5, 32'h7);
    send(2, 1, 24'h5, 32'h8);
    send(3, 2, 24'h6, 32'h7);
    send(2, 1, 24'h5, 32'h8);
    send(3, 1, 24'h9, 32'h7);
    wait_idle();

    // headers first
    post(1, 24'h5, 32'h8, 32'hc0de_0004);
    post(1, 24'h5, 32'h8, 32'hc0de_0005);
    post(2, 24'h6, 32'h7, 32'hc0de_0006);
    post(1, 24'h5, 32'h8, 32'hc0de_0007);
    wait_idle();
    send(1, 1, 24'h5, 32'h8);
    send(1, 1, 24'h9, 32'h7);
    wait_idle();
    post(1, 24'h9, 32'h7, 32'hc0de_0008);

    // one context back to back on one port, posts in between
    for (int i = 0; i < 24; i++) begin
      if (i % 3 == 0) post(3, 24'(i % 4), 32'h77, new_cookie());
      send(2, 3, 24'(i % 4), 32'h77);
    end
    wait_idle();
    for (int i = 0; i < 4; i++) post(3, 24'(i), 32'h77, new_cookie());
    wait_idle();
    need(n_status[match_model::ST_MATCHED] >= 8, "matched messages");
    need(n_status[match_model::ST_UNEXPECTED] >= 8, "unexpected messages");
    need(n_kind[match_model::EV_MATCH] >= 8, "MATCH events");
  endtask

  // random exact traffic over some contexts, keys drawn from small pools so
  // that posts and messages meet
  task automatic random_exact(int n_ops, int rank_pool, int tag_pool, int idle_pct,
                              ref int ctxs[$]);
    bit [23:0] rank_base[int];
    bit [31:0] tag_base[int];
    int balance[int];
    int c;
    int r;
    int t;
    int k;
    bit do_post;
    foreach (ctxs[i]) begin
      rank_base[ctxs[i]] = 24'($urandom);
      tag_base[ctxs[i]] = $urandom;
    end
    for (int i = 0; i < n_ops; i++) begin
      if ($urandom_range(99) < idle_pct) begin
        send($urandom_range(PORTS - 1), idle_context(ctxs), 24'($urandom), $urandom);
        continue;
      end
      c = ctxs[$urandom_range(ctxs.size()-1)];
      r = $urandom_range(rank_pool - 1);
      t = $urandom_range(tag_pool - 1);
      k = c * 65536 + r * 256 + t;
      if (!balance.exists(k)) balance[k] = 0;
      if (balance[k] >= 3) do_post = 1'b0;
      else if (balance[k] <= -3) do_post = 1'b1;
      else do_post = 1'($urandom_range(1));
      if (do_post) begin
        post(16'(c), rank_base[c] + 24'(r), tag_base[c] + 32'(t), new_cookie());
        balance[k]++;
      end else begin
        send($urandom_range(PORTS - 1), 16'(c), rank_base[c] + 24'(r), tag_base[c] + 32'(t));
        balance[k]--;
      end
      if (i % 32 == 31) wait_queued_below(24);
    end
  endtask

  task automatic enable_all(ref int ctxs[$]);
    bit [31:0] seq;
    foreach (ctxs[i]) begin
      case ($urandom_range(3))
        0: seq = 32'hffff_fff0 + 32'($urandom_range(15));
        1: seq = 32'h7fff_fff0 + 32'($urandom_range(15));
        default: seq = $urandom;
      endcase
      enable(16'(ctxs[i]), seq);
    end
    wait_commands();
  endtask

  task automatic test_random_exact();
    int ctxs[$];
    gap_pct = 10;
    evt_ready_pct = 70;
    deliver_delay = 20;
    pick_contexts(64, ctxs);
    enable_all(ctxs);
    random_exact(6000, 4, 4, 3, ctxs);
    wait_idle();
    check_free();
    need(n_status[match_model::ST_MATCHED] >= 500, "matched messages");
    need(n_status[match_model::ST_UNEXPECTED] >= 500, "unexpected messages");
    need(n_status[match_model::ST_NOT_MATCHED] >= 20, "idle contexts");
    need(n_kind[match_model::EV_MATCH] >= 500, "MATCH events");
  endtask

  // two contexts only, so that operations of one context follow closely
  task automatic test_hazard_exact();
    int ctxs[$];
    pick_contexts(2, ctxs);
    enable_all(ctxs);
    for (int round = 0; round < 4; round++) begin
      gap_pct = round * 20;
      random_exact(1500, 2, 2, 0, ctxs);
      wait_idle();
      check_free();
    end
    need(n_status[match_model::ST_MATCHED] >= 1000, "matched messages");
    need(n_kind[match_model::EV_MATCH] >= 200, "MATCH events");
  endtask

  // Exact traffic unlinks headers from their ANY_SOURCE and ANY_TAG chains.
  // Those chains are then counted by filling them from a fresh context up to
  // the hand-off.
  task automatic test_chain_count();
    int ctxs[$];
    bit [15:0] worker[2];
    bit [15:0] probe;
    bit [10:0] bin_src;
    bit [10:0] bin_tag;
    bit [23:0] key_rank[$];
    bit [31:0] key_tag[$];
    bit [15:0] key_ctx[$];
    int balance[$];
    bit [23:0] rank;
    bit [31:0] tag;
    int k;
    pick_contexts(8, ctxs);
    enable_all(ctxs);
    worker[0] = 16'(ctxs[0]);
    worker[1] = 16'(ctxs[1]);
    for (int round = 0; round < 3; round++) begin
      bin_src = 11'($urandom);
      bin_tag = 11'($urandom);
      key_rank.delete();
      key_tag.delete();
      key_ctx.delete();
      balance.delete();
      for (int w = 0; w < 2; w++) begin
        tag = tag_for_any_src_bin(worker[w], $urandom, bin_src);
        rank = 24'($urandom);
        rank[10:0] = 11'h0;
        rank[10:0] = bin_tag ^ match_model::bin_any_tag(worker[w], rank);
        for (int i = 0; i < 4; i++) begin
          key_ctx.push_back(worker[w]);
          key_rank.push_back(24'($urandom));
          key_tag.push_back(tag);
          key_ctx.push_back(worker[w]);
          key_rank.push_back(rank);
          key_tag.push_back($urandom);
        end
      end
      foreach (key_ctx[i]) balance.push_back(0);

      // exact traffic over keys sharing the two wildcard chains
      for (int n = 0; n < 400; n++) begin
        k = $urandom_range(key_ctx.size() - 1);
        if (balance[k] >= 1 || (balance[k] > -1 && $urandom_range(1) == 1)) begin
          send(int'(key_ctx[k]) % PORTS, key_ctx[k], key_rank[k], key_tag[k]);
          balance[k]--;
        end else begin
          post(key_ctx[k], key_rank[k], key_tag[k], new_cookie());
          balance[k]++;
        end
        if (n % 16 == 15) wait_queued_below(4);
      end
      wait_idle();

      // count both chains up to the hand-off
      for (int c = 0; c < 2; c++) begin
        probe = 16'(ctxs[2+round*2+c]);
        for (int i = 0; i <= 16; i++) begin
          rank = 24'($urandom);
          if (c == 0) begin
            tag = tag_for_any_src_bin(probe, $urandom, bin_src);
          end else begin
            tag = $urandom;
            rank[10:0] = 11'h0;
            rank[10:0] = bin_tag ^ match_model::bin_any_tag(probe, rank);
          end
          send(int'(probe) % PORTS, probe, rank, tag);
        end
        wait_idle();
        if (model.state_of(int'(probe)) != match_model::CTX_HANDED_OFF)
          fail("chain count probe did not reach the hand-off");
      end
      check_free();
    end
    need(n_kind[match_model::EV_HANDOFF] == 6, "six counted chains");
    need(n_kind[match_model::EV_MATCH] >= 100, "headers unlinked by posts");
  endtask

  // keys of several contexts folding to one exact bin
  task automatic test_collide_exact();
    int ctxs[$];
    bit [15:0] key_ctx[$];
    bit [23:0] key_rank[$];
    bit [31:0] key_tag[$];
    int balance[$];
    int order[$];
    bit [10:0] bin;
    gap_pct = 5;
    evt_ready_pct = 80;
    pick_contexts(4, ctxs);
    enable_all(ctxs);
    for (int round = 0; round < 4; round++) begin
      bin = 11'($urandom);
      key_ctx.delete();
      key_rank.delete();
      key_tag.delete();
      balance.delete();
      for (int i = 0; i < 7; i++) begin
        key_ctx.push_back(16'(ctxs[i%4]));
        key_rank.push_back(i == 5 ? key_rank[1] : 24'($urandom));
        key_tag.push_back(tag_for_exact_bin(key_ctx[i], key_rank[i], $urandom, bin));
        if (match_model::bin_exact(key_ctx[i], key_rank[i], key_tag[i]) != bin)
          fail("collision helper folded to the wrong bin");
        balance.push_back(0);
      end
      for (int step = 0; step < 60; step++) begin
        order.delete();
        for (int i = 0; i < 7; i++) order.push_back(i);
        order.shuffle();
        foreach (order[j]) begin
          int i;
          bit do_post;
          i = order[j];
          if (balance[i] >= 2) do_post = 1'b0;
          else if (balance[i] <= -2) do_post = 1'b1;
          else do_post = 1'($urandom_range(1));
          if (do_post) begin
            post(key_ctx[i], key_rank[i], key_tag[i], new_cookie());
            balance[i]++;
          end else begin
            send($urandom_range(PORTS - 1), key_ctx[i], key_rank[i], key_tag[i]);
            balance[i]--;
          end
        end
        wait_queued_below(3);
        if (model.posted_chain(match_model::IDX_EXACT, bin) > 16 ||
            model.unexp_chain(match_model::IDX_EXACT, bin) > 16)
          fail("collision test overfilled its bin");
      end
      wait_idle();
      check_free();
    end
    need(n_status[match_model::ST_MATCHED] >= 300, "matched messages in a shared bin");
    need(n_kind[match_model::EV_MATCH] >= 300, "MATCH events in a shared bin");
  endtask

  // A post of context a takes a header that shares its (context, tag) chain
  // with headers of context b, while a message of b appends to that chain.
  task automatic test_collide_race();
    int ctxs[$];
    bit [15:0] a;
    bit [15:0] b;
    bit [23:0] rank_a;
    bit [31:0] tag_a;
    bit [31:0] tag_b;
    bit [23:0] rank_b[$];
    bit [23:0] rank_race;
    bit [10:0] bin;
    int ahead;
    int behind;
    int offset;
    pick_contexts(2, ctxs);
    a = 16'(ctxs[0]);
    b = 16'(ctxs[1]);
    enable_all(ctxs);
    for (int round = 0; round < 48; round++) begin
      offset = (round % 24) - 12;
      rank_a = 24'($urandom);
      tag_a = $urandom;
      bin = match_model::bin_any_src(a, tag_a);
      tag_b = tag_for_any_src_bin(b, $urandom, bin);
      if (match_model::bin_any_src(b, tag_b) != bin) fail("race helper folded to the wrong bin");
      ahead = $urandom_range(3);
      behind = $urandom_range(3);
      rank_b.delete();
      for (int i = 0; i < ahead + behind; i++) rank_b.push_back(24'($urandom));
      rank_race = 24'($urandom);

      // the shared chain, with a's header between headers of b
      for (int i = 0; i < ahead; i++) send(1, b, rank_b[i], tag_b);
      wait_idle(4);
      send(0, a, rank_a, tag_a);
      wait_idle(4);
      for (int i = ahead; i < ahead + behind; i++) send(1, b, rank_b[i], tag_b);
      wait_idle();

      // the race
      if (offset >= 0) begin
        post(a, rank_a, tag_a, new_cookie());
        repeat (offset) @(negedge clk);
        send(2, b, rank_race, tag_b);
      end else begin
        send(2, b, rank_race, tag_b);
        repeat (-offset) @(negedge clk);
        post(a, rank_a, tag_a, new_cookie());
      end
      wait_idle();
      check_free();

      // drain the chain through b's posts, newest header first
      post(b, rank_race, tag_b, new_cookie());
      for (int i = ahead + behind - 1; i >= 0; i--) post(b, rank_b[i], tag_b, new_cookie());
      wait_idle();
      if (model.unexp_chain(match_model::IDX_ANY_SRC, bin) != 0)
        fail("race test left headers in its chain");
      check_free();
    end
    need(n_kind[match_model::EV_MATCH] >= 48 * 2, "MATCH events in the shared chain");
    need(n_free_checks >= 96, "free counts");
  endtask

  // posts cross the wrap of the post sequence
  task automatic test_seq_wrap_exact();
    bit [15:0] ctx_list[3] = '{16'd10, 16'd11, 16'd12};
    bit [31:0] start[3] = '{32'hffff_fff0, 32'h7fff_fff8, 32'hffff_ffff};
    bit [23:0] ranks[5];
    bit [31:0] tags[5];
    bit [10:0] key_bins[5];
    bit clash;
    int left[5];
    int k;
    foreach (ctx_list[i]) enable(ctx_list[i], start[i]);
    wait_commands();
    foreach (ctx_list[c]) begin
      do begin
        clash = 1'b0;
        for (int i = 0; i < 5; i++) begin
          ranks[i] = 24'($urandom);
          tags[i] = $urandom;
          key_bins[i] = match_model::bin_exact(ctx_list[c], ranks[i], tags[i]);
          for (int j = 0; j < i; j++) if (key_bins[j] == key_bins[i]) clash = 1'b1;
        end
      end while (clash);
      for (int n = 0; n < 8; n++) for (int i = 0; i < 5; i++) post(ctx_list[c], ranks[i], tags[i], new_cookie());
      wait_commands();
      for (int i = 0; i < 5; i++) left[i] = 8;
      for (int n = 0; n < 40; n++) begin
        do k = $urandom_range(4); while (left[k] == 0);
        left[k]--;
        send(c, ctx_list[c], ranks[k], tags[k]);
      end
      wait_idle();
    end
    need(n_status[match_model::ST_MATCHED] == 120, "every message matched across the wrap");
  endtask

  task automatic test_ctx_disabled();
    enable(20, 32'h0);
    wait_commands();
    send(0, 21, 24'h1, 32'h1);
    send(1, 256, 24'h1, 32'h1);
    send(2, 257, 24'h2, 32'h2);
    send(3, 1000, 24'h3, 32'h3);
    send(0, 16'hffff, 24'h4, 32'h4);
    send(1, 20, 24'h1, 32'h1);
    send(2, 0, 24'h1, 32'h1);
    send(3, 255, 24'h1, 32'h1);
    wait_idle();
    post(20, 24'h1, 32'h1, new_cookie());
    wait_idle();
    need(n_status[match_model::ST_NOT_MATCHED] == 7, "messages to idle contexts");
    need(n_kind[match_model::EV_MATCH] == 1, "the enabled context");
  endtask

  // chains reaching the limit hand their context off
  task automatic test_chain_handoff();
    int ctxs[$];
    bit [15:0] a, b, c, d, e, f;
    bit [23:0] rank;
    bit [31:0] tag;
    bit [10:0] bin;
    bit [23:0] rank_b;
    bit [31:0] tag_b;
    deliver_delay = 30;
    pick_contexts(6, ctxs);
    {a, b, c, d, e, f} = {16'(ctxs[0]), 16'(ctxs[1]), 16'(ctxs[2]), 16'(ctxs[3]), 16'(ctxs[4]),
                          16'(ctxs[5])};
    enable_all(ctxs);

    // posted chain shared by a and b
    rank = 24'($urandom);
    tag = $urandom;
    bin = match_model::bin_exact(a, rank, tag);
    rank_b = 24'($urandom);
    tag_b = tag_for_exact_bin(b, rank_b, $urandom, bin);
    for (int i = 0; i < 8; i++) begin
      post(a, rank, tag, new_cookie());
      post(b, rank_b, tag_b, new_cookie());
    end
    wait_idle();
    post(a, rank, tag_for_exact_bin(a, rank, $urandom, bin), new_cookie());
    wait_idle();
    send(0, a, rank, tag);
    post(a, rank, tag, new_cookie());
    send(1, b, rank_b, tag_b);
    wait_idle();
    post(b, rank_b, tag_b, new_cookie());
    wait_idle();
    post(b, rank_b, tag_b, new_cookie());
    wait_idle();

    // unexpected chains of c shared by d (exact), e (ANY_SOURCE) and f (ANY_TAG)
    rank = 24'($urandom);
    tag = $urandom;
    for (int i = 0; i < 16; i++) send(2, c, rank, tag);
    wait_idle();
    send(2, c, rank, tag);
    send(2, c, rank, tag);
    begin
      bit [23:0] rank_f;
      rank_b = 24'($urandom);
      send(3, d, rank_b, tag_for_exact_bin(d, rank_b, $urandom, match_model::bin_exact(c, rank, tag)));
      send(0, e, 24'($urandom), tag_for_any_src_bin(e, $urandom, match_model::bin_any_src(c, tag)));
      rank_f = 24'($urandom);
      rank_f[10:0] = 11'h0;
      rank_f[10:0] = match_model::bin_any_tag(c, rank) ^ match_model::bin_any_tag(f, rank_f);
      send(1, f, rank_f, $urandom);
    end
    wait_idle();
    need(n_kind[match_model::EV_HANDOFF] == 6, "six hand-offs");
    need(n_kind[match_model::EV_POST_REJECTED] == 3, "rejected posts");
    need(n_status[match_model::ST_HANDED_OFF] == 6, "messages handed off");
  endtask

  // both stores filled to the last entry
  task automatic test_store_full(bit fill_posted, bit fill_unexp);
    int post_ctxs[$];
    int msg_ctxs[$];
    int all[$];
    int count_posted[bit [10:0]];
    int count_unexp[3][bit [10:0]];
    bit [15:0] c;
    bit [23:0] rank;
    bit [31:0] tag;
    bit [23:0] kept_rank;
    bit [31:0] kept_tag;
    bit [15:0] kept_ctx;
    bit [10:0] key_bins[3];
    bit ok;
    max_cycles = 400000;
    pick_contexts(128, all);
    for (int i = 0; i < 64; i++) post_ctxs.push_back(all[i]);
    for (int i = 64; i < 128; i++) msg_ctxs.push_back(all[i]);
    enable_all(all);

    // posted store
    if (fill_posted) begin
    for (int n = 0; n < match_model::POSTED_ENTRIES; n++) begin
      do begin
        c = 16'(post_ctxs[$urandom_range(63)]);
        rank = 24'($urandom);
        tag = $urandom;
        key_bins[0] = match_model::bin_exact(c, rank, tag);
      end while (count_posted.exists(key_bins[0]) && count_posted[key_bins[0]] >= 15);
      count_posted[key_bins[0]] = count_posted.exists(key_bins[0]) ? count_posted[key_bins[0]] + 1 : 1;
      post(c, rank, tag, new_cookie());
      if (n == 100 || (n > 100 && kept_ctx == 16'(post_ctxs[0]))) begin
        kept_ctx = c;
        kept_rank = rank;
        kept_tag = tag;
      end
      if (n % 64 == 63) wait_queued_below(32);
    end
    wait_idle();
    check_free();
    do begin
      rank = 24'($urandom);
      tag = $urandom;
      key_bins[0] = match_model::bin_exact(16'(post_ctxs[0]), rank, tag);
    end while (count_posted.exists(key_bins[0]) && count_posted[key_bins[0]] >= 15);
    post(16'(post_ctxs[0]), rank, tag, new_cookie());
    wait_idle();
    send(0, kept_ctx, kept_rank, kept_tag);
    wait_idle();
    post(kept_ctx, 24'($urandom), $urandom, new_cookie());
    wait_idle();
    check_free();
    need(model.posted_free() == 0, "a full posted store");
    end

    // unexpected store
    if (fill_unexp) begin
    for (int n = 0; n < match_model::UNEXP_ENTRIES; n++) begin
      do begin
        c = 16'(msg_ctxs[$urandom_range(63)]);
        rank = 24'($urandom);
        tag = $urandom;
        key_bins[0] = match_model::bin_exact(c, rank, tag);
        key_bins[1] = match_model::bin_any_src(c, tag);
        key_bins[2] = match_model::bin_any_tag(c, rank);
        ok = 1'b1;
        for (int i = 0; i < 3; i++)
          if (count_unexp[i].exists(key_bins[i]) && count_unexp[i][key_bins[i]] >= 15) ok = 1'b0;
      end while (!ok);
      for (int i = 0; i < 3; i++)
        count_unexp[i][key_bins[i]] = count_unexp[i].exists(key_bins[i]) ? count_unexp[i][key_bins[i]] + 1 : 1;
      send(int'(c) % PORTS, c, rank, tag);
      if (n == 200 || (n > 200 && kept_ctx == 16'(msg_ctxs[5]))) begin
        kept_ctx = c;
        kept_rank = rank;
        kept_tag = tag;
      end
      if (n % 64 == 63) wait_queued_below(32);
    end
    wait_idle();
    check_free();
    c = 16'(msg_ctxs[5]);
    send(int'(c) % PORTS, c, 24'($urandom), $urandom);
    wait_idle();
    post(kept_ctx, kept_rank, kept_tag, new_cookie());
    wait_idle();
    send(int'(kept_ctx) % PORTS, kept_ctx, 24'($urandom), $urandom);
    wait_idle();
    need(model.unexp_free() == 0, "a full unexpected store");
    need(n_status[match_model::ST_UNEXPECTED] == match_model::UNEXP_ENTRIES + 1,
         "unexpected headers up to the last entry");
    end
    need(n_kind[match_model::EV_HANDOFF] == 1, "a store hand-off");
  endtask

  // latency of single messages on an idle engine
  task automatic test_latency_short();
    int ctxs[$];
    bit [23:0] rank;
    bit [31:0] tag;
    int worst;
    pick_contexts(64, ctxs);
    enable_all(ctxs);
    foreach (ctxs[i]) begin
      rank = 24'($urandom);
      tag = $urandom;
      post(16'(ctxs[i]), rank, tag, new_cookie());
      wait_idle(8);
      measure = 1'b1;
      send(i % PORTS, 16'(ctxs[i]), rank, tag);
      wait_idle(8);
      send(i % PORTS, 16'(ctxs[i]), rank + 24'd1, tag);
      wait_idle(8);
      measure = 1'b0;
      if (model.unexp_chain(match_model::IDX_EXACT,
                            match_model::bin_exact(16'(ctxs[i]), rank + 24'd1, tag)) > 2)
        fail("latency test built a chain longer than 2");
      post(16'(ctxs[i]), rank + 24'd1, tag, new_cookie());
      wait_idle(8);
    end
    worst = max_of(latencies);
    $display("MEASURE match_latency_chain2 max %0d cycles over %0d messages, target 9", worst,
             latencies.size());
    need(latencies.size() == 128, "measured messages");
    if (worst > 9) fail($sformatf("match latency %0d cycles at chains of 2, target 9", worst));
  endtask

  // latency of single messages against a posted chain of 16
  task automatic test_latency_long();
    bit [15:0] ctx;
    bit [23:0] ranks[$];
    bit [31:0] tags[$];
    bit [23:0] rank;
    bit [31:0] tag;
    bit [10:0] bin;
    int pick;
    int worst;
    ctx = 16'($urandom_range(255));
    enable(ctx, 32'hffff_fffa);
    wait_commands();
    bin = 11'($urandom);
    for (int i = 0; i < 16; i++) begin
      ranks.push_back(24'($urandom));
      tags.push_back(tag_for_exact_bin(ctx, ranks[i], $urandom, bin));
      post(ctx, ranks[i], tags[i], new_cookie());
    end
    wait_idle();
    for (int round = 0; round < 24; round++) begin
      if (model.posted_chain(match_model::IDX_EXACT, bin) != 16)
        fail("latency test lost its chain of 16");
      case (round % 3)
        0: pick = 0;
        1: pick = 15;
        default: pick = -1;
      endcase
      measure = 1'b1;
      if (pick >= 0) begin
        send(round % PORTS, ctx, ranks[pick], tags[pick]);
        wait_idle(8);
        measure = 1'b0;
        rank = ranks[pick];
        tag = tags[pick];
        ranks.delete(pick);
        tags.delete(pick);
        ranks.push_back(rank);
        tags.push_back(tag);
        post(ctx, rank, tag, new_cookie());
      end else begin
        rank = 24'($urandom);
        tag = tag_for_exact_bin(ctx, rank, $urandom, bin);
        send(round % PORTS, ctx, rank, tag);
        wait_idle(8);
        measure = 1'b0;
        post(ctx, rank, tag, new_cookie());
      end
      wait_idle(8);
    end
    worst = max_of(latencies);
    $display("MEASURE match_latency_chain16 max %0d cycles over %0d messages, target 29", worst,
             latencies.size());
    need(latencies.size() == 24, "measured messages");
    if (worst > 29) fail($sformatf("match latency %0d cycles at chains of 16, target 29", worst));
  endtask

  // sustained decisions over 64 contexts with chains of at most 2
  task automatic test_match_rate();
    int ctxs[$];
    int count[bit [10:0]];
    bit [15:0] key_ctx[$];
    bit [23:0] key_rank[$];
    bit [31:0] key_tag[$];
    int order[$];
    bit [15:0] c;
    bit [23:0] rank;
    bit [31:0] tag;
    bit [10:0] bin;
    real rate;
    longint span;
    pick_contexts(64, ctxs);
    enable_all(ctxs);
    for (int n = 0; n < 2048; n++) begin
      do begin
        c = 16'(ctxs[n%64]);
        rank = 24'($urandom);
        tag = $urandom;
        bin = match_model::bin_exact(c, rank, tag);
      end while (count.exists(bin) && count[bin] >= 2);
      count[bin] = count.exists(bin) ? count[bin] + 1 : 1;
      key_ctx.push_back(c);
      key_rank.push_back(rank);
      key_tag.push_back(tag);
      post(c, rank, tag, new_cookie());
      if (n % 64 == 63) wait_queued_below(32);
    end
    wait_idle();
    for (int n = 0; n < 2048; n++) order.push_back(n);
    order.shuffle();
    n_results = 0;
    first_result = -1;
    result_cycles.delete();
    // every port carries the messages of 16 contexts
    foreach (order[i]) send(order[i] % 64 % PORTS, key_ctx[order[i]], key_rank[order[i]],
                            key_tag[order[i]]);
    wait_idle();
    span = last_result - first_result;
    rate = real'(n_results - 1) / real'(span);
    $display("MEASURE match_rate %0d decisions in %0d cycles, %0.4f per cycle, target 0.250",
             n_results - 1, span, rate);
    begin
      int gaps[int];
      for (int i = 1; i < result_cycles.size(); i++) begin
        int g;
        g = int'(result_cycles[i] - result_cycles[i-1]);
        gaps[g] = gaps.exists(g) ? gaps[g] + 1 : 1;
        if (g > 4) $display("note: gap of %0d cycles before result %0d", g, i);
      end
      foreach (gaps[g]) $display("note: %0d results after a gap of %0d cycles", gaps[g], g);
    end
    need(n_status[match_model::ST_MATCHED] == 2048, "matched messages");
    if (rate < 0.25) fail($sformatf("match rate %0.3f per cycle, target 0.250", rate));
  endtask

  // reset in mid-traffic, with a command offered from the first cycle behind
  task automatic test_reset_traffic();
    int ctxs[$];
    bit [15:0] early;
    gap_pct = 5;
    evt_ready_pct = 80;
    pick_contexts(64, ctxs);
    enable_all(ctxs);
    random_exact(1500, 4, 4, 2, ctxs);
    repeat ($urandom_range(200, 20)) @(negedge clk);

    @(negedge clk);
    rst_n = 1'b0;
    offers_on = 1'b0;
    clear_stimulus();
    model.reset();
    repeat (6) @(negedge clk);
    early = 16'(ctxs[0]);
    command(match_model::encode(match_model::OP_CTX_ENABLE, early, '0, '0, 32'h5));
    early_commands = 1'b1;
    offers_on = 1'b1;
    rst_n = 1'b1;
    @(negedge clk);
    while (!init_done) @(negedge clk);
    early_commands = 1'b0;
    wait_commands();
    check_free();

    // contexts come back disabled, the early enable took effect
    for (int i = 1; i < 9; i++) send(i % PORTS, 16'(ctxs[i]), 24'h1, 32'h1);
    send(0, early, 24'h1, 32'h1);
    wait_idle();
    need(n_status[match_model::ST_NOT_MATCHED] >= 8, "contexts disabled by reset");
    ctxs.delete(0);
    enable_all(ctxs);
    ctxs.push_back(int'(early));
    random_exact(1500, 4, 4, 2, ctxs);
    wait_idle();
    need(n_kind[match_model::EV_MATCH] >= 100, "matching behind reset");
  endtask

  task automatic run_test(string name);
    case (name)
      "smoke_exact": test_smoke_exact();
      "random_exact": test_random_exact();
      "hazard_exact": test_hazard_exact();
      "collide_exact": test_collide_exact();
      "collide_race": test_collide_race();
      "chain_count": test_chain_count();
      "seq_wrap_exact": test_seq_wrap_exact();
      "ctx_disabled": test_ctx_disabled();
      "chain_handoff": test_chain_handoff();
      "store_full_posted": test_store_full(1'b1, 1'b0);
      "store_full_unexp": test_store_full(1'b0, 1'b1);
      "latency_short": test_latency_short();
      "latency_long": test_latency_long();
      "match_rate": test_match_rate();
      "reset_traffic": test_reset_traffic();
      default: run_test_later(name);
    endcase
  endtask
