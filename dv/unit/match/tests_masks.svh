  // tag ignore mask tests

  localparam int AGE_WALK_LIMIT = 16;
  localparam bit [31:0] ALL_ONES = 32'hffff_ffff;

  function automatic bit [255:0] with_mask(bit [255:0] data, bit [31:0] mask);
    data[159:128] = mask;
    return data;
  endfunction

  task automatic post_masked(bit [15:0] ctx, bit [23:0] rank, bit [31:0] tag, bit [31:0] mask,
                             bit [31:0] cookie, bit any_src = 1'b0, bit any_tag = 1'b0);
    bit [255:0] data;
    data = match_model::encode(match_model::OP_POST, ctx, rank, tag, cookie, any_src, any_tag);
    command(with_mask(data, mask));
  endtask

  task automatic cancel_masked(bit [15:0] ctx, bit [23:0] rank, bit [31:0] tag, bit [31:0] mask,
                               bit [31:0] cookie, bit any_src = 1'b0, bit any_tag = 1'b0);
    bit [255:0] data;
    data = match_model::encode(match_model::OP_CANCEL, ctx, rank, tag, cookie, any_src, any_tag);
    command(with_mask(data, mask));
  endtask

  // each placement, and posts of two forms against one message in both orders
  task automatic test_mask_place();
    bit any_src[8] = '{1'b0, 1'b1, 1'b0, 1'b0, 1'b0, 1'b1, 1'b1, 1'b1};
    bit any_tag[8] = '{1'b0, 1'b0, 1'b1, 1'b0, 1'b0, 1'b0, 1'b1, 1'b0};
    bit [31:0] mask[8] = '{
        32'h0,
        32'h0,
        32'h0,
        ALL_ONES,
        32'h0000_0f00,
        32'h0000_0f00,
        32'h0,
        ALL_ONES
    };
    enable(70, 32'h0);
    enable(71, 32'h0);
    wait_commands();
    for (int older = 0; older < 8; older++) begin
      for (int newer = 0; newer < 8; newer++) begin
        if (older == newer) continue;
        post_masked(70, 24'h7, 32'h8, mask[older], new_cookie(), any_src[older], any_tag[older]);
        post_masked(70, 24'h7, 32'h8, mask[newer], new_cookie(), any_src[newer], any_tag[newer]);
        wait_commands();
        send(older % PORTS, 70, 24'h7, 32'h8);
        send(older % PORTS, 70, 24'h7, 32'h8);
        wait_idle();
      end
    end
    need(n_status[match_model::ST_MATCHED] == 112, "ordered matches of every placement");

    // a masked post takes tags that differ only under its mask
    post_masked(71, 24'h3, 32'h0000_0a05, 32'h0000_00f0, new_cookie());
    post_masked(71, 24'h3, 32'h0000_0a05, 32'h0000_00f0, new_cookie(), 1'b1);
    wait_commands();
    send(1, 71, 24'h3, 32'h0000_0b05);
    send(1, 71, 24'h3, 32'h0000_0a15);
    send(1, 71, 24'h4, 32'h0000_0ae5);
    send(1, 71, 24'h4, 32'h0000_0a05);
    wait_idle();
    need(n_status[match_model::ST_MATCHED] == 114, "masked matches");
    need(n_status[match_model::ST_UNEXPECTED] == 2, "messages outside the masks");
  endtask

  // a post against stored headers, for each list it can walk
  task automatic test_mask_walk();
    enable(72, 32'h0);
    enable(73, 32'h0);
    enable(74, 32'h0);
    enable(75, 32'h0);
    wait_commands();

    // exact and ANY_SOURCE chains with a zero mask
    send(0, 72, 24'h1, 32'h10);
    send(0, 72, 24'h2, 32'h10);
    send(0, 72, 24'h1, 32'h11);
    wait_idle();
    post_masked(72, 24'h1, 32'h11, 32'h0, new_cookie());
    post_masked(72, 24'h0, 32'h10, 32'h0, new_cookie(), 1'b1);
    post_masked(72, 24'h0, 32'h10, 32'h0, new_cookie(), 1'b1);
    wait_idle();
    need(n_kind[match_model::EV_MATCH] == 3, "matches on the exact and ANY_SOURCE chains");

    // ANY_TAG chain: all ones from the field or from any_tag, then a mask that
    // leaves only later headers eligible
    send(1, 73, 24'h5, 32'h0000_0100);
    send(1, 73, 24'h6, 32'h0000_0211);
    send(1, 73, 24'h5, 32'h0000_0220);
    send(1, 73, 24'h5, 32'h0000_0200);
    send(1, 73, 24'h5, 32'h0000_0211);
    send(1, 73, 24'h5, 32'h0000_0215);
    send(1, 73, 24'h5, 32'h0000_0300);
    wait_idle();
    post_masked(73, 24'h5, 32'h0000_0777, ALL_ONES, new_cookie());
    post_masked(73, 24'h5, 32'h0000_0210, 32'h0000_000f, new_cookie());
    post_masked(73, 24'h5, 32'h0000_0210, 32'h0000_000f, new_cookie());
    post_masked(73, 24'h5, 32'h0000_0210, 32'h0000_000f, new_cookie());
    post_masked(73, 24'h5, 32'h0000_0210, 32'h0000_000f, new_cookie());
    post_masked(73, 24'h5, 32'h0, 32'h0, new_cookie(), 1'b0, 1'b1);
    wait_idle();
    send(2, 73, 24'h5, 32'h0000_021f);
    send(2, 73, 24'h5, 32'h0000_0300);
    wait_idle();
    need(n_kind[match_model::EV_MATCH] == 7, "matches on the ANY_TAG chain");

    // age list: head only for all ones, a walk for another mask
    send(2, 74, 24'h1, 32'h0000_0100);
    send(3, 74, 24'h2, 32'h0000_0200);
    send(0, 74, 24'h3, 32'h0000_0310);
    send(1, 74, 24'h4, 32'h0000_0311);
    send(2, 74, 24'h5, 32'h0000_0400);
    wait_idle();
    post_masked(74, 24'h0, 32'h0000_0300, 32'h0000_001f, new_cookie(), 1'b1);
    post_masked(74, 24'h0, 32'h0000_0300, 32'h0000_001f, new_cookie(), 1'b1);
    post_masked(74, 24'h0, 32'h0000_0300, 32'h0000_001f, new_cookie(), 1'b1);
    post_masked(74, 24'h0, 32'h0, 32'h0, new_cookie(), 1'b1, 1'b1);
    post_masked(74, 24'h0, 32'h0000_0999, ALL_ONES, new_cookie(), 1'b1);
    wait_idle();
    send(3, 74, 24'h9, 32'h0000_031a);
    wait_idle();
    need(n_kind[match_model::EV_MATCH] == 11, "matches on the age list");

    // all ones in the field with any_tag clear walks the ANY_TAG chain, not the exact one
    send(0, 75, 24'h8, 32'h0000_0005);
    send(0, 75, 24'h8, 32'h0000_0006);
    wait_idle();
    post_masked(75, 24'h8, 32'h0000_0006, ALL_ONES, new_cookie());
    post_masked(75, 24'h8, 32'h0000_0006, 32'h0, new_cookie());
    wait_idle();
    need(n_kind[match_model::EV_MATCH] == 13, "all-ones mask against the oldest header");
    need(n_status[match_model::ST_MATCHED] == 2, "messages matched by stored masked posts");
  endtask

  // masked ANY_SOURCE posts over age lists of AGE_WALK_LIMIT headers and one more
  task automatic age_headers(bit [15:0] ctx, int count, int eligible_at);
    bit [31:0] tag;
    for (int i = 1; i <= count; i++) begin
      if (i == eligible_at) tag = 32'h0000_abc5;
      else tag = ($urandom | 32'h0010_0000) & 32'hffff_fff0;
      send(int'(ctx) % PORTS, ctx, 24'($urandom), tag);
    end
  endtask

  task automatic test_age_limit();
    bit [15:0] ctxs[5] = '{16'd90, 16'd91, 16'd92, 16'd93, 16'd94};
    int count[5] = '{
        AGE_WALK_LIMIT,
        AGE_WALK_LIMIT,
        AGE_WALK_LIMIT + 1,
        AGE_WALK_LIMIT + 1,
        AGE_WALK_LIMIT + 1
    };
    int eligible_at[5] = '{0, AGE_WALK_LIMIT, AGE_WALK_LIMIT + 1, 0, 1};
    deliver_delay = 4;
    foreach (ctxs[i]) enable(ctxs[i], 32'h0);
    wait_commands();
    foreach (ctxs[i]) age_headers(ctxs[i], count[i], eligible_at[i]);
    wait_idle();
    foreach (ctxs[i]) post_masked(ctxs[i], 24'h0, 32'h0000_abc0, 32'h0000_000f, new_cookie(), 1'b1);
    wait_idle();
    send(0, 90, 24'h77, 32'h0000_abcd);
    send(1, 94, 24'h77, 32'h0000_abcd);
    wait_idle();
    need(n_kind[match_model::EV_MATCH] == 2, "headers taken at the walk limit and at the head");
    need(n_handoff_reason[4] == 2, "two age walk hand-offs");
    need(n_kind[match_model::EV_POST_REJECTED] == 2, "posts rejected at the walk limit");
    need(n_status[match_model::ST_MATCHED] == 1, "the post stored after a walk of the whole list");
    need(n_status[match_model::ST_UNEXPECTED] == 5 * AGE_WALK_LIMIT + 4, "stored headers");
  endtask

  // cancels name the effective mask
  task automatic test_mask_cancel();
    bit [31:0] cookies[6];
    check_done = 1'b1;
    for (int i = 0; i < 6; i++) cookies[i] = new_cookie();
    enable(81, 32'h0);
    wait_commands();
    post_masked(81, 24'h1, 32'h0000_0120, 32'h0000_000f, cookies[0]);
    post_masked(81, 24'h1, 32'h0000_0005, 32'h0, cookies[1], 1'b0, 1'b1);
    post_masked(81, 24'h1, 32'h0000_0005, 32'h0, cookies[2], 1'b0, 1'b1);
    post_masked(81, 24'h0, 32'h0000_0305, 32'h0000_00f0, cookies[3], 1'b1);
    post_masked(81, 24'h1, 32'h0000_0120, 32'h0000_000f, cookies[4]);
    post_masked(81, 24'h1, 32'h0000_0120, 32'h0000_000f, cookies[5]);
    wait_commands();
    cancel_masked(81, 24'h1, 32'h0000_012f, 32'h0000_000f, cookies[0]);
    cancel_masked(81, 24'h1, 32'h0000_0005, 32'h0, cookies[1], 1'b0, 1'b1);
    cancel_masked(81, 24'h1, 32'h0, ALL_ONES, cookies[2]);
    cancel_masked(81, 24'h1, 32'h0000_0120, 32'h0000_001f, cookies[4]);
    cancel_masked(81, 24'h1, 32'h0000_0120, 32'h0, cookies[4]);
    cancel_masked(81, 24'h1, 32'h0000_0130, 32'h0000_000f, cookies[4]);
    cancel_masked(81, 24'h1, 32'h0000_0120, 32'h0000_000f, cookies[4], 1'b1);
    cancel_masked(81, 24'h9, 32'h0000_03a5, 32'h0000_00f0, cookies[3], 1'b1);
    cancel_masked(81, 24'h1, 32'h0000_0121, 32'h0000_000f, cookies[4]);
    wait_commands();
    send(0, 81, 24'h1, 32'h0000_0125);
    send(0, 81, 24'h1, 32'h0000_0125);
    wait_idle();
    need(n_kind[match_model::EV_CANCEL_DONE] == 5, "cancelled masked posts");
    need(n_kind[match_model::EV_CANCEL_MISS] == 4, "cancels naming another mask or tag");
    need(n_status[match_model::ST_MATCHED] == 1, "the post left after the cancels");
    need(n_status[match_model::ST_UNEXPECTED] == 1, "a message after every post is gone");
  endtask

  // a partial mask over the tag bits of a small pool
  function automatic bit [31:0] random_mask();
    case ($urandom_range(
        5
    ))
      0: return 32'h0;
      1: return ALL_ONES;
      2: return 32'h0000_0001;
      3: return 32'h0000_0002;
      4: return 32'h0000_0003;
      default: return 32'hffff_fff0 | 32'($urandom_range(3));
    endcase
  endfunction

  task automatic test_mask_random();
    int ctxs[$];
    bit [23:0] rank_base[int];
    bit [31:0] tag_base[int];
    int live[int];
    int c;
    int pick;
    bit [31:0] cookie;
    bit [31:0] mask;
    bit any_src;
    bit [31:0] posted_cookie[int][$];
    bit [23:0] posted_rank[int][$];
    bit [31:0] posted_tag[int][$];
    bit [31:0] posted_mask[int][$];
    bit posted_any_src[int][$];
    gap_pct = 10;
    evt_ready_pct = 70;
    deliver_delay = 20;
    pick_contexts(32, ctxs);
    enable_all(ctxs);
    foreach (ctxs[i]) begin
      rank_base[ctxs[i]] = 24'($urandom);
      tag_base[ctxs[i]] = $urandom & 32'hffff_fff0;
      live[ctxs[i]] = 0;
    end
    for (int i = 0; i < 6000; i++) begin
      c = ctxs[$urandom_range(ctxs.size()-1)];
      pick = $urandom_range(9);
      if (pick < 5 && live[c] < 8) begin
        bit any_tag;
        cookie = new_cookie();
        mask = random_mask();
        any_src = ($urandom_range(3) == 0);
        any_tag = (mask == ALL_ONES) && ($urandom_range(1) == 1);
        posted_cookie[c].push_back(cookie);
        posted_rank[c].push_back(rank_base[c] + 24'($urandom_range(2)));
        posted_tag[c].push_back(tag_base[c] + 32'($urandom_range(3)));
        posted_mask[c].push_back(mask);
        posted_any_src[c].push_back(any_src);
        // the mask field of an ANY_TAG post is ignored
        post_masked(16'(c), posted_rank[c][$], posted_tag[c][$], any_tag ? $urandom : mask, cookie,
                    any_src, any_tag);
        if (posted_cookie[c].size() > 8) begin
          void'(posted_cookie[c].pop_front());
          void'(posted_rank[c].pop_front());
          void'(posted_tag[c].pop_front());
          void'(posted_mask[c].pop_front());
          void'(posted_any_src[c].pop_front());
        end
        live[c]++;
      end else if (pick == 5 && posted_cookie[c].size() > 0) begin
        int k;
        k = $urandom_range(posted_cookie[c].size() - 1);
        // the key as posted, or with another mask or a tag bit flipped outside it
        mask = ($urandom_range(3) == 0) ? posted_mask[c][k] ^ 32'h0000_0001 : posted_mask[c][k];
        cancel_masked(16'(c), posted_rank[c][k], posted_tag[c][k] ^ ($urandom_range(3
                      ) == 0 ? 32'h0000_0002 : 32'h0), mask, posted_cookie[c][k],
                      posted_any_src[c][k]);
        posted_cookie[c].delete(k);
        posted_rank[c].delete(k);
        posted_tag[c].delete(k);
        posted_mask[c].delete(k);
        posted_any_src[c].delete(k);
      end else begin
        send($urandom_range(PORTS - 1), 16'(c), rank_base[c] + 24'($urandom_range(2)),
             tag_base[c] + 32'($urandom_range(3)));
        if (live[c] > 0) live[c]--;
      end
      if (i % 32 == 31) wait_queued_below(24);
    end
    wait_idle();
    need(n_status[match_model::ST_MATCHED] >= 500, "matched messages");
    need(n_kind[match_model::EV_MATCH] >= 300, "MATCH events");
    need(n_kind[match_model::EV_CANCEL_DONE] >= 20, "cancelled posts");
    need(n_kind[match_model::EV_CANCEL_MISS] >= 20, "missed cancels");
  endtask

  // keys of the rate and latency tests: every walked list at most 2 entries
  function automatic bit take_bin(ref int count[int], input int index, input bit [10:0] bin);
    int k;
    k = index * 2048 + int'(bin);
    if (count.exists(k) && count[k] >= 2) return 1'b0;
    count[k] = count.exists(k) ? count[k] + 1 : 1;
    return 1'b1;
  endfunction

  // decisions of messages and of posts that take a header, over 64 contexts
  task automatic test_mask_rate();
    int ctxs[$];
    int count[int];
    bit [15:0] op_ctx[$];
    bit [23:0] op_rank[$];
    bit [31:0] op_tag[$];
    bit op_post[$];
    int order[$];
    bit [15:0] c;
    bit [23:0] rank;
    bit [31:0] tag;
    int n_ops;
    longint first;
    longint last;
    real rate;
    pick_contexts(64, ctxs);
    enable_all(ctxs);

    // two headers per context, each on an age list of 2
    foreach (ctxs[i]) begin
      c = 16'(ctxs[i]);
      for (int h = 0; h < 2; h++) begin
        do begin
          rank = 24'($urandom);
          tag  = {16'h5000 + 16'(h), 16'($urandom)};
        end while (!take_bin(
            count, 8, match_model::bin_exact(c, rank, tag)
        ));
        send(i % PORTS, c, rank, tag);
        op_ctx.push_back(c);
        op_rank.push_back(24'h0);
        op_tag.push_back(tag);
        op_post.push_back(1'b1);
      end
    end
    wait_idle();

    // posts of every placement, two masked, on chains of at most 2
    foreach (ctxs[i]) begin
      c = 16'(ctxs[i]);
      for (int p = 0; p < 6; p++) begin
        bit [31:0] mask;
        bit any_src;
        int index;
        bit [10:0] bin;
        any_src = (p == 1) || (p == 3);
        mask = (p >= 2 && p <= 3) ? 32'h0000_00ff : 32'h0;
        index = match_model::post_index(any_src, mask != 0);
        do begin
          rank = 24'($urandom);
          tag  = {16'h6000 + 16'(p), 16'($urandom)};
          bin  = match_model::post_bin(c, rank, any_src, tag, mask != 0);
        end while (!take_bin(
            count, index, bin
        ));
        post_masked(c, rank, tag, mask, new_cookie(), any_src);
        op_ctx.push_back(c);
        op_rank.push_back(rank);
        op_tag.push_back(tag ^ ((mask != 0) ? 32'h0000_005a : 32'h0));
        op_post.push_back(1'b0);
      end
      if (i % 8 == 7) wait_queued_below(32);
    end
    wait_idle();

    // masked ANY_SOURCE posts that each take one header, and messages that each
    // take one post, in random order
    n_results = 0;
    match_cycles.delete();
    result_cycles.delete();
    for (int n = 0; n < op_ctx.size(); n++) order.push_back(n);
    order.shuffle();
    foreach (order[i]) begin
      int n;
      n = order[i];
      if (op_post[n])
        post_masked(op_ctx[n], 24'h0, {op_tag[n][31:16], 16'h0}, 32'h0000_ffff, new_cookie(), 1'b1);
      else send(int'(op_ctx[n]) % PORTS, op_ctx[n], op_rank[n], op_tag[n]);
    end
    wait_idle();
    // A MATCH event leaves a cycle after a result of the same slot, so the span
    // runs from the first to the last result, with the posts decided in between.
    first = result_cycles[0];
    last  = result_cycles[$];
    n_ops = result_cycles.size();
    foreach (match_cycles[i]) if (match_cycles[i] > first && match_cycles[i] < last) n_ops++;
    rate = real'(n_ops - 1) / real'(last - first);
    $display("MEASURE mask_rate %0d decisions in %0d cycles, %0.4f per cycle, target 0.250",
             n_ops - 1, last - first, rate);
    need(n_status[match_model::ST_MATCHED] == 64 * 6, "messages matched against masked chains");
    need(match_cycles.size() == 64 * 2, "masked ANY_SOURCE posts taking headers");
    if (rate < 0.25) fail($sformatf("match rate %0.3f per cycle with masks, target 0.250", rate));
  endtask

  // single messages against masked chains of 2, and behind a masked age walk of 2
  task automatic test_mask_latency();
    int ctxs[$];
    bit [15:0] c;
    bit [23:0] rank;
    bit [31:0] tag;
    int worst;
    pick_contexts(32, ctxs);
    enable_all(ctxs);
    foreach (ctxs[i]) begin
      c = 16'(ctxs[i]);
      rank = 24'($urandom);
      tag = $urandom;

      // ANY_TAG chain of 2, the second eligible
      post_masked(c, rank, tag ^ 32'h0001_0000, 32'h0000_00ff, new_cookie());
      post_masked(c, rank, tag, 32'h0000_00ff, new_cookie());
      // both-wildcards chain of 2, the second eligible
      post_masked(c, 24'h0, tag ^ 32'h0002_0000, 32'h0000_0f00, new_cookie(), 1'b1);
      post_masked(c, 24'h0, tag ^ 32'h0040_0000, 32'h0000_0f00, new_cookie(), 1'b1);
      wait_idle(8);
      measure = 1'b1;
      send(i % PORTS, c, rank, tag ^ 32'h0000_0011);
      wait_idle(8);
      send(i % PORTS, c, rank + 24'd1, tag ^ 32'h0040_0200);
      wait_idle(8);
      measure = 1'b0;
      if (model.posted_chain(match_model::IDX_ANY_TAG, match_model::bin_any_tag(c, rank)) > 2)
        fail("latency test built a chain longer than 2");

      // a message right behind a masked ANY_SOURCE post over an age list of 2
      send(i % PORTS, c, rank + 24'd2, tag ^ 32'h1000_0000);
      send(i % PORTS, c, rank + 24'd3, tag ^ 32'h2000_0000);
      wait_idle(8);
      post_masked(c, 24'h0, tag ^ 32'h2000_0000, 32'h0000_00ff, new_cookie(), 1'b1);
      wait_commands();
      measure = 1'b1;
      send((i + 1) % PORTS, c, rank, tag ^ 32'h0002_0100);
      wait_idle(8);
      measure = 1'b0;
      send(i % PORTS, c, rank, tag ^ 32'h0001_0000);
      post_masked(c, 24'h0, tag ^ 32'h1000_0000, 32'h0, new_cookie(), 1'b1);
      wait_idle(8);
    end
    worst = max_of(latencies);
    $display("MEASURE mask_latency max %0d cycles over %0d messages, target 9", worst,
             latencies.size());
    need(latencies.size() == 3 * 32, "measured messages");
    if (worst > 9)
      fail($sformatf("match latency %0d cycles with masked chains of 2, target 9", worst));
  endtask

  // the ANY_TAG bank overflowed by masked posts, with exact posts of the same keys
  task automatic test_mask_overflow();
    int ctxs[$];
    int count[int];
    bit [15:0] key_ctx[$];
    bit [23:0] key_rank[$];
    bit [31:0] key_tag[$];
    int order[$];
    bit [15:0] c;
    bit [23:0] rank;
    bit [31:0] tag;
    int worst;
    real rate;
    longint span;
    max_cycles = 1200000;
    pick_contexts(64, ctxs);
    enable_all(ctxs);
    for (int n = 0; n < 2560; n++) begin
      c = 16'(ctxs[n%64]);
      do begin
        rank = 24'($urandom);
        tag  = $urandom;
      end while (!take_bin(
          count, 2, match_model::bin_any_tag(c, rank)
      ) || !take_bin(
          count, 0, match_model::bin_exact(c, rank, tag)
      ));
      post_masked(c, rank, tag, 32'h0000_000f, new_cookie());
      key_ctx.push_back(c);
      key_rank.push_back(rank);
      key_tag.push_back(tag);
      if (n % 64 == 63) wait_queued_below(32);
    end
    wait_idle();
    need(model.posted_free() == 8192 - 2560, "masked posts stored");

    // an exact post behind each overflowed masked post, on the exact chain the
    // message walks beside the ANY_TAG chain
    for (int n = 2048; n < 2560; n++) begin
      post(key_ctx[n], key_rank[n], key_tag[n], new_cookie());
      if (n % 64 == 63) wait_queued_below(32);
    end
    wait_idle();

    // latency of single messages to overflowed keys
    for (int n = 2048; n < 2048 + 64; n++) begin
      measure = 1'b1;
      send(n % PORTS, key_ctx[n], key_rank[n], key_tag[n]);
      wait_idle(8);
      measure = 1'b0;
      post_masked(key_ctx[n], key_rank[n], key_tag[n], 32'h0000_000f, new_cookie());
      wait_idle(8);
    end
    worst = max_of(latencies);
    $display("MEASURE mask_overflow_latency max %0d cycles over %0d messages, target 9", worst,
             latencies.size());

    // rate over every key
    for (int n = 0; n < 2560; n++) order.push_back(n);
    order.shuffle();
    n_results = 0;
    first_result = -1;
    result_cycles.delete();
    foreach (order[i])
      send(order[i] % 64 % PORTS, key_ctx[order[i]], key_rank[order[i]], key_tag[order[i]]);
    wait_idle();
    span = last_result - first_result;
    rate = real'(n_results - 1) / real'(span);
    $display("MEASURE mask_overflow_rate %0d decisions in %0d cycles, %0.4f per cycle, target 0.250",
             n_results - 1, span, rate);
    need(latencies.size() == 64, "measured messages");
    need(n_status[match_model::ST_MATCHED] == 2560 + 64, "matched messages");
    if (worst > 9)
      fail($sformatf("match latency %0d cycles with the ANY_TAG bank overflowed, target 9", worst));
    if (rate < 0.25)
      fail($sformatf("match rate %0.3f per cycle with the ANY_TAG bank overflowed, target 0.250", rate
           ));
  endtask

  task automatic run_test_masks(string name);
    case (name)
      "mask_place": test_mask_place();
      "mask_walk": test_mask_walk();
      "age_limit": test_age_limit();
      "mask_cancel": test_mask_cancel();
      "mask_random": test_mask_random();
      "mask_rate": test_mask_rate();
      "mask_latency": test_mask_latency();
      "mask_overflow": test_mask_overflow();
      default: $fatal(1, "FAIL unknown test %s", name);
    endcase
  endtask
