  // commands racing messages at B, and the done events against the deliveries of their context
  localparam int RACE_BEFORE = 16;
  localparam int RACE_AFTER = 256;
  localparam int RACE_CTX = 160;
  localparam int RACE_CTXS = 32;
  localparam int RACE_ROUNDS = 10;
  localparam int RACE_PER_ROUND = 16;
  localparam int DONE_CTX = 120;
  localparam int DONE_HOLD = 40000;

  bit [31:0] race_cookie;
  longint done_gap[bit [3:0]][$];
  longint done_since[bit [3:0]][$];
  longint done_t_cmds;

  function void race_mode();
    sb.matcher[1].race_before = RACE_BEFORE;
    sb.matcher[1].race_after  = RACE_AFTER;
  endfunction

  // commands taken, and time for the engine and the held commands of the model
  task race_settle();
    int waited;
    waited = 0;
    while (waited < 200000 && (env.cmd[1].queue.size() > 0 || env.cmd[1].valid)) begin
      env.wait_cycles(10);
      waited += 10;
    end
    need(waited < 200000, "receive commands not taken");
    env.wait_cycles(MK_SETTLE + RACE_AFTER + 16);
  endtask

  task race_delivered(brg_pkt msgs[$], string what, int limit = 60000);
    int n;
    int left;
    n = 0;
    do begin
      left = 0;
      foreach (msgs[i]) if (!msgs[i].delivered) left++;
      if (left == 0) break;
      env.wait_cycles(20);
      n += 20;
    end while (n < limit);
    need(left == 0, $sformatf("%s: %0d messages not delivered", what, left));
  endtask

  task race_arrived(brg_pkt msgs[$], string what, int limit = 20000);
    int n;
    int left;
    n = 0;
    do begin
      left = 0;
      foreach (msgs[i]) if (msgs[i].t_rx_head == 0) left++;
      if (left == 0) break;
      env.wait_cycles(20);
      n += 20;
    end while (n < limit);
    need(left == 0, $sformatf("%s: %0d messages not at B", what, left));
  endtask

  // a post of one kind that a message (rank, tag) is eligible for
  function rcmd_t race_eligible(int ctx, int kind, bit [23:0] rank, bit [31:0] tag);
    rcmd_t r;
    r.mask = '0;
    r.repin = 0;
    r.any_src = 0;
    r.any_tag = 0;
    r.op = RC_POST;
    r.ctx = 16'(ctx);
    r.rank = rank;
    r.tag = tag;
    r.cookie = race_cookie++;
    case (kind)
      1: begin
        r.any_src = 1;
        r.rank = 24'($urandom);
      end
      2: begin
        r.any_tag = 1;
        r.tag = $urandom;
      end
      3: begin
        r.mask = 32'h0000_0FF0;
        r.tag  = tag ^ ($urandom & r.mask);
      end
      4: begin
        r.any_src = 1;
        r.rank = 24'($urandom);
        r.mask = 32'hFF00_000F;
        r.tag = tag ^ ($urandom & r.mask);
      end
      default: ;
    endcase
    return r;
  endfunction

  // the same kind made ineligible in its rank or in a tag bit its mask leaves clear
  function rcmd_t race_decoy(int ctx, int kind, bit [23:0] rank, bit [31:0] tag);
    rcmd_t r;
    r = race_eligible(ctx, kind, rank, tag);
    if (r.any_src) r.tag = r.tag ^ 32'h0001_0000;
    else r.rank = r.rank ^ 24'h1;
    return r;
  endfunction

  function void race_send(rcmd_t r);
    env.post_cmd(1, r.op, r.ctx, r.rank, r.tag, r.cookie, r.any_src, r.any_tag, 0, r.mask);
  endfunction

  // every live post cancelled and every stored header taken by an exact post
  task race_cleanup(int ctxs[$]);
    match_model m;
    m = mk_model();
    foreach (ctxs[i]) begin
      int c;
      c = ctxs[i];
      foreach (m.posts[c][k]) begin
        rcmd_t r;
        r.repin = 0;
        r.any_tag = 0;
        r.op = RC_CANCEL;
        r.ctx = 16'(c);
        r.rank = m.posts[c][k].rank;
        r.tag = m.posts[c][k].tag;
        r.mask = m.posts[c][k].mask;
        r.any_src = m.posts[c][k].any_src;
        r.cookie = m.posts[c][k].cookie;
        race_send(r);
      end
      foreach (m.headers[c][k])
      env.post_cmd(1, RC_POST, 16'(c), m.headers[c][k].rank, m.headers[c][k].tag, race_cookie++);
    end
    race_settle();
    m = mk_model();
    foreach (ctxs[i]) begin
      int posts;
      int headers;
      posts   = m.live_posts(ctxs[i]);
      headers = m.live_headers(ctxs[i]);
      need(posts == 0 && headers == 0, $sformatf(
           "context %0d: %0d posts and %0d headers left after the cleanup", ctxs[i], posts, headers
           ));
    end
  endtask

  // counters, state and next post sequence of contexts against the model, and STORE_STATUS
  task race_counters(int ctxs[$]);
    bit [31:0] value[CC_COUNT];
    bit [31:0] state;
    bit [31:0] next_seq;
    bit [31:0] data;
    match_model m;
    m = mk_model();
    foreach (ctxs[i]) begin
      int c;
      c = ctxs[i];
      read_ctx(1, c, value, state, next_seq);
      for (int k = 0; k < CC_COUNT; k++)
      need(value[k] == sb.matcher[1].ctx_count[c][k], $sformatf(
           "context %0d counter %0d reads %0d, model %0d",
           c,
           k,
           value[k],
           sb.matcher[1].ctx_count[c][k]
           ));
      need(state == ctx_state_code(1, c), $sformatf(
           "context %0d state %0d, model %0d", c, state, ctx_state_code(1, c)));
      if (m.state_of(c) == match_model::CTX_ON)
        need(next_seq == m.seq_next[c], $sformatf(
             "context %0d next post sequence %h, model %h", c, next_seq, m.seq_next[c]));
    end
    env.read_ok(1, R_STORE_STATUS, data);
    need(data[13:0] == 14'(m.posted_free()) && data[29:16] == 14'(m.unexp_free()), $sformatf(
         "STORE_STATUS %h, model %0d free posted and %0d free unexpected",
         data,
         m.posted_free(),
         m.unexp_free()
         ));
  endtask

  // Each round, a message of a fresh key goes to each of 16 contexts, and a CANCEL of the post
  // it is eligible for, or a POST it is eligible for, is presented from 0 to 80 cycles after
  // its header left A, around the time B takes it. The scoreboard holds the commands and
  // places the message before or after them as its delivered result shows, and every later
  // result must follow from that order.
  task match_race();
    int ctxs[$];
    int kinds[5] = '{0, 1, 2, 3, 4};
    int cancel_lost;
    int cancel_won;
    int post_first;
    int msg_first;
    int kind_seen[5];
    env.bringup();
    race_mode();
    env.evt[1].ready_pct = 100;
    race_cookie = 32'h5100_0000;
    for (int i = 0; i < RACE_CTXS; i++) begin
      ctxs.push_back(RACE_CTX + i);
      enable_ctx(1, RACE_CTX + i, $urandom);
    end
    race_settle();

    for (int round = 0; round < RACE_ROUNDS; round++) begin
      int chosen[$];
      bit [23:0] rank[$];
      bit [31:0] tag[$];
      bit is_cancel[$];
      rcmd_t target[$];
      rcmd_t younger[$];
      bit has_younger[$];
      int offset[$];
      bit issued[$];
      brg_pkt msgs[$];
      brg_pkt follow[$];
      int left;

      chosen = ctxs;
      chosen.shuffle();
      while (chosen.size() > RACE_PER_ROUND) void'(chosen.pop_back());

      // eligible posts of every kind, decoys around them
      foreach (chosen[i]) begin
        rcmd_t r;
        int kind;
        rank.push_back(24'($urandom));
        tag.push_back($urandom);
        is_cancel.push_back($urandom_range(9) < 6);
        kind = kinds[$urandom_range(4)];
        kind_seen[kind]++;
        target.push_back(race_eligible(chosen[i], kind, rank[i], tag[i]));
        for (int d = $urandom_range(2); d > 0; d--)
        race_send(race_decoy(chosen[i], $urandom_range(4), rank[i], tag[i]));
        has_younger.push_back(is_cancel[i] && $urandom_range(1) == 1);
        younger.push_back(race_eligible(chosen[i], $urandom_range(4), rank[i], tag[i]));
        if (is_cancel[i]) race_send(target[i]);
        if (has_younger[i]) race_send(younger[i]);
        offset.push_back($urandom_range(80));
        issued.push_back(0);
      end
      race_settle();

      // the messages, with the racing commands timed from their dispatch
      foreach (chosen[i])
      msgs.push_back(mk_msg(chosen[i], rank[i], tag[i], 1, $urandom_range(128)));
      do begin
        left = 0;
        foreach (chosen[i]) begin
          if (issued[i]) continue;
          left++;
          if (!msgs[i].sent || sb.now < msgs[i].t_tx + longint'(offset[i])) continue;
          if (is_cancel[i]) begin
            rcmd_t r;
            r = target[i];
            r.op = RC_CANCEL;
            race_send(r);
          end else begin
            race_send(target[i]);
          end
          issued[i] = 1;
        end
        env.wait_cycles(1);
      end while (left > 0);
      race_delivered(msgs, $sformatf("round %0d", round));
      race_settle();

      foreach (chosen[i]) begin
        bit took;
        took = msgs[i].seen_status == ST_MATCHED && msgs[i].seen_handle == target[i].cookie;
        if (is_cancel[i] && took) cancel_lost++;
        if (is_cancel[i] && !took) cancel_won++;
        if (!is_cancel[i] && took) post_first++;
        if (!is_cancel[i] && !took) msg_first++;
      end

      // a post and a message of each key after the race
      foreach (chosen[i]) env.post_cmd(1, RC_POST, 16'(chosen[i]), rank[i], tag[i], race_cookie++);
      race_settle();
      foreach (chosen[i]) follow.push_back(mk_msg(chosen[i], rank[i], tag[i], 1, 0));
      race_delivered(follow, $sformatf("round %0d after the race", round));
      race_settle();
      race_cleanup(chosen);
    end

    $display("match_race: cancels %0d taken after the message and %0d before", cancel_lost,
             cancel_won);
    $display("match_race: posts %0d taken before the message and %0d after", post_first, msg_first);
    $display(
        "match_race: messages placed by the scoreboard %0d ahead of every racing command, %0d after one, %0d after more",
        sb.matcher[1].race_places[0], sb.matcher[1].race_places[1], sb.matcher[1].race_places[2]);
    foreach (kind_seen[k]) need(kind_seen[k] > 0, $sformatf("no racing post of kind %0d", k));
    need(cancel_lost >= 3 && cancel_won >= 3, $sformatf(
         "cancels taken after the message %0d, before %0d", cancel_lost, cancel_won));
    need(post_first >= 3 && msg_first >= 3, $sformatf(
         "posts taken before the message %0d, after %0d", post_first, msg_first));
    race_counters(ctxs);
    mk_finish();
  endtask

  // cycle of the nth event of a kind and context at B, or -1
  function longint nth_event_cycle(bit [3:0] kind, int ctx, int nth);
    int n;
    n = 0;
    foreach (sb.ev_log[1][k]) begin
      if (sb.ev_log[1][k][127:124] != kind || int'(sb.ev_log[1][k][15:0]) != ctx) continue;
      if (n == nth) return sb.ev_cycle[1][k];
      n++;
    end
    return -1;
  endfunction

  // a done event taken after the last beat of every message of its context in msgs
  function void done_after(bit [3:0] kind, int ctx, int nth, brg_pkt msgs[$], string what);
    longint t;
    longint last;
    string  name;
    t = nth_event_cycle(kind, ctx, nth);
    last = 0;
    foreach (msgs[i])
    if (int'(msgs[i].cmd.ctx) == ctx && msgs[i].t_eject > last) last = msgs[i].t_eject;
    name = ev_name(kind);
    need(t > 0 && t > last, $sformatf(
         "context %0d: %s taken at cycle %0d, the last of its %s delivered at %0d",
         ctx,
         name,
         t,
         what,
         last
         ));
    done_gap[kind].push_back(t - last);
    done_since[kind].push_back(t - done_t_cmds);
  endfunction

  function void done_hold(bit on);
    for (int s = 0; s < M_STREAMS; s++) env.ej[1].mode[s] = on ? 1 : 0;
    env.ej[1].ready_pct = 50;
  endfunction

  // Sixteen contexts at once, four of each case, with their results held at the ejection
  // streams of B: a chain cut by a message, a chain cut by a post, CTX_DISABLE, and RESUME_CTX
  // with HANDED_OFF results waiting. No done event may be taken before the last beat of the
  // results it waits for, and each context matches again afterwards.
  task done_order();
    int ctxs[$];
    brg_pkt held_pre[$];
    brg_pkt held_cut[$];
    brg_pkt after[$];
    brg_pkt m;
    int c;
    env.bringup();
    race_mode();
    env.evt[1].ready_pct = 100;
    race_cookie = 32'h5200_0000;
    for (int i = 0; i < 16; i++) begin
      ctxs.push_back(DONE_CTX + i);
      enable_ctx(1, DONE_CTX + i, 32'(i) << 24);
    end
    race_settle();

    // resume cases: cut by seventeen posts now, nothing in flight
    for (int i = 12; i < 16; i++)
      for (int n = 0; n < 17; n++)
        env.post_cmd(1, RC_POST, 16'(DONE_CTX + i), 24'h300, 32'h3300, race_cookie++);
    // posts the held messages match: two exact, one ANY_SOURCE, one masked
    for (int i = 0; i < 12; i++) begin
      c = DONE_CTX + i;
      env.post_cmd(1, RC_POST, 16'(c), 24'h10, 32'h1000, race_cookie++);
      env.post_cmd(1, RC_POST, 16'(c), 24'h11, 32'h1100, race_cookie++);
      env.post_cmd(1, RC_POST, 16'(c), 24'h0, 32'h1200, race_cookie++, 1);
      env.post_cmd(1, RC_POST, 16'(c), 24'h13, 32'h1300, race_cookie++, 0, 0, 0, 32'hFF);
      if (i >= 8) env.post_cmd(1, RC_POST, 16'(c), 24'h50, 32'h5000, race_cookie++);
    end
    race_settle();
    for (int i = 12; i < 16; i++) wait_event(1, EV_HANDOFF_DONE, DONE_CTX + i, 1, 5000);

    // results held: four matched and six stored per context, in classes 0 to 3 by case
    done_hold(1);
    for (int i = 0; i < 12; i++) begin
      c = DONE_CTX + i;
      held_pre.push_back(message(i / 4, c, 24'h10, 32'h1000, 0));
      held_pre.push_back(message(i / 4, c, 24'h11, 32'h1100, 64));
      held_pre.push_back(message(i / 4, c, 24'h12, 32'h1200, 0));
      held_pre.push_back(message(i / 4, c, 24'h13, 32'h13A5, 0));
      for (int n = 0; n < (i < 4 ? 16 : 6); n++)
      held_pre.push_back(message(i / 4, c, 24'h20, 32'h2000, 0));
    end
    // the chain cut by a message, and HANDED_OFF results behind it
    for (int i = 0; i < 4; i++)
      for (int n = 0; n < 3; n++) held_cut.push_back(message(0, DONE_CTX + i, 24'h20, 32'h2000, 0));
    for (int i = 12; i < 16; i++)
      for (int n = 0; n < 5; n++) held_cut.push_back(message(3, DONE_CTX + i, 24'h20, 32'h2000, 0));
    race_arrived(held_pre, "held results");
    race_arrived(held_cut, "held hand-off results");
    env.wait_cycles(400);

    // The cuts, disables and resumes while every result is held. The hold outlasts the
    // purges, so a done event that did not wait for its results would be taken in it.
    done_t_cmds = sb.now;
    for (int i = 4; i < 8; i++)
      for (int n = 0; n < 17; n++)
        env.post_cmd(1, RC_POST, 16'(DONE_CTX + i), 24'h400, 32'h4400, race_cookie++);
    for (int i = 8; i < 12; i++) env.post_cmd(1, RC_CTX_DISABLE, 16'(DONE_CTX + i));
    for (int i = 12; i < 16; i++) env.post_cmd(1, RC_RESUME_CTX, 16'(DONE_CTX + i));
    env.wait_cycles(DONE_HOLD);
    for (int i = 0; i < 8; i++) begin
      need(event_count(1, EV_HANDOFF, DONE_CTX + i) == 1, $sformatf(
           "context %0d: no HANDOFF while its results are held", DONE_CTX + i));
      need(event_count(1, EV_HANDOFF_DONE, DONE_CTX + i) == 0, $sformatf(
           "context %0d: HANDOFF_DONE while its results are held", DONE_CTX + i));
    end
    for (int i = 8; i < 12; i++)
      need(event_count(1, EV_DISABLE_DONE, DONE_CTX + i) == 0, $sformatf(
           "context %0d: DISABLE_DONE while its results are held", DONE_CTX + i));
    for (int i = 12; i < 16; i++)
      need(event_count(1, EV_RESUME_DONE, DONE_CTX + i) == 0, $sformatf(
           "context %0d: RESUME_DONE while its HANDED_OFF results are held", DONE_CTX + i));

    // release, and every done event after the deliveries it waits for
    done_hold(0);
    race_delivered(held_pre, "held results");
    race_delivered(held_cut, "held hand-off results");
    for (int i = 0; i < 8; i++) wait_event(1, EV_HANDOFF_DONE, DONE_CTX + i, 1, 20000);
    for (int i = 8; i < 12; i++) wait_event(1, EV_DISABLE_DONE, DONE_CTX + i, 1, 20000);
    for (int i = 12; i < 16; i++) wait_event(1, EV_RESUME_DONE, DONE_CTX + i, 1, 20000);
    for (int i = 0; i < 8; i++) done_after(EV_HANDOFF_DONE, DONE_CTX + i, 0, held_pre, "results");
    for (int i = 8; i < 12; i++) done_after(EV_DISABLE_DONE, DONE_CTX + i, 0, held_pre, "results");
    for (int i = 12; i < 16; i++)
      done_after(EV_RESUME_DONE, DONE_CTX + i, 0, held_cut, "HANDED_OFF results");
    foreach (done_gap[k]) begin
      longint gaps [$];
      longint since[$];
      gaps  = done_gap[k];
      since = done_since[k];
      gaps.sort();
      since.sort();
      $display("done_order: %s taken %0d to %0d cycles after the last result it waits for",
               ev_name(k), gaps[0], gaps[$]);
      $display("done_order: %s taken %0d to %0d cycles after the first command", ev_name(k),
               since[0], since[$]);
    end
    foreach (held_cut[i])
      need(held_cut[i].seen_status == ST_HANDED_OFF, $sformatf(
           "context %0d: a message behind the cut has status %0d",
           held_cut[i].cmd.ctx,
           held_cut[i].seen_status
           ));
    race_settle();

    // back to hardware: resume the cut contexts, enable the disabled ones
    for (int i = 0; i < 8; i++) env.post_cmd(1, RC_RESUME_CTX, 16'(DONE_CTX + i));
    for (int i = 8; i < 12; i++) enable_ctx(1, DONE_CTX + i, 32'h8000_0000);
    race_settle();
    for (int i = 0; i < 8; i++) wait_event(1, EV_RESUME_DONE, DONE_CTX + i, 1, 20000);
    race_settle();

    // traffic after: a stored header of an old key is taken by a post, an old key matches a
    // new post, and the keys of the purged posts find nothing
    for (int i = 0; i < 16; i++) begin
      c = DONE_CTX + i;
      after.push_back(message(1, c, 24'h10, 32'h1000, 0));
      after.push_back(message(1, c, 24'h20, 32'h2000, 64));
      if (i >= 4 && i < 8) after.push_back(message(1, c, 24'h400, 32'h4400, 0));
      if (i >= 8 && i < 12) after.push_back(message(1, c, 24'h50, 32'h5000, 0));
      if (i >= 12) after.push_back(message(1, c, 24'h300, 32'h3300, 0));
    end
    race_delivered(after, "messages after the cases");
    foreach (after[i])
      need(after[i].seen_status == ST_UNEXPECTED, $sformatf(
           "context %0d: message after the purge has status %0d",
           after[i].cmd.ctx,
           after[i].seen_status
           ));
    race_settle();
    for (int i = 0; i < 16; i++) begin
      c = DONE_CTX + i;
      env.post_cmd(1, RC_POST, 16'(c), 24'h20, 32'h2000, race_cookie++);
      env.post_cmd(1, RC_POST, 16'(c), 24'h0, 32'h1000, race_cookie++, 1);
      env.post_cmd(1, RC_POST, 16'(c), 24'h30, 32'h3000, race_cookie++);
    end
    race_settle();
    after.delete();
    for (int i = 0; i < 16; i++) after.push_back(message(2, DONE_CTX + i, 24'h30, 32'h3000, 0));
    race_delivered(after, "matched messages after the cases");
    foreach (after[i])
      need(after[i].seen_status == ST_MATCHED, $sformatf(
           "context %0d: message after the cases has status %0d",
           after[i].cmd.ctx,
           after[i].seen_status
           ));
    race_settle();
    race_cleanup(ctxs);
    race_counters(ctxs);
    mk_finish();
  endtask
