  // matching soak at B. a context starts a batch of messages or of commands only when
  // its last batch has taken effect in the engine and in the model (messages delivered,
  // commands accepted MS_SETTLE cycles ago), so its operations reach both in one
  // order. other contexts on the same chain may not, so an append is offered only
  // while the chain's bound, every entry its contexts hold or may still add, leaves room.
  localparam int MS_MAX = 64;
  localparam int MS_SETTLE = 400;
  localparam int MS_SPACES = 7;
  localparam int MS_BINS = 2048;
  localparam int MS_KEYS = 3;
  localparam int MS_IDLE_LIMIT = 4000;

  // purges run one at a time and each scans the posted rows, so few run at once
  localparam int MS_PROCEDURES = 4;

  // roles of a context
  localparam int MS_TRAFFIC = 0;
  localparam int MS_FILLER = 1;
  localparam int MS_BYSTANDER = 2;

  // hand-off stages of msoak_handoff
  localparam int MS_RUN = 0;
  localparam int MS_CUT = 1;
  localparam int MS_CUT_TRAFFIC = 2;
  localparam int MS_CUT_DONE = 3;
  localparam int MS_PURGE = 4;
  localparam int MS_REENABLE = 5;

  int ms_n;
  int ms_ctx[MS_MAX];
  int ms_role[MS_MAX];
  int ms_cls[MS_MAX];
  brg_pkt ms_out[MS_MAX][$];
  int ms_cmd_last[MS_MAX];
  longint ms_quiet_at[MS_MAX];
  longint ms_next_at[MS_MAX];
  bit [3:0] ms_wait_kind[MS_MAX];
  int ms_wait_count[MS_MAX];
  bit ms_dirty[MS_MAX];
  bit [3:0] ms_purge_kind[MS_MAX];
  int ms_purge_target[MS_MAX];
  longint ms_purge_at[MS_MAX];
  int ms_purge_ctx[$];
  bit [3:0] ms_purge_done[$];
  int ms_purge_nth[$];
  longint ms_purge_cycle[$];
  int ms_stage[MS_MAX];
  int ms_cut_batches[MS_MAX];
  bit [23:0] ms_rank[MS_MAX][MS_KEYS];
  bit [31:0] ms_tag[MS_MAX][MS_KEYS];
  bit ms_hot[MS_MAX];

  // chain bounds, posted indexes 0 to 3 and header lists 4 to 6
  int ms_sum[MS_SPACES][MS_BINS];
  int ms_own[MS_MAX][int];
  int ms_lock[int];
  int ms_max_chain;

  // events of B
  int ms_evc[16][int];
  int ms_ev_done;

  // posts as issued, purged entries
  bit [31:0] ms_cookie;
  rcmd_t ms_posted[bit [31:0]];
  brg_pkt ms_msgs[$];
  bit [31:0] ms_purged_posts[$];
  bit [31:0] ms_purged_stamps[$];

  // cut messages and their HANDOFF_DONE
  brg_pkt ms_cut_msg[$];
  int ms_cut_nth[$];
  int ms_wild_posts;
  int ms_cancels;
  int ms_cuts[4];
  int ms_purges;
  int ms_reenables;
  int ms_regime;
  int ms_full_rule[3];
  bit ms_clearing;
  bit ms_issue;
  bit ms_handoffs;
  int ms_background_pct;
  longint ms_last_op;

  function match_model ms_model();
    return sb.matcher[1].ref_model;
  endfunction

  function int ms_count(bit [3:0] kind, int ctx);
    return ms_evc[kind].exists(ctx) ? ms_evc[kind][ctx] : 0;
  endfunction

  function void ms_events();
    bit [127:0] rec;
    int ctx;
    while (ms_ev_done < sb.ev_log[1].size()) begin
      rec = sb.ev_log[1][ms_ev_done];
      ctx = (rec[127:124] == EV_ERROR) ? int'(rec[43:28]) : int'(rec[15:0]);
      ms_evc[rec[127:124]][ctx] = ms_count(rec[127:124], ctx) + 1;
      ms_ev_done++;
    end
  endfunction

  // chain bounds

  function void ms_add(int i, int space, bit [10:0] bin);
    int k;
    k = space * MS_BINS + int'(bin);
    ms_own[i][k] = ms_own[i].exists(k) ? ms_own[i][k] + 1 : 1;
    ms_sum[space][bin]++;
  endfunction

  function bit ms_fits(int i, int space, bit [10:0] bin);
    int k;
    k = space * MS_BINS + int'(bin);
    if (ms_lock.exists(k) && ms_lock[k] != i) return 0;
    return ms_sum[space][bin] < match_model::CHAIN_LIMIT;
  endfunction

  function bit ms_free_bin(int space, bit [10:0] bin);
    return ms_sum[space][bin] == 0 && !ms_lock.exists(space * MS_BINS + int'(bin));
  endfunction

  // bounds of a settled context
  function void ms_recount(int i);
    match_model m;
    int c;
    int len;
    m = ms_model();
    c = ms_ctx[i];
    foreach (ms_own[i][k]) ms_sum[k/MS_BINS][k%MS_BINS] -= ms_own[i][k];
    ms_own[i].delete();
    foreach (m.posts[c][p]) begin
      ms_add(i, m.posts[c][p].index, m.posts[c][p].bin);
      len = m.posted_len[m.posts[c][p].index][m.posts[c][p].bin];
      if (len > ms_max_chain) ms_max_chain = len;
    end
    foreach (m.headers[c][h]) begin
      ms_add(i, 4, m.headers[c][h].bin_exact);
      ms_add(i, 5, m.headers[c][h].bin_any_src);
      ms_add(i, 6, m.headers[c][h].bin_any_tag);
      len = m.unexp_len[0][m.headers[c][h].bin_exact];
      if (len > ms_max_chain) ms_max_chain = len;
    end
  endfunction

  function void ms_unlock(int i);
    int keys[$];
    foreach (ms_lock[k]) if (ms_lock[k] == i) keys.push_back(k);
    foreach (keys[k]) ms_lock.delete(keys[k]);
  endfunction

  // context slots

  function int ms_slot(int ctx, int role, int cls);
    int i;
    i = ms_n++;
    ms_ctx[i] = ctx;
    ms_role[i] = role;
    ms_cls[i] = cls;
    ms_cmd_last[i] = -1;
    ms_quiet_at[i] = 0;
    ms_next_at[i] = 0;
    ms_wait_count[i] = 0;
    ms_stage[i] = MS_RUN;
    return i;
  endfunction

  // a hot pool folds every key to one exact bin shared with other hot contexts, every
  // tag to one (context, tag) bin and every rank to one (context, rank) bin
  function void ms_keys(int i, bit hot, bit [10:0] exact_bin);
    bit [23:0] rank;
    bit [31:0] tag;
    bit [10:0] d;
    rank = 24'($urandom);
    tag = $urandom;
    ms_hot[i] = hot;
    if (hot) tag[10:0] = tag[10:0] ^ match_model::bin_exact(16'(ms_ctx[i]), rank, tag) ^ exact_bin;
    for (int k = 0; k < MS_KEYS; k++) begin
      if (hot) begin
        d = (k == 0) ? 11'd0 : 11'($urandom_range(2047, 1));
        ms_rank[i][k] = rank ^ (24'(d) << 1) ^ (24'(d) << 12);
        d = (k == 0) ? 11'd0 : 11'($urandom_range(2047, 1));
        ms_tag[i][k] = tag ^ 32'(d) ^ (32'(d) << 11);
      end else begin
        ms_rank[i][k] = 24'($urandom);
        ms_tag[i][k] = $urandom;
      end
    end
  endfunction

  function void ms_update(int i);
    for (int k = ms_out[i].size() - 1; k >= 0; k--) begin
      if (ms_out[i][k].delivered) begin
        if (ms_out[i][k].t_eject > ms_last_op) ms_last_op = ms_out[i][k].t_eject;
        ms_out[i].delete(k);
      end
    end
    if (ms_cmd_last[i] >= 0 && env.cmd[1].accepted > ms_cmd_last[i]) begin
      ms_cmd_last[i] = -1;
      ms_quiet_at[i] = env.cycle + longint'(MS_SETTLE);
      if (env.cycle > ms_last_op) ms_last_op = env.cycle;
    end
    if (ms_wait_count[i] > 0 && ms_count(ms_wait_kind[i], ms_ctx[i]) >= ms_wait_count[i])
      ms_wait_count[i] = 0;
    if (ms_purge_target[i] > 0 && ms_count(ms_purge_kind[i], ms_ctx[i]) >= ms_purge_target[i])
      ms_purge_target[i] = 0;
    if (ms_dirty[i] && ms_settled(i) && ms_purge_target[i] == 0) begin
      ms_recount(i);
      ms_dirty[i] = 0;
    end
  endfunction

  function bit ms_settled(int i);
    return ms_out[i].size() == 0 && ms_cmd_last[i] < 0 && env.cycle >= ms_quiet_at[i] &&
        ms_wait_count[i] == 0;
  endfunction

  // a context whose purge has not ended keeps its old bounds
  function bit ms_ready(int i);
    return ms_settled(i) && (!ms_dirty[i] || ms_purge_target[i] > 0) && env.cycle >= ms_next_at[i];
  endfunction

  function void ms_wait_for(int i, bit [3:0] kind);
    ms_wait_kind[i] = kind;
    ms_wait_count[i] = ms_count(kind, ms_ctx[i]) + 1;
  endfunction

  // operations

  function int ms_len();
    return ($urandom_range(9) == 0) ? $urandom_range(1024) : $urandom_range(128);
  endfunction

  function brg_pkt ms_message(int i, bit [23:0] rank, bit [31:0] tag, bit in_order,
                              bit check = 1);
    bit [10:0] key_bins[3];
    send_t c;
    brg_pkt p;
    key_bins[0] = match_model::bin_exact(16'(ms_ctx[i]), rank, tag);
    key_bins[1] = match_model::bin_any_src(16'(ms_ctx[i]), tag);
    key_bins[2] = match_model::bin_any_tag(16'(ms_ctx[i]), rank);
    if (check) for (int k = 0; k < 3; k++) if (!ms_fits(i, 4 + k, key_bins[k])) return null;
    for (int k = 0; k < 3; k++) ms_add(i, 4 + k, key_bins[k]);
    c = env.cmd_of(1, in_order ? ms_cls[i] : $urandom_range(3), in_order, ms_len(), OPC_MSG,
                   16'(ms_ctx[i]), rank, tag);
    p = env.send_cmd(0, in_order ? ms_cls[i] % 2 : $urandom_range(1), c);
    ms_out[i].push_back(p);
    ms_msgs.push_back(p);
    ms_dirty[i] = 1;
    return p;
  endfunction

  function void ms_command(int i, bit [2:0] op, bit [23:0] rank = 0, bit [31:0] tag = 0,
                           bit [31:0] cookie = 0, bit any_src = 0, bit any_tag = 0);
    ms_cmd_last[i] = env.cmd[1].accepted + env.cmd[1].queue.size();
    ms_quiet_at[i] = 0;
    ms_dirty[i] = 1;
    env.post_cmd(1, op, 16'(ms_ctx[i]), rank, tag, cookie, any_src, any_tag);
  endfunction

  // the field a wildcard ignores carries junk, which a cancel repeats
  function bit ms_post(int i, bit [23:0] rank, bit [31:0] tag, bit any_src, bit any_tag,
                       bit check = 1);
    int index;
    bit [10:0] bin;
    rcmd_t r;
    index = match_model::post_index(any_src, any_tag);
    bin = match_model::post_bin(16'(ms_ctx[i]), rank, any_src, tag, any_tag);
    if (check && !ms_fits(i, index, bin)) return 0;
    ms_add(i, index, bin);
    r.op = RC_POST;
    r.ctx = 16'(ms_ctx[i]);
    r.rank = rank;
    r.tag = tag;
    r.cookie = ms_cookie++;
    r.any_src = any_src;
    r.any_tag = any_tag;
    r.repin = 0;
    ms_posted[r.cookie] = r;
    if (any_src || any_tag) ms_wild_posts++;
    ms_command(i, RC_POST, rank, tag, r.cookie, any_src, any_tag);
    return 1;
  endfunction

  function void ms_cancel(int i, bit hit);
    match_model m;
    rcmd_t r;
    int c;
    m = ms_model();
    c = ms_ctx[i];
    ms_cancels++;
    if (hit && m.posts[c].size() > 0) begin
      r = ms_posted[m.posts[c][$urandom_range(m.posts[c].size()-1)].cookie];
      ms_command(i, RC_CANCEL, r.rank, r.tag, r.cookie, r.any_src, r.any_tag);
    end else begin
      ms_command(i, RC_CANCEL, ms_rank[i][0], ms_tag[i][0], 32'hDEAD_0000 ^ ms_cookie, 0, 0);
    end
  endfunction

  // pool key, stored header or live post
  function void ms_pick_key(int i, bit for_post, output bit [23:0] rank, output bit [31:0] tag);
    match_model m;
    int c;
    m = ms_model();
    c = ms_ctx[i];
    rank = ms_rank[i][$urandom_range(MS_KEYS-1)];
    tag = ms_tag[i][$urandom_range(MS_KEYS-1)];
    if (!for_post && m.posts[c].size() > 0 && (i % 3 == 0 || $urandom_range(9) < 7)) begin
      match_model::post_t p;
      p = m.posts[c][$urandom_range(m.posts[c].size()-1)];
      if (!p.any_src) rank = p.rank;
      if (!p.any_tag) tag = p.tag;
    end
    if (for_post && m.headers[c].size() > 0 && $urandom_range(9) < 3) begin
      match_model::header_t h;
      h = m.headers[c][$urandom_range(m.headers[c].size()-1)];
      rank = h.rank;
      tag = h.tag;
    end
  endfunction

  function void ms_message_batch(int i, int most);
    int n;
    bit in_order;
    bit [23:0] rank;
    bit [31:0] tag;
    n = $urandom_range(most, 1);
    in_order = (n > 1) || $urandom_range(1) == 1;
    for (int k = 0; k < n; k++) begin
      ms_pick_key(i, 0, rank, tag);
      void'(ms_message(i, rank, tag, in_order));
    end
  endfunction

  function void ms_command_batch(int i, int most);
    int n;
    int pick;
    bit [23:0] rank;
    bit [31:0] tag;
    n = $urandom_range(most, 1);
    for (int k = 0; k < n; k++) begin
      pick = $urandom_range(99);
      ms_pick_key(i, 1, rank, tag);
      if (pick < 40) void'(ms_post(i, rank, tag, 0, 0));
      else if (pick < 55) void'(ms_post(i, 24'($urandom), tag, 1, 0));
      else if (pick < 70) void'(ms_post(i, rank, $urandom, 0, 1));
      else if (pick < 77) void'(ms_post(i, 24'($urandom), $urandom, 1, 1));
      else if (pick < 95) ms_cancel(i, 1);
      else ms_cancel(i, 0);
    end
  endfunction

  // traffic context
  function void ms_act_traffic(int i);
    if (ms_model().state_of(ms_ctx[i]) != match_model::CTX_ON) return;
    // lean to posts or messages
    if ($urandom_range(99) < 15 + 35 * (i % 3)) ms_message_batch(i, 5);
    else ms_command_batch(i, 4);
    ms_next_at[i] = env.cycle + longint'($urandom_range(150));
  endfunction

  // DATA in both directions
  function void ms_background();
    for (int s = 0; s < M_STREAMS; s++) begin
      if ($urandom_range(99) >= ms_background_pct) continue;
      if (env.inj[0].queue[s].size() < 4)
        void'(env.send(0, s, 1, $urandom_range(7), 0, $urandom_range(512)));
      if (env.inj[1].queue[s].size() < 4)
        void'(env.send(1, s, 0, $urandom_range(7), 0, $urandom_range(512)));
    end
  endfunction

  function void ms_step();
    ms_events();
    for (int i = 0; i < ms_n; i++) ms_update(i);
    if (!ms_issue) return;
    ms_background();
    if (env.cmd[1].queue.size() > 24) return;
    for (int i = 0; i < ms_n; i++) begin
      if (!ms_ready(i)) continue;
      if (ms_role[i] == MS_BYSTANDER) ms_act_bystander(i);
      else if (ms_role[i] != MS_TRAFFIC) continue;
      else if (ms_handoffs && ms_stage[i] != MS_RUN) ms_act_handoff(i);
      else if (ms_handoffs && ms_procedures() < MS_PROCEDURES && $urandom_range(99) < 8)
        ms_act_handoff(i);
      else if (ms_stage[i] == MS_RUN && $urandom_range(99) < 90) ms_act_traffic(i);
    end
  endfunction

  task ms_cycles(int n);
    for (int k = 0; k < n; k += 4) begin
      env.wait_cycles(4);
      ms_step();
    end
  endtask

  function int ms_procedures();
    int n;
    n = 0;
    for (int i = 0; i < ms_n; i++) if (ms_stage[i] != MS_RUN) n++;
    return n;
  endfunction

  function bit ms_all_settled();
    for (int i = 0; i < ms_n; i++) if (!ms_settled(i) || ms_dirty[i]) return 0;
    return env.cmd[1].queue.size() == 0;
  endfunction

  // settle, then stores and contexts against the model
  task ms_quiesce(string where, int limit = 60000);
    int n;
    bit [31:0] data;
    match_model m;
    bit was;
    was = ms_issue;
    ms_issue = 0;
    n = 0;
    while (!ms_all_settled() && n < limit) begin
      ms_cycles(16);
      n += 16;
    end
    need(ms_all_settled(), $sformatf("%s: contexts not settled within %0d cycles", where, limit));
    if (!ms_all_settled()) ms_list_unsettled();
    m = ms_model();
    env.read_ok(1, R_STORE_STATUS, data);
    $display("%s: cycle %0d, STORE_STATUS %h, model %0d posted and %0d unexpected free", where,
             env.cycle, data, m.posted_free(), m.unexp_free());
    if (int'(data[13:0]) != m.posted_free() || int'(data[29:16]) != m.unexp_free())
      sb.fail($sformatf(
              "%s: STORE_STATUS %h, model %0d posted and %0d unexpected free",
              where,
              data,
              m.posted_free(),
              m.unexp_free()
              ));
    sb.checks++;
    for (int k = 0; k < 4 && ms_n > 0; k++) begin
      int i;
      i = $urandom_range(ms_n - 1);
      env.write_ok(1, R_CTX_SELECT, 32'(ms_ctx[i]));
      env.read_ok(1, R_CTX_STATE, data);
      if (data != ctx_state_code(1, ms_ctx[i]))
        sb.fail($sformatf("%s: context %0d CTX_STATE %0d, model %0d", where, ms_ctx[i], data,
                          ctx_state_code(1, ms_ctx[i])));
      if (m.state_of(ms_ctx[i]) == match_model::CTX_ON) begin
        env.read_ok(1, R_CTX_NEXT_SEQ, data);
        if (data != m.seq_next[ms_ctx[i]])
          sb.fail($sformatf("%s: context %0d CTX_NEXT_SEQ %h, model %h", where, ms_ctx[i], data,
                            m.seq_next[ms_ctx[i]]));
      end
      sb.checks++;
    end
    ms_issue = was;
  endtask

  function void ms_list_unsettled();
    for (int i = 0; i < ms_n; i++) begin
      if (ms_settled(i) && !ms_dirty[i]) continue;
      $display(
          "  context %0d: stage %0d, model state %0d, %0d messages out, command %0d (%0d accepted), waits for %s %0d (seen %0d), purge %s %0d since cycle %0d (seen %0d)",
          ms_ctx[i], ms_stage[i], ms_model().state_of(ms_ctx[i]), ms_out[i].size(), ms_cmd_last[i],
          env.cmd[1].accepted, ev_name(ms_wait_kind[i]), ms_wait_count[i],
          ms_count(ms_wait_kind[i], ms_ctx[i]), ev_name(ms_purge_kind[i]), ms_purge_target[i],
          ms_purge_at[i], ms_count(ms_purge_kind[i], ms_ctx[i]));
      foreach (ms_out[i][k]) $display("    %s", ms_out[i][k].describe());
    end
  endfunction

  // time from each purge command to its completion event
  function longint ms_purge_times();
    longint worst;
    worst = 0;
    foreach (ms_purge_ctx[k]) begin
      int nth;
      longint t;
      nth = 0;
      t = -1;
      foreach (sb.ev_log[1][e])
      if (sb.ev_log[1][e][127:124] == ms_purge_done[k] && int'(sb.ev_log[1][e][15:0]) == ms_purge_ctx[k]) begin
        nth++;
        if (nth == ms_purge_nth[k]) t = sb.ev_cycle[1][e];
      end
      if (t - ms_purge_cycle[k] > worst) worst = t - ms_purge_cycle[k];
      if ($test$plusargs("purge_trace"))
        $display("%s: purge of context %0d queued at cycle %0d, %s at %0d", name, ms_purge_ctx[k],
                 ms_purge_cycle[k], ev_name(ms_purge_done[k]), t);
    end
    return worst;
  endfunction

  // entries a purge takes
  function void ms_note_purge(int i, bit [3:0] kind);
    match_model m;
    int c;
    m = ms_model();
    c = ms_ctx[i];
    ms_purge_kind[i] = kind;
    ms_purge_target[i] = ms_count(kind, c) + 1;
    ms_purge_at[i] = env.cycle;
    ms_purge_ctx.push_back(c);
    ms_purge_done.push_back(kind);
    ms_purge_nth.push_back(ms_purge_target[i]);
    ms_purge_cycle.push_back(env.cycle);
    foreach (m.posts[c][p]) ms_purged_posts.push_back(m.posts[c][p].cookie);
    foreach (m.headers[c][h]) begin
      if (m.stamp_seen.exists(m.headers[c][h].stamp))
        ms_purged_stamps.push_back(m.stamp_seen[m.headers[c][h].stamp]);
      else sb.fail($sformatf("context %0d: a purged header has no stamp seen", c));
    end
    ms_purges++;
  endfunction

  // post for each header, cancel for each post
  task ms_cleanup();
    match_model m;
    int c;
    int rounds;
    bit left;
    m = ms_model();
    ms_issue = 0;
    for (rounds = 0; rounds < 6; rounds++) begin
      ms_quiesce($sformatf("cleanup round %0d", rounds));
      left = 0;
      for (int i = 0; i < ms_n; i++) begin
        c = ms_ctx[i];
        if (m.state_of(c) != match_model::CTX_ON) continue;
        foreach (m.headers[c][h]) begin
          void'(ms_post(i, m.headers[c][h].rank, m.headers[c][h].tag, 0, 0, 0));
          left = 1;
        end
        foreach (m.posts[c][p]) begin
          rcmd_t r;
          r = ms_posted[m.posts[c][p].cookie];
          ms_command(i, RC_CANCEL, r.rank, r.tag, r.cookie, r.any_src, r.any_tag);
          left = 1;
        end
      end
      if (!left) break;
      while (env.cmd[1].queue.size() > 0) ms_cycles(16);
    end
    need(m.posted_free() == match_model::POSTED_ENTRIES &&
         m.unexp_free() == match_model::UNEXP_ENTRIES,
         "the model still holds entries after the cleanup");
  endtask

  // drain check
  task ms_drain_check();
    int fate[bit [31:0]];
    int used[bit [31:0]];
    bit [31:0] data;
    bit [127:0] rec;
    longint t_idle;
    int events;
    int bad;
    int headers;
    bit idle;
    ms_cleanup();
    idle = 0;
    while (!idle && env.cycle < ms_last_op + longint'(MS_IDLE_LIMIT)) begin
      env.read_ok(1, R_STORE_STATUS, data);
      idle = (data == 32'h2000_2000);
      for (int i = 0; i < ms_n && idle; i++) begin
        bit [31:0] state;
        env.write_ok(1, R_CTX_SELECT, 32'(ms_ctx[i]));
        env.read_ok(1, R_CTX_STATE, state);
        if (state != ctx_state_code(1, ms_ctx[i])) idle = 0;
      end
    end
    t_idle = env.cycle;
    $display("%s: engine idle %0d cycles after the last operation (limit %0d)", name,
             t_idle - ms_last_op, MS_IDLE_LIMIT);
    need(idle, $sformatf(
         "STORE_STATUS %h or a context state not at rest %0d cycles after the last operation",
         data,
         MS_IDLE_LIMIT
         ));
    env.drain(100000);
    ms_quiesce("drain");

    // one fate per post
    foreach (sb.ev_log[1][k]) begin
      rec = sb.ev_log[1][k];
      case (rec[127:124])
        EV_MATCH: begin
          fate[rec[47:16]] = fate.exists(rec[47:16]) ? fate[rec[47:16]] + 1 : 1;
          used[rec[79:48]] = used.exists(rec[79:48]) ? used[rec[79:48]] + 1 : 1;
        end
        EV_CANCEL_DONE, EV_POST_REJECTED:
          fate[rec[47:16]] = fate.exists(rec[47:16]) ? fate[rec[47:16]] + 1 : 1;
        default: ;
      endcase
    end
    foreach (ms_msgs[k])
    if (ms_msgs[k].delivered && ms_msgs[k].seen_status == ST_MATCHED)
      fate[ms_msgs[k].seen_handle] = fate.exists(ms_msgs[k].seen_handle) ?
          fate[ms_msgs[k].seen_handle] + 1 : 1;
    foreach (ms_purged_posts[k])
      fate[ms_purged_posts[k]] = fate.exists(ms_purged_posts[k]) ? fate[ms_purged_posts[k]] + 1 : 1;
    bad = 0;
    foreach (ms_posted[cookie]) begin
      sb.checks++;
      if (!fate.exists(cookie) || fate[cookie] != 1) begin
        bad++;
        if (bad <= 10)
          sb.fail($sformatf("post cookie %h of context %0d left the store %0d times", cookie,
                            ms_posted[cookie].ctx, fate.exists(cookie) ? fate[cookie] : 0));
      end
    end
    need(bad == 0, $sformatf("%0d posts without exactly one fate", bad));

    // one fate per stored header
    foreach (ms_purged_stamps[k])
      used[ms_purged_stamps[k]] = used.exists(ms_purged_stamps[k]) ?
          used[ms_purged_stamps[k]] + 1 : 1;
    bad = 0;
    headers = 0;
    foreach (ms_msgs[k]) begin
      bit [31:0] stamp;
      if (!ms_msgs[k].delivered || ms_msgs[k].seen_status != ST_UNEXPECTED) continue;
      headers++;
      stamp = ms_msgs[k].seen_handle;
      sb.checks++;
      if (!used.exists(stamp) || used[stamp] != 1) begin
        bad++;
        if (bad <= 10)
          sb.fail($sformatf("%s: stored header with stamp %h left the store %0d times",
                            ms_msgs[k].describe(), stamp, used.exists(stamp) ? used[stamp] : 0));
      end
    end
    need(bad == 0, $sformatf("%0d of %0d stored headers without exactly one fate", bad, headers));

    // no event once idle
    events = sb.ev_log[1].size();
    ms_cycles(1000);
    need(sb.ev_log[1].size() == events, "events raised after the engine was idle");
  endtask

  // HANDOFF_DONE after the cut message
  function void ms_check_cut_order();
    int bad;
    bad = 0;
    foreach (ms_cut_msg[k]) begin
      int nth;
      longint t;
      brg_pkt p;
      p = ms_cut_msg[k];
      nth = 0;
      t = -1;
      foreach (sb.ev_log[1][e])
      if (sb.ev_log[1][e][127:124] == EV_HANDOFF_DONE && sb.ev_log[1][e][15:0] == p.cmd.ctx) begin
        nth++;
        if (nth == ms_cut_nth[k]) t = sb.ev_cycle[1][e];
      end
      sb.checks++;
      if (t < 0 || !p.delivered || t <= p.t_eject) begin
        bad++;
        sb.fail($sformatf(
                "%s: HANDOFF_DONE %0d of its context taken at cycle %0d, the cut message delivered at %0d",
                p.describe(),
                ms_cut_nth[k],
                t,
                p.t_eject
                ));
      end
    end
    need(bad == 0 && ms_cut_msg.size() > 0, $sformatf(
         "%0d of %0d cuts by a message with HANDOFF_DONE out of order", bad, ms_cut_msg.size()));
  endfunction

  // context counters
  task ms_counters();
    bit [31:0] value[CC_COUNT];
    bit [31:0] state;
    bit [31:0] next_seq;
    int c;
    for (int k = 0; k < 4 && ms_n > 0; k++) begin
      c = ms_ctx[$urandom_range(ms_n - 1)];
      read_ctx(1, c, value, state, next_seq);
      for (int j = 0; j < CC_COUNT; j++)
      if (value[j] != sb.matcher[1].ctx_count[c][j])
        sb.fail($sformatf("context %0d counter %0d reads %0d, model %0d", c, j, value[j],
                          sb.matcher[1].ctx_count[c][j]));
      sb.checks++;
    end
  endtask

  function int ms_status(bit [2:0] status);
    return count_status(ms_msgs, status);
  endfunction

  function int ms_ports();
    bit seen[M_PORTS];
    int n;
    foreach (ms_msgs[k])
    if (ms_msgs[k].delivered && ms_msgs[k].rx_port >= 0) seen[ms_msgs[k].rx_port] = 1;
    n = 0;
    foreach (seen[p]) n += seen[p];
    return n;
  endfunction

  function int ms_ev_total(bit [3:0] kind);
    int n;
    n = 0;
    foreach (ms_evc[kind][c]) n += ms_evc[kind][c];
    return n;
  endfunction

  task ms_start(int contexts, int hot_every);
    bit [10:0] hot_bins[4];
    int c;
    int used[int];
    env.bringup();
    env.ej[1].mode[0] = 0;
    env.ej[1].mode[1] = 0;
    env.ej[1].ready_pct = 85;
    ms_cookie = 32'h5000_0000;
    ms_background_pct = 30;
    foreach (hot_bins[k]) hot_bins[k] = 11'($urandom);
    for (int k = 0; k < contexts; k++) begin
      int i;
      do c = $urandom_range(255); while (used.exists(c));
      used[c] = 1;
      i = ms_slot(c, MS_TRAFFIC, k % 4);
      ms_keys(i, hot_every > 0 && k % hot_every == 1, hot_bins[k%4]);
      enable_ctx(1, c, ($urandom_range(3) == 0) ? 32'hFFFF_FFF0 + $urandom_range(15) : $urandom);
    end
    env.wait_cycles(400);
    ms_issue = 1;
  endtask

  function void ms_report();
    $display(
        "%s: %0d messages (%0d MATCHED, %0d UNEXPECTED, %0d HANDED_OFF, %0d NOT_MATCHED) on %0d ports",
        name, ms_msgs.size(), ms_status(ST_MATCHED), ms_status(ST_UNEXPECTED),
        ms_status(ST_HANDED_OFF), ms_status(ST_NOT_MATCHED), ms_ports());
    $display(
        "%s: %0d posts (%0d with a wildcard), %0d cancels, %0d MATCH, %0d CANCEL_DONE, %0d CANCEL_MISS, %0d POST_REJECTED",
        name, ms_posted.size(), ms_wild_posts, ms_cancels, ms_ev_total(EV_MATCH),
        ms_ev_total(EV_CANCEL_DONE), ms_ev_total(EV_CANCEL_MISS), ms_ev_total(EV_POST_REJECTED));
    $display(
        "%s: %0d HANDOFF (chain %0d, posted full %0d, unexpected full %0d), %0d purges, %0d re-enables, longest chain %0d",
        name, ms_ev_total(EV_HANDOFF), ms_cuts[1], ms_cuts[2], ms_cuts[3], ms_purges, ms_reenables,
        ms_max_chain);
    $display("%s: longest time from a purge command to its completion event %0d cycles", name,
             ms_purge_times());
  endfunction

  task msoak_mixed();
    int event_pct[4] = '{70, 15, 100, 40};
    int eject_pct[4] = '{85, 60, 100, 30};
    ms_start(48, 3);
    for (int k = 0; k < 4; k++) begin
      env.evt[1].ready_pct = event_pct[k];
      env.ej[1].ready_pct = eject_pct[k];
      ms_cycles(25000);
      ms_quiesce($sformatf("checkpoint %0d", k));
    end
    env.evt[1].ready_pct = 70;
    env.ej[1].ready_pct = 85;
    ms_drain_check();
    ms_counters();
    ms_report();
    need(ms_status(ST_MATCHED) > 1000 && ms_status(ST_UNEXPECTED) > 1000,
         "too few MATCHED or UNEXPECTED messages");
    need(ms_ev_total(EV_MATCH) > 1000 && ms_ev_total(EV_CANCEL_DONE) > 100 &&
         ms_ev_total(EV_CANCEL_MISS) > 50, "too few MATCH, CANCEL_DONE or CANCEL_MISS events");
    need(ms_wild_posts > 500, "too few wildcard posts");
    need(ms_max_chain >= 12, $sformatf("longest chain %0d, expected 12 or more", ms_max_chain));
    need(ms_ports() == M_PORTS, "messages did not arrive on every port of B");
    need(ms_ev_total(EV_HANDOFF) == 0, "a hand-off although every chain was kept below the limit");
    finish();
  endtask

  // a cut is made on bins no other context uses, so that it does not depend on the
  // order in which the engine and the model take their operations
  function void ms_act_handoff(int i);
    match_model m;
    int c;
    bit [23:0] rank;
    bit [31:0] tag;
    bit [10:0] key_bins[3];
    bit ok;
    m = ms_model();
    c = ms_ctx[i];
    case (ms_stage[i])
      MS_RUN: begin
        if (m.state_of(c) != match_model::CTX_ON) return;
        if ($urandom_range(3) == 0) begin
          ms_note_purge(i, EV_DISABLE_DONE);
          ms_command(i, RC_CTX_DISABLE);
          ms_cut_batches[i] = 2;
          ms_stage[i] = MS_PURGE;
          return;
        end
        if ($urandom_range(9) == 0) begin
          // refused
          ms_command(i, ($urandom_range(1) == 1) ? RC_CTX_ENABLE : RC_RESUME_CTX, 0, 0, $urandom);
          return;
        end
        for (int tries = 0; tries < 20; tries++) begin
          rank = 24'($urandom);
          tag = $urandom;
          key_bins[0] = match_model::bin_exact(16'(c), rank, tag);
          key_bins[1] = match_model::bin_any_src(16'(c), tag);
          key_bins[2] = match_model::bin_any_tag(16'(c), rank);
          ok = ms_free_bin(0, key_bins[0]) && ms_free_bin(4, key_bins[0]) &&
              ms_free_bin(5, key_bins[1]) && ms_free_bin(6, key_bins[2]);
          if (ok) break;
        end
        foreach (m.posts[c][p]) if (m.posts[c][p].any_src && m.posts[c][p].any_tag) ok = 0;
        if (!ok) return;
        ms_lock[0*MS_BINS+int'(key_bins[0])] = i;
        ms_lock[4*MS_BINS+int'(key_bins[0])] = i;
        ms_lock[5*MS_BINS+int'(key_bins[1])] = i;
        ms_lock[6*MS_BINS+int'(key_bins[2])] = i;
        if ($urandom_range(1) == 1)
          for (int k = 0; k <= match_model::CHAIN_LIMIT; k++) void'(ms_post(i, rank, tag, 0, 0, 0));
        else begin
          brg_pkt last;
          for (int k = 0; k <= match_model::CHAIN_LIMIT; k++) last = ms_message(i, rank, tag, 1, 0);
          ms_cut_msg.push_back(last);
          ms_cut_nth.push_back(ms_count(EV_HANDOFF_DONE, c) + 1);
        end
        ms_stage[i] = MS_CUT;
      end
      MS_CUT: begin
        if (m.state_of(c) != match_model::CTX_HANDED_OFF) begin
          sb.fail($sformatf("context %0d: the model did not hand off at the chain limit", c));
          ms_stage[i] = MS_RUN;
          ms_unlock(i);
          return;
        end
        ms_cuts[1]++;
        ms_cut_batches[i] = $urandom_range(3, 1);
        ms_stage[i] = MS_CUT_TRAFFIC;
      end
      MS_CUT_TRAFFIC: begin
        // traffic after the cut
        if (ms_cut_batches[i] > 0) begin
          ms_cut_batches[i]--;
          case ($urandom_range(2))
            0: ms_message_batch(i, 4);
            1: ms_command_batch(i, 3);
            default: ms_command(i, RC_CTX_ENABLE, 0, 0, $urandom);
          endcase
          return;
        end
        if (ms_count(EV_HANDOFF_DONE, c) < ms_count(EV_HANDOFF, c)) return;
        ms_stage[i] = MS_CUT_DONE;
      end
      MS_CUT_DONE: begin
        if ($urandom_range(3) == 0) begin
          ms_note_purge(i, EV_DISABLE_DONE);
          ms_command(i, RC_CTX_DISABLE);
          ms_cut_batches[i] = 2;
          ms_stage[i] = MS_PURGE;
        end else begin
          ms_note_purge(i, EV_RESUME_DONE);
          ms_command(i, RC_RESUME_CTX);
          ms_wait_for(i, EV_RESUME_DONE);
          ms_stage[i] = MS_REENABLE;
        end
      end
      MS_PURGE: begin
        // traffic while disabled
        if (ms_cut_batches[i] > 0) begin
          ms_cut_batches[i]--;
          if (ms_cut_batches[i] == 1) ms_message_batch(i, 3);
          else ms_command_batch(i, 2);
          return;
        end
        if (ms_purge_target[i] > 0 || ms_dirty[i]) return;
        ms_command(i, RC_CTX_ENABLE, 0, 0, $urandom);
        ms_reenables++;
        ms_stage[i] = MS_REENABLE;
      end
      MS_REENABLE: begin
        ms_unlock(i);
        ms_stage[i] = MS_RUN;
      end
      default: ;
    endcase
  endfunction

  task msoak_handoff();
    ms_handoffs = 1;
    ms_start(32, 4);
    for (int k = 0; k < 4; k++) begin
      ms_cycles(20000);
      ms_quiesce($sformatf("checkpoint %0d", k));
    end
    // finish the hand-offs
    for (int n = 0; n < 40000; n += 100) begin
      bit busy;
      busy = 0;
      for (int i = 0; i < ms_n; i++) if (ms_stage[i] != MS_RUN) busy = 1;
      if (!busy) break;
      ms_issue = 1;
      for (int i = 0; i < ms_n; i++) if (ms_stage[i] == MS_RUN) ms_next_at[i] = env.cycle + 100000;
      ms_cycles(100);
    end
    ms_drain_check();
    ms_counters();
    ms_check_cut_order();
    ms_report();
    need(ms_cuts[1] >= 6, $sformatf("%0d chain hand-offs, expected 6 or more", ms_cuts[1]));
    need(ms_ev_total(EV_HANDOFF_DONE) == ms_ev_total(EV_HANDOFF),
         "not every HANDOFF followed by HANDOFF_DONE");
    need(ms_ev_total(EV_RESUME_DONE) >= 3 && ms_ev_total(EV_DISABLE_DONE) >= 3,
         "too few RESUME_DONE or DISABLE_DONE events");
    need(ms_status(ST_HANDED_OFF) > 20 && ms_status(ST_NOT_MATCHED) > 10,
         "too few HANDED_OFF or NOT_MATCHED messages");
    need(ms_status(ST_MATCHED) > 500 && ms_ev_total(EV_MATCH) > 500,
         "too few matches beside the hand-offs");
    need(ms_ports() == M_PORTS, "messages did not arrive on every port of B");
    finish();
  endtask

  // bystanders leave the store of the regime unchanged
  function void ms_act_bystander(int i);
    match_model m;
    int c;
    bit [23:0] rank;
    bit [31:0] tag;
    m = ms_model();
    c = ms_ctx[i];
    if (m.state_of(c) != match_model::CTX_ON) return;
    ms_next_at[i] = env.cycle + longint'($urandom_range(200));
    if (ms_regime == 1) begin
      // posted regime
      if (m.posts[c].size() > 0) begin
        foreach (m.posts[c][k]) begin
          rcmd_t r;
          r = ms_posted[m.posts[c][k].cookie];
          ms_command(i, RC_CANCEL, r.rank, r.tag, r.cookie, r.any_src, r.any_tag);
          ms_cancels++;
        end
        return;
      end
      if (ms_clearing) return;
      if (m.headers[c].size() > 0 && $urandom_range(1) == 1) begin
        match_model::header_t h;
        h = m.headers[c][$urandom_range(m.headers[c].size()-1)];
        if ($urandom_range(1) == 1) void'(ms_post(i, 24'($urandom), h.tag, 1, 0, 0));
        else void'(ms_post(i, h.rank, h.tag, 0, 0, 0));
        return;
      end
      if (m.headers[c].size() < 24) ms_message_batch(i, 4);
    end else if (ms_regime == 2) begin
      // unexpected regime
      if (m.headers[c].size() > 0) begin
        foreach (m.headers[c][k])
          void'(ms_post(i, m.headers[c][k].rank, m.headers[c][k].tag, 0, 0, 0));
        return;
      end
      if (ms_clearing) return;
      if (m.posts[c].size() > 0 && $urandom_range(1) == 1) begin
        match_model::post_t p;
        p = m.posts[c][$urandom_range(m.posts[c].size()-1)];
        rank = p.any_src ? ms_rank[i][$urandom_range(MS_KEYS-1)] : p.rank;
        tag = p.any_tag ? ms_tag[i][$urandom_range(MS_KEYS-1)] : p.tag;
        void'(ms_message(i, rank, tag, $urandom_range(1) == 1));
        return;
      end
      if (m.posts[c].size() < 24) begin
        ms_pick_key(i, 1, rank, tag);
        case ($urandom_range(3))
          0: void'(ms_post(i, rank, tag, 0, 0));
          1: void'(ms_post(i, 24'($urandom), tag, 1, 0));
          2: void'(ms_post(i, rank, $urandom, 0, 1));
          default: ms_cancel(i, 1);
        endcase
      end
    end
  endfunction

  // bystanders cleared for the regime
  task ms_enter_regime(int regime);
    match_model m;
    bit left;
    m = ms_model();
    ms_regime = regime;
    ms_clearing = 1;
    for (int n = 0; n < 40000; n += 64) begin
      left = 0;
      for (int i = 0; i < ms_n; i++) begin
        if (ms_role[i] != MS_BYSTANDER) continue;
        if (!ms_settled(i) || ms_dirty[i]) left = 1;
        if (regime == 1 && m.posts[ms_ctx[i]].size() > 0) left = 1;
        if (regime == 2 && m.headers[ms_ctx[i]].size() > 0) left = 1;
      end
      if (!left) break;
      ms_cycles(64);
    end
    need(!left, $sformatf("bystanders not cleared for regime %0d", regime));
    ms_clearing = 0;
  endtask

  task ms_wait_fillers(string where);
    bit left;
    for (int n = 0; n < 100000; n += 32) begin
      left = 0;
      for (int i = 0; i < ms_n; i++)
      if (ms_role[i] == MS_FILLER && (!ms_settled(i) || ms_dirty[i])) left = 1;
      if (!left) break;
      ms_cycles(32);
    end
    need(!left, $sformatf("%s: fillers not settled", where));
  endtask

  // half of the fillers send on their ordered flow, so that their headers can be taken
  // from the age list. the others spread over every port, where messages of one context
  // may be taken in either order, so their headers are taken by their unique keys only.
  function bit ms_filler_in_order(int i);
    return i % 2 == 0;
  endfunction

  // fill
  task ms_fill(int regime, int count);
    int f[$];
    int i;
    bit [23:0] rank;
    bit [31:0] tag;
    for (int k = 0; k < ms_n; k++) if (ms_role[k] == MS_FILLER) f.push_back(k);
    for (int n = 0; n < count; ) begin
      i = f[n%f.size()];
      rank = 24'($urandom);
      tag = $urandom;
      if (regime == 1) begin
        if (ms_post(i, rank, tag, 0, 0)) n++;
      end else if (ms_message(i, rank, tag, ms_filler_in_order(i)) != null) n++;
      if (regime == 1) while (env.cmd[1].queue.size() > 16) ms_cycles(4);
      else while (env.inj[0].queue[0].size() > 12 || env.inj[0].queue[1].size() > 12) ms_cycles(4);
    end
    ms_wait_fillers("fill");
  endtask

  // back out
  task ms_unfill(int regime, int count);
    match_model m;
    int slot[$];
    bit [23:0] ranks[$];
    bit [31:0] tags[$];
    bit [31:0] cookies[$];
    int c;
    int left;
    m = ms_model();

    // round-robin over the fillers, so that no two operations of one context follow
    left = 1;
    for (int round = 0; left > 0; round++) begin
      left = 0;
      for (int i = 0; i < ms_n; i++) begin
        if (ms_role[i] != MS_FILLER) continue;
        c = ms_ctx[i];
        if (regime == 1 && round < m.posts[c].size()) begin
          slot.push_back(i);
          ranks.push_back(ms_posted[m.posts[c][round].cookie].rank);
          tags.push_back(ms_posted[m.posts[c][round].cookie].tag);
          cookies.push_back(m.posts[c][round].cookie);
          left++;
        end
        if (regime == 2 && round < m.headers[c].size()) begin
          slot.push_back(i);
          ranks.push_back(m.headers[c][round].rank);
          tags.push_back(m.headers[c][round].tag);
          cookies.push_back(0);
          left++;
        end
      end
    end
    for (int k = 0; k < slot.size() && k < count; k++) begin
      if (regime == 2 && count >= slot.size() && ms_filler_in_order(slot[k])) begin
        // age list
        void'(ms_post(slot[k], 24'($urandom), $urandom, 1, 1, 0));
      end else if (regime == 2) begin
        void'(ms_post(slot[k], ranks[k], tags[k], 0, 0, 0));
      end else if (slot[k] % 2 == 0) begin
        ms_command(slot[k], RC_CANCEL, ranks[k], tags[k], cookies[k], 0, 0);
        ms_cancels++;
      end else begin
        void'(ms_message(slot[k], ranks[k], tags[k], 0, 0));
      end
      while (env.cmd[1].queue.size() > 16 || env.inj[0].queue[0].size() > 12 ||
             env.inj[0].queue[1].size() > 12)
        ms_cycles(4);
    end
    ms_wait_fillers("unfill");
  endtask

  // probe of the full store, then resume
  task ms_probe(int regime);
    match_model m;
    int i;
    int c;
    int tries;
    bit [31:0] data;
    m = ms_model();
    ms_issue = 0;
    for (tries = 0; tries < 1000; tries++) begin
      i = $urandom_range(ms_n - 1);
      if (ms_role[i] != MS_BYSTANDER || m.state_of(ms_ctx[i]) != match_model::CTX_ON) continue;
      if (!ms_settled(i) || ms_dirty[i]) begin
        ms_cycles(8);
        continue;
      end
      if (regime == 2) begin
        bit wild;
        wild = 0;
        foreach (m.posts[ms_ctx[i]][p])
        if (m.posts[ms_ctx[i]][p].any_src && m.posts[ms_ctx[i]][p].any_tag) wild = 1;
        if (wild) continue;
      end
      break;
    end
    ms_issue = 1;
    need(tries < 1000, "no bystander free to probe the full store");
    if (tries >= 1000) return;
    c = ms_ctx[i];
    env.read_ok(1, R_STORE_STATUS, data);
    $display("%s: probe by context %0d at cycle %0d, STORE_STATUS %h", name, c, env.cycle, data);
    if (regime == 1) void'(ms_post(i, 24'($urandom), $urandom, 0, 0, 0));
    else begin
      ms_cut_msg.push_back(ms_message(i, 24'($urandom), $urandom, 1, 0));
      ms_cut_nth.push_back(ms_count(EV_HANDOFF_DONE, c) + 1);
    end
    ms_wait_for(i, EV_HANDOFF_DONE);
    while (!ms_settled(i) || ms_dirty[i]) ms_cycles(8);
    need(m.state_of(c) == match_model::CTX_HANDED_OFF, $sformatf(
         "context %0d not handed off by the full store", c));
    ms_cuts[regime == 1 ? 2 : 3]++;
    ms_note_purge(i, EV_RESUME_DONE);
    ms_command(i, RC_RESUME_CTX);
    ms_wait_for(i, EV_RESUME_DONE);
  endtask

  // bystanders go on while the store is full: posts take headers with the posted store
  // full, and messages take posts with the unexpected store full
  task ms_full_dwell(int regime);
    longint t0;
    int first;
    t0 = env.cycle;
    first = sb.ev_log[1].size();
    ms_cycles(3000);
    for (int e = first; e < sb.ev_log[1].size(); e++)
    if (regime == 1 && sb.ev_log[1][e][127:124] == EV_MATCH)
      for (int i = 0; i < ms_n; i++)
      if (ms_role[i] == MS_BYSTANDER && ms_ctx[i] == int'(sb.ev_log[1][e][15:0]))
        ms_full_rule[1]++;
    if (regime == 2)
      foreach (ms_msgs[k])
      if (ms_msgs[k].t_accept >= t0 && ms_msgs[k].delivered && ms_msgs[k].seen_status == ST_MATCHED)
        ms_full_rule[2]++;
  endtask

  task ms_full_round(int regime, int repeats);
    match_model m;
    int store;
    int free;
    m = ms_model();
    store = (regime == 1) ? match_model::POSTED_ENTRIES : match_model::UNEXP_ENTRIES;
    ms_enter_regime(regime);
    ms_wait_fillers("regime");
    free = (regime == 1) ? m.posted_free() : m.unexp_free();
    $display("%s: regime %0d, filling %0d entries from cycle %0d", name, regime, free, env.cycle);
    ms_fill(regime, free);
    for (int r = 0; r < repeats; r++) begin
      ms_quiesce($sformatf("full %0d.%0d", regime, r));
      free = (regime == 1) ? m.posted_free() : m.unexp_free();
      need(free == 0, $sformatf("regime %0d: model has %0d free entries when full", regime, free));
      ms_probe(regime);
      ms_probe(regime);
      ms_full_dwell(regime);
      ms_unfill(regime, 256 + $urandom_range(256));
      ms_quiesce($sformatf("back %0d.%0d", regime, r));
      free = (regime == 1) ? m.posted_free() : m.unexp_free();
      ms_fill(regime, free);
    end
    ms_quiesce($sformatf("full %0d.%0d", regime, repeats));
    ms_probe(regime);
    ms_unfill(regime, store);
    ms_quiesce($sformatf("empty %0d", regime));
  endtask

  task msoak_full();
    int c;
    int used[int];
    env.bringup();
    env.ej[1].mode[0] = 0;
    env.ej[1].mode[1] = 0;
    env.ej[1].ready_pct = 90;
    env.inj[0].gap_pct = 0;
    ms_cookie = 32'h6000_0000;
    ms_background_pct = 5;
    for (int k = 0; k < 20; k++) begin
      int i;
      do c = $urandom_range(255); while (used.exists(c));
      used[c] = 1;
      i = ms_slot(c, k < 8 ? MS_FILLER : MS_BYSTANDER, k % 4);
      ms_keys(i, 0, 0);
      enable_ctx(1, c, $urandom);
    end
    env.wait_cycles(400);
    ms_issue = 1;
    ms_full_round(1, 1);
    ms_full_round(2, 1);
    ms_regime = 0;
    ms_drain_check();
    ms_counters();
    ms_check_cut_order();
    ms_report();
    need(ms_cuts[2] >= 3 && ms_cuts[3] >= 3, "too few store-full hand-offs");
    $display("%s: %0d bystander posts took a header with the posted store full, %0d bystander messages took a post with the unexpected store full",
             name, ms_full_rule[1], ms_full_rule[2]);
    need(ms_full_rule[1] > 0 && ms_full_rule[2] > 0,
         "no bystander match while a store was full");
    need(ms_ev_total(EV_RESUME_DONE) == ms_cuts[2] + ms_cuts[3], "a probe was not resumed");
    need(ms_ev_total(EV_HANDOFF) == ms_cuts[2] + ms_cuts[3], "a hand-off other than the probes");
    need(ms_ev_total(EV_MATCH) > 8000 && ms_status(ST_MATCHED) > 4000,
         "too few matches draining the stores");
    finish();
  endtask
