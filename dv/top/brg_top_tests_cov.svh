  // enable a range of contexts of B
  task enable_range(int first, int count);
    for (int k = 0; k < count; k++) enable_ctx(1, first + k);
    env.wait_cycles(200);
  endtask

  function int reason_of(int i, int ctx);
    foreach (sb.ev_log[i][k])
    if (sb.ev_log[i][k][127:124] == EV_HANDOFF && int'(sb.ev_log[i][k][15:0]) == ctx)
      return int'(sb.ev_log[i][k][19:16]);
    return -1;
  endfunction

  // every posted entry taken, with no chain at the limit, then one more post
  task posted_full();
    int count[bit [10:0]];
    bit [15:0] ctx;
    bit [23:0] rank;
    bit [31:0] tag;
    bit [10:0] bin;
    int last_ctx;
    bit [31:0] data;
    env.bringup();
    enable_range(100, 64);

    for (int n = 0; n < match_model::POSTED_ENTRIES; n++) begin
      do begin
        ctx  = 16'(100 + $urandom_range(63));
        rank = 24'($urandom);
        tag  = $urandom;
        bin  = match_model::bin_exact(ctx, rank, tag);
      end while (count.exists(bin) && count[bin] >= match_model::CHAIN_LIMIT - 1);
      count[bin] = count.exists(bin) ? count[bin] + 1 : 1;
      env.post_cmd(1, RC_POST, ctx, rank, tag, 32'hA000_0000 + 32'(n));
      while (env.cmd[1].queue.size() > 32) env.wait_cycles(20);
    end
    while (env.cmd[1].queue.size() > 0) env.wait_cycles(20);
    env.wait_cycles(500);
    env.read_ok(1, R_STORE_STATUS, data);
    $display("posted_full: STORE_STATUS %h after %0d posts", data, match_model::POSTED_ENTRIES);
    need(data[13:0] == 0 && data[29:16] == 14'(match_model::UNEXP_ENTRIES), $sformatf(
         "STORE_STATUS %h with the posted store full", data));
    need(sb.ev_count[1][EV_HANDOFF] == 0 && sb.ev_count[1][EV_POST_REJECTED] == 0,
         "a post was rejected before the posted store was full");

    // the post that finds no free entry
    last_ctx = 100 + $urandom_range(63);
    do begin
      rank = 24'($urandom);
      tag  = $urandom;
      bin  = match_model::bin_exact(16'(last_ctx), rank, tag);
    end while (count.exists(bin) && count[bin] >= match_model::CHAIN_LIMIT - 1);
    env.post_cmd(1, RC_POST, 16'(last_ctx), rank, tag, 32'hA000_FFFF);
    wait_event(1, EV_HANDOFF_DONE, last_ctx, 1, 5000);
    need(event_count(1, EV_HANDOFF, last_ctx) == 1, "no HANDOFF with the posted store full");
    need(reason_of(1, last_ctx) == 2, $sformatf(
         "HANDOFF reason %0d with the posted store full, expected 2", reason_of(1, last_ctx)));
    need(event_count(1, EV_POST_REJECTED, last_ctx) == 1, "post to a full store not rejected");
    need(event_count(1, EV_HANDOFF_DONE, last_ctx) == 1, "no HANDOFF_DONE after the store-full cut");
    finish();
  endtask

  // every unexpected entry taken, with no chain at the limit, then one more message
  task unexp_full();
    int count[3][bit [10:0]];
    bit [10:0] key_bins[3];
    bit [15:0] ctx;
    bit [23:0] rank;
    bit [31:0] tag;
    bit ok;
    int last_ctx;
    brg_pkt msgs[$];
    brg_pkt last;
    send_t c;
    bit [31:0] data;
    env.bringup();
    enable_range(100, 64);

    for (int n = 0; n < match_model::UNEXP_ENTRIES; n++) begin
      do begin
        ctx = 16'(100 + $urandom_range(63));
        rank = 24'($urandom);
        tag = $urandom;
        key_bins[0] = match_model::bin_exact(ctx, rank, tag);
        key_bins[1] = match_model::bin_any_src(ctx, tag);
        key_bins[2] = match_model::bin_any_tag(ctx, rank);
        ok = 1'b1;
        for (int i = 0; i < 3; i++)
          if (count[i].exists(key_bins[i]) && count[i][key_bins[i]] >= match_model::CHAIN_LIMIT - 1) ok = 1'b0;
      end while (!ok);
      for (int i = 0; i < 3; i++)
        count[i][key_bins[i]] = count[i].exists(key_bins[i]) ? count[i][key_bins[i]] + 1 : 1;
      c = env.cmd_of(1, n % 4, 0, 0, OPC_MSG, ctx, rank, tag);
      msgs.push_back(env.send_cmd(0, n % 2, c));
      while (env.inj[0].queue[n%2].size() > 16) env.wait_cycles(10);
    end
    env.drain(400000);
    need(sb.ev_count[1][EV_HANDOFF] == 0, "a hand-off before the unexpected store was full");
    need(count_status(msgs, ST_UNEXPECTED) == match_model::UNEXP_ENTRIES, $sformatf(
         "%0d messages stored UNEXPECTED, expected %0d",
         count_status(msgs, ST_UNEXPECTED),
         match_model::UNEXP_ENTRIES
         ));

    env.read_ok(1, R_STORE_STATUS, data);
    need(data[13:0] == 14'(match_model::POSTED_ENTRIES) && data[29:16] == 0, $sformatf(
         "STORE_STATUS %h with the unexpected store full", data));

    // the message that finds no free entry
    last_ctx = 100 + $urandom_range(63);
    do begin
      rank = 24'($urandom);
      tag = $urandom;
      key_bins[0] = match_model::bin_exact(16'(last_ctx), rank, tag);
      key_bins[1] = match_model::bin_any_src(16'(last_ctx), tag);
      key_bins[2] = match_model::bin_any_tag(16'(last_ctx), rank);
      ok = 1'b1;
      for (int i = 0; i < 3; i++)
        if (count[i].exists(key_bins[i]) && count[i][key_bins[i]] >= match_model::CHAIN_LIMIT - 1) ok = 1'b0;
    end while (!ok);
    c = env.cmd_of(1, 0, 0, 0, OPC_MSG, 16'(last_ctx), rank, tag);
    last = env.send_cmd(0, 0, c);
    env.drain(20000);
    wait_event(1, EV_HANDOFF_DONE, last_ctx, 1, 5000);
    need(last.delivered && last.seen_status == ST_HANDED_OFF,
         "message to a full unexpected store not delivered HANDED_OFF");
    need(event_count(1, EV_HANDOFF, last_ctx) == 1, "no HANDOFF with the unexpected store full");
    need(reason_of(1, last_ctx) == 3, $sformatf(
         "HANDOFF reason %0d with the unexpected store full, expected 3", reason_of(1, last_ctx)));
    need(event_count(1, EV_HANDOFF_DONE, last_ctx) == 1,
         "no HANDOFF_DONE after the store-full cut");
    finish();
  endtask
