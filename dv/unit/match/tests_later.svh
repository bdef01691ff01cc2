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
      default: $fatal(1, "FAIL unknown test %s", name);
    endcase
  endtask
