// structural audit of both stores through the RAM models
// Every chain must reach its tail in exactly its length, with prev pointers that
// mirror next pointers and keys that fold to the chain's bin, and the entries on
// chains must account for every entry that is not free.
localparam int UPTR_W = $clog2(UNEXP_ENTRIES);
localparam int PPTR_W = 2 + $clog2(POSTED_ENTRIES / 4);
localparam int ULEN_W = $clog2(CHAIN_LIMIT + 1);
localparam int AGE_LEN_W = $clog2(UNEXP_ENTRIES + 1);

function automatic logic [BIN_W-1:0] list_bin(input int l, input logic [CTX_W-1:0] ctx,
                                              input logic [RANK_W-1:0] rank,
                                              input logic [TAG_W-1:0] tag);
  case (l)
    0: return bin_exact(ctx, rank, tag);
    1: return bin_ctx_tag(ctx, tag);
    2: return bin_ctx_rank(ctx, rank);
    default: return bin_ctx(ctx);
  endcase
endfunction

task automatic audit();
  int on_list[4];
  logic [UPTR_W-1:0] head, tail, cur, nxt;
  int len;
  logic [103:0] key;
  for (int l = 0; l < 4; l++) begin
    int num_bins;
    on_list[l] = 0;
    num_bins   = (l < 3) ? MATCH_BINS : NUM_CTX;
    for (int b = 0; b < num_bins; b++) begin
      logic [2*UPTR_W+AGE_LEN_W-1:0] word;
      case (l)
        0: word = (2 * UPTR_W + AGE_LEN_W)'(u_dut.u_munexp.g_hashed_bin[0].u_bins.mem_r[b]);
        1: word = (2 * UPTR_W + AGE_LEN_W)'(u_dut.u_munexp.g_hashed_bin[1].u_bins.mem_r[b]);
        2: word = (2 * UPTR_W + AGE_LEN_W)'(u_dut.u_munexp.g_hashed_bin[2].u_bins.mem_r[b]);
        default: word = u_dut.u_munexp.u_age_bins.mem_r[b];
      endcase
      if (l < 3) begin
        head = word[2*UPTR_W+ULEN_W-1-:UPTR_W];
        tail = word[UPTR_W+ULEN_W-1-:UPTR_W];
        len  = int'(word[ULEN_W-1:0]);
      end else begin
        head = word[2*UPTR_W+AGE_LEN_W-1-:UPTR_W];
        tail = word[UPTR_W+AGE_LEN_W-1-:UPTR_W];
        len  = int'(word[AGE_LEN_W-1:0]);
      end
      cur = head;
      for (int i = 0; i < len; i++) begin
        key = u_dut.u_munexp.u_key.mem_r[cur];
        if (l < 3 && BIN_W'(list_bin(l, key[103:88], key[87:64], key[63:32])) != BIN_W'(b)) begin
          fail($sformatf(
               "audit: unexpected list %0d bin %0d holds entry %0d of another bin", l, b, cur));
          break;
        end
        if (l == 3 && int'(key[103:88]) != b) begin
          fail($sformatf(
               "audit: age list of ctx %0d holds entry %0d of ctx %0d", b, cur, key[103:88]));
          break;
        end
        on_list[l]++;
        if (i == len - 1) begin
          if (cur != tail) begin
            fail($sformatf(
                 "audit: unexpected list %0d bin %0d ends at %0d, tail %0d", l, b, cur, tail));
          end
        end else begin
          case (l)
            0: nxt = u_dut.u_munexp.g_list[0].u_next.mem_r[cur];
            1: nxt = u_dut.u_munexp.g_list[1].u_next.mem_r[cur];
            2: nxt = u_dut.u_munexp.g_list[2].u_next.mem_r[cur];
            default: nxt = u_dut.u_munexp.g_list[3].u_next.mem_r[cur];
          endcase
          begin
            logic [UPTR_W-1:0] back;
            case (l)
              0: back = u_dut.u_munexp.g_list[0].u_prev.mem_r[nxt];
              1: back = u_dut.u_munexp.g_list[1].u_prev.mem_r[nxt];
              2: back = u_dut.u_munexp.g_list[2].u_prev.mem_r[nxt];
              default: back = u_dut.u_munexp.g_list[3].u_prev.mem_r[nxt];
            endcase
            if (back != cur) begin
              fail($sformatf(
                   "audit: unexpected list %0d bin %0d: prev of %0d is %0d, not %0d",
                   l,
                   b,
                   nxt,
                   back,
                   cur
                   ));
              break;
            end
          end
          cur = nxt;
        end
      end
    end
    if (on_list[l] != UNEXP_ENTRIES - int'(unexp_free)) begin
      fail($sformatf(
           "audit: unexpected list %0d holds %0d entries, %0d are allocated",
           l,
           on_list[l],
           UNEXP_ENTRIES - int'(unexp_free)
           ));
    end
  end
  audit_posted();
endtask

task automatic audit_posted();
  int total;
  logic [PPTR_W-1:0] head, tail, cur;
  int len;
  logic [167:0] entry;
  total = 0;
  for (int idx = 0; idx < 4; idx++) begin
    for (int b = 0; b < MATCH_BINS; b++) begin
      logic [2*PPTR_W+ULEN_W-1:0] word;
      case (idx)
        0: word = u_dut.u_mpost.g_bin[0].u_bins.mem_r[b];
        1: word = u_dut.u_mpost.g_bin[1].u_bins.mem_r[b];
        2: word = u_dut.u_mpost.g_bin[2].u_bins.mem_r[b];
        default: word = u_dut.u_mpost.g_bin[3].u_bins.mem_r[b];
      endcase
      head = word[2*PPTR_W+ULEN_W-1-:PPTR_W];
      tail = word[PPTR_W+ULEN_W-1-:PPTR_W];
      len  = int'(word[ULEN_W-1:0]);
      cur  = head;
      for (int i = 0; i < len; i++) begin
        logic [PPTR_W-3:0] at;
        at = cur[PPTR_W-3:0];
        case (cur[PPTR_W-1-:2])
          0: entry = u_dut.u_mpost.g_bank[0].u_key.mem_r[at];
          1: entry = u_dut.u_mpost.g_bank[1].u_key.mem_r[at];
          2: entry = u_dut.u_mpost.g_bank[2].u_key.mem_r[at];
          default: entry = u_dut.u_mpost.g_bank[3].u_key.mem_r[at];
        endcase
        if (BIN_W'(list_bin(idx, entry[167:152], entry[151:128], entry[127:96])) != BIN_W'(b)) begin
          fail($sformatf(
               "audit: posted index %0d bin %0d holds entry %0h of another bin", idx, b, cur));
          break;
        end
        // a post with a mask sits on the ANY_TAG or both-wildcards index only
        if ((entry[95:64] != '0) != (idx >= 2)) begin
          fail($sformatf(
               "audit: posted index %0d bin %0d holds entry %0h with mask %08h",
               idx,
               b,
               cur,
               entry[95:64]
               ));
          break;
        end
        total++;
        if (i == len - 1) begin
          if (cur != tail) begin
            fail($sformatf(
                 "audit: posted index %0d bin %0d ends at %0h, tail %0h", idx, b, cur, tail));
          end
        end else begin
          case (cur[PPTR_W-1-:2])
            0: cur = u_dut.u_mpost.g_bank[0].u_next.mem_r[at];
            1: cur = u_dut.u_mpost.g_bank[1].u_next.mem_r[at];
            2: cur = u_dut.u_mpost.g_bank[2].u_next.mem_r[at];
            default: cur = u_dut.u_mpost.g_bank[3].u_next.mem_r[at];
          endcase
        end
      end
    end
  end
  if (total != POSTED_ENTRIES - int'(posted_free)) begin
    fail($sformatf(
         "audit: posted chains hold %0d entries, %0d are allocated",
         total,
         POSTED_ENTRIES - int'(posted_free)
         ));
  end
endtask

// directed: a few posts and messages in a few contexts, outcomes worked out by hand
task automatic test_smoke();
  int m[$];
  int u1, u2, x;
  enable(1, 100);
  enable(2, 32'hFFFF_FFFE);
  enable(3, 0);
  settle();
  check_no_event();

  // two posts on one key are taken oldest first, a third message is unexpected
  post(1, 5, 7, 'hA1);
  post(1, 5, 7, 'hA2);
  settle();
  m.push_back(msg(0, 1, 5, 7));
  settle();
  m.push_back(msg(1, 1, 5, 7));
  settle();
  m.push_back(msg(2, 1, 5, 7));
  settle();
  check_result(m[0], MST_MATCHED, 'hA1);
  check_result(m[1], MST_MATCHED, 'hA2);
  check_result(m[2], MST_UNEXPECTED, '0, 1'b0);
  check_no_event();
  post(1, 5, 7, 'hA3);
  settle();
  check_event(EVT_MATCH, 1, 'hA3, reqs[m[2]].handle);
  check_free(POSTED_ENTRIES, UNEXP_ENTRIES);

  // post sequence across the wrap
  m.delete();
  post(2, 1, 1, 'hB1);
  post(2, 1, 1, 'hB2);
  post(2, 1, 1, 'hB3);
  settle();
  check_free(POSTED_ENTRIES - 3, UNEXP_ENTRIES);
  for (int i = 0; i < 3; i++) begin
    m.push_back(msg(3, 2, 1, 1));
    settle();
  end
  check_result(m[0], MST_MATCHED, 'hB1);
  check_result(m[1], MST_MATCHED, 'hB2);
  check_result(m[2], MST_MATCHED, 'hB3);

  // unexpected headers are taken oldest first by posts
  u1 = msg(0, 3, 9, 1);
  settle();
  u2 = msg(1, 3, 9, 1);
  settle();
  check_result(u1, MST_UNEXPECTED, '0, 1'b0);
  check_result(u2, MST_UNEXPECTED, '0, 1'b0);
  if (reqs[u1].handle == reqs[u2].handle) begin
    fail("two unexpected headers share a stamp");
  end
  check_free(POSTED_ENTRIES, UNEXP_ENTRIES - 2);
  post(3, 9, 1, 'hC1);
  settle();
  check_event(EVT_MATCH, 3, 'hC1, reqs[u1].handle);
  post(3, 9, 1, 'hC2);
  settle();
  check_event(EVT_MATCH, 3, 'hC2, reqs[u2].handle);
  post(3, 9, 1, 'hC3);
  settle();
  check_no_event();
  x = msg(2, 3, 9, 1);
  settle();
  check_result(x, MST_MATCHED, 'hC3);

  // rank or tag differ: no match
  post(1, 6, 7, 'hD1);
  settle();
  m.delete();
  m.push_back(msg(0, 1, 5, 8));
  settle();
  m.push_back(msg(1, 1, 6, 7));
  settle();
  check_result(m[0], MST_UNEXPECTED, '0, 1'b0);
  check_result(m[1], MST_MATCHED, 'hD1);

  // disabled and out-of-range contexts
  m.delete();
  m.push_back(msg(0, 4, 1, 1));
  m.push_back(msg(3, 300, 1, 1));
  settle();
  check_result(m[0], MST_NOT_MATCHED, '0);
  check_result(m[1], MST_NOT_MATCHED, '0);
  check_no_event();
  check_free(POSTED_ENTRIES, UNEXP_ENTRIES - 1);
  audit();
endtask

// commands, context enable and disable
task automatic test_commands();
  int m[$];
  int w[$];
  enable(5, 0);
  settle();
  check_no_event();
  enable(5, 0);
  settle();
  check_error(ERR_CTX_STATE, 5);
  command(RCMD_CANCEL, 5, 1, 1, 'h11);
  settle();
  check_event(EVT_CANCEL_MISS, 5, 'h11);

  // cancel takes the oldest post of its key with the cookie, from the post's own chain
  post(5, 1, 1, 'h11);
  post(5, 1, 1, 'h11);
  command(RCMD_POST, 5, 1, 1, 'h11, 1'b1, 1'b0);
  post(5, 1, 1, 'h14);
  command(RCMD_CANCEL, 5, 1, 1, 'h11);
  command(RCMD_CANCEL, 5, 2, 1, 'h11, 1'b1, 1'b0);
  command(RCMD_CANCEL, 5, 1, 2, 'h14);
  command(RCMD_CANCEL, 5, 1, 1, 'h11, 1'b0, 1'b1);
  settle();
  check_event(EVT_CANCEL_DONE, 5, 'h11);
  check_event(EVT_CANCEL_DONE, 5, 'h11);
  check_event(EVT_CANCEL_MISS, 5, 'h14);
  check_event(EVT_CANCEL_MISS, 5, 'h11);
  w.push_back(msg(1, 5, 1, 1));
  w.push_back(msg(1, 5, 1, 1));
  settle();
  check_result(w[0], MST_MATCHED, 'h11);
  check_result(w[1], MST_MATCHED, 'h14);
  w.delete();
  check_no_event();
  audit();

  // wildcard posts are stored silently and taken by the messages they fit
  command(RCMD_POST, 5, 1, 1, 'h12, 1'b1, 1'b0);
  command(RCMD_POST, 5, 1, 1, 'h13, 1'b0, 1'b1);
  settle();
  check_no_event();
  w.push_back(msg(0, 5, 9, 1));
  settle();
  w.push_back(msg(0, 5, 1, 9));
  settle();
  check_result(w[0], MST_MATCHED, 'h12);
  check_result(w[1], MST_MATCHED, 'h13);
  command(RCMD_RESUME_CTX, 5, 0, 0, 0);
  settle();
  check_error(ERR_CTX_STATE, 5);
  command(rcmd_op_e'(3'd7), 5, 0, 0, 0);
  settle();
  check_error(ERR_BAD_COMMAND, 5);

  // flow resume: flow index hashed from dst_nid and class
  command(RCMD_RESUME_FLOW, 0, 24'h0A_BCDE, 32'h6, 0, 1'b0, 1'b0, 1'b1);
  settle();
  if (flows != 1 || last_flow != flow_hash(20'hABCDE, 3'd6) || last_repin != 1'b1) begin
    fail($sformatf("flow resume: %0d pulses, flow %0h repin %0b", flows, last_flow, last_repin));
  end
  check_no_event();

  // posts to disabled and out-of-range contexts are rejected
  post(6, 1, 1, 'h21);
  post(999, 1, 1, 'h22);
  settle();
  check_event(EVT_POST_REJECTED, 6, 'h21);
  check_event(EVT_POST_REJECTED, 999 & 16'hFFFF, 'h22);

  // disable of an empty context ends with DISABLE_DONE
  command(RCMD_CTX_DISABLE, 5, 0, 0, 0);
  settle(1200);
  check_event(EVT_DISABLE_DONE, 5);
  m.push_back(msg(0, 5, 1, 1));
  settle();
  check_result(m[0], MST_NOT_MATCHED, '0);
  command(RCMD_CTX_DISABLE, 5, 0, 0, 0);
  settle();
  check_error(ERR_CTX_STATE, 5);

  // enabled again, it matches
  enable(5, 7);
  post(5, 2, 2, 'hE1);
  settle();
  m.push_back(msg(1, 5, 2, 2));
  settle();
  check_result(m[1], MST_MATCHED, 'hE1);

  // disable of a context with entries purges both stores
  w.delete();
  post(5, 3, 3, 'hE2);
  command(RCMD_POST, 5, 3, 3, 'hE4, 1'b1, 1'b1);
  settle();
  w.push_back(msg(0, 5, 8, 8));
  settle();
  w.push_back(msg(0, 5, 8, 9));
  settle();
  check_result(w[0], MST_MATCHED, 'hE4);
  check_result(w[1], MST_UNEXPECTED, '0, 1'b0);
  command(RCMD_POST, 5, 6, 6, 'hE5, 1'b1, 1'b0);
  settle();
  w.push_back(msg(0, 5, 8, 8));
  settle();
  check_result(w[2], MST_UNEXPECTED, '0, 1'b0);
  command(RCMD_CTX_DISABLE, 5, 0, 0, 0);
  settle(4000);
  check_event(EVT_DISABLE_DONE, 5);
  check_free(POSTED_ENTRIES, UNEXP_ENTRIES);
  audit();
  m.push_back(msg(2, 5, 3, 3));
  settle();
  check_result(m[2], MST_NOT_MATCHED, '0);
  enable(5, 9);
  settle();

  // DISABLE_DONE waits for every result of the context to be delivered
  random_dlv_gap = 1'b0;
  hold_dlv = 1'b1;
  post(5, 4, 4, 'hE3);
  settle(10);
  m.push_back(msg(3, 5, 4, 4));
  command(RCMD_CTX_DISABLE, 5, 0, 0, 0);
  repeat (800) @(posedge clk);
  check_result(m[3], MST_MATCHED, 'hE3);
  check_no_event();
  hold_dlv = 1'b0;
  settle(1200);
  check_event(EVT_DISABLE_DONE, 5);
  check_no_event();
  check_free(POSTED_ENTRIES, UNEXP_ENTRIES);
  audit();
endtask

// chain limit: the append that would make a chain 17 long hands the context off
task automatic test_handoff();
  int m  [$];
  int id;
  enable(20, 0);
  enable(21, 0);
  settle();
  for (int k = 0; k < CHAIN_LIMIT; k++) begin
    post(20, 3, alias_tag(k, 'h55), 'h100 + k);
  end
  settle();
  check_no_event();
  check_free(POSTED_ENTRIES - CHAIN_LIMIT, UNEXP_ENTRIES);
  post(20, 3, alias_tag(CHAIN_LIMIT, 'h55), 'h200);
  settle();
  check_handoff(20, HOFF_CHAIN);
  check_event(EVT_POST_REJECTED, 20, 'h200);
  check_free(POSTED_ENTRIES - CHAIN_LIMIT, UNEXP_ENTRIES);

  // handed off: messages HANDED_OFF, posts rejected, enable refused
  id = msg(0, 20, 3, alias_tag(0, 'h55));
  post(20, 3, 9, 'h201);
  settle();
  check_result(id, MST_HANDED_OFF, '0);
  check_event(EVT_POST_REJECTED, 20, 'h201);
  enable(20, 0);
  settle();
  check_error(ERR_CTX_STATE, 20);

  // unexpected chains: 16 headers, the 17th is handed off
  for (int k = 0; k < CHAIN_LIMIT; k++) begin
    m.push_back(msg(k % NP, 21, 4, alias_tag(k, 'h77)));
  end
  settle();
  foreach (m[i]) check_result(m[i], MST_UNEXPECTED, '0, 1'b0);
  id = msg(1, 21, 4, alias_tag(CHAIN_LIMIT, 'h77));
  settle();
  check_result(id, MST_HANDED_OFF, '0);
  check_handoff(21, HOFF_CHAIN);
  check_free(POSTED_ENTRIES - CHAIN_LIMIT, UNEXP_ENTRIES - CHAIN_LIMIT);

  // HANDOFF_DONE once the results are delivered, with the entries kept
  settle(1200);
  check_done_pair(EVT_HANDOFF_DONE, 20, 21);
  check_no_event();
  check_free(POSTED_ENTRIES - CHAIN_LIMIT, UNEXP_ENTRIES - CHAIN_LIMIT);
  enable(21, 0);
  settle();
  check_error(ERR_CTX_STATE, 21);

  // resume purges both contexts and returns them to hardware
  command(RCMD_RESUME_CTX, 20, 0, 0, 0);
  command(RCMD_RESUME_CTX, 21, 0, 0, 0);
  settle(8000);
  check_done_pair(EVT_RESUME_DONE, 20, 21);
  check_no_event();
  check_free(POSTED_ENTRIES, UNEXP_ENTRIES);
  audit();
  post(20, 3, 9, 'h300);
  settle();
  id = msg(2, 20, 3, 9);
  settle();
  check_result(id, MST_MATCHED, 'h300);
  command(RCMD_RESUME_CTX, 20, 0, 0, 0);
  settle();
  check_error(ERR_CTX_STATE, 20);
  check_no_event();
  audit();
endtask

// two completion events of one kind, for two contexts in either order
task automatic check_done_pair(input evt_type_e kind, input int ctx_a, input int ctx_b);
  evt_t e;
  bit [1:0] seen;
  seen = '0;
  for (int i = 0; i < 2; i++) begin
    if (events.size() == 0) begin
      fail($sformatf("no event, expected %s", kind.name()));
      return;
    end
    e = events.pop_front();
    if (e.kind == kind && ctx_body(e).ctx == CTX_W'(ctx_a) && !seen[0]) seen[0] = 1'b1;
    else if (e.kind == kind && ctx_body(e).ctx == CTX_W'(ctx_b) && !seen[1]) seen[1] = 1'b1;
    else
      fail($sformatf("event %s ctx %0d, expected %s", e.kind.name(), ctx_body(e).ctx, kind.name()));
  end
endtask

// latency from the request at the engine to the result
task automatic test_latency();
  int worst_short;
  int worst_long;
  int id;
  int lat;
  worst_short = 0;
  worst_long  = 0;
  enable(10, 0);
  settle();

  // empty chains: unexpected
  for (int ph = 0; ph < 8; ph++) begin
    repeat (ph) @(posedge clk);
    id = msg(ph % NP, 10, 100 + ph, 1000 + 7 * ph);
    settle(10);
    check_result(id, MST_UNEXPECTED, '0, 1'b0);
    lat = int'(reqs[id].done - reqs[id].present);
    worst_short = (lat > worst_short) ? lat : worst_short;
  end

  // two posts on one exact chain, the message takes the second
  for (int ph = 0; ph < 8; ph++) begin
    post(10, 50 + ph, alias_tag(0, 'h300), 'h700 + 2 * ph);
    post(10, 50 + ph, alias_tag(1, 'h300), 'h701 + 2 * ph);
    settle();
    repeat (ph) @(posedge clk);
    id = msg(ph % NP, 10, 50 + ph, alias_tag(1, 'h300));
    settle(10);
    check_result(id, MST_MATCHED, 'h701 + 2 * ph);
    lat = int'(reqs[id].done - reqs[id].present);
    worst_short = (lat > worst_short) ? lat : worst_short;
    id = msg(ph % NP, 10, 50 + ph, alias_tag(0, 'h300));
    settle(10);
    check_result(id, MST_MATCHED, 'h700 + 2 * ph);
  end

  // sixteen posts on one exact chain, the message takes the last
  for (int k = 0; k < CHAIN_LIMIT; k++) begin
    post(10, 60, alias_tag(k, 'h400), 'h800 + k);
  end
  settle();
  for (int ph = 0; ph < 8; ph++) begin
    repeat (ph) @(posedge clk);
    id = msg(ph % NP, 10, 60, alias_tag(CHAIN_LIMIT - 1, 'h400));
    settle(10);
    check_result(id, MST_MATCHED, 'h800 + CHAIN_LIMIT - 1);
    lat = int'(reqs[id].done - reqs[id].present);
    worst_long = (lat > worst_long) ? lat : worst_long;
    post(10, 60, alias_tag(CHAIN_LIMIT - 1, 'h400), 'h800 + CHAIN_LIMIT - 1);
    settle();
  end
  $display("latency: worst %0d cycles at chains of at most 2 (target %0d)", worst_short,
           LATENCY_SHORT);
  $display("latency: worst %0d cycles at chains of 16 (target %0d)", worst_long, LATENCY_LONG);
  if (worst_short > LATENCY_SHORT) begin
    fail($sformatf("latency %0d above %0d at chains of at most 2", worst_short, LATENCY_SHORT));
  end
  if (worst_long > LATENCY_LONG) begin
    fail($sformatf("latency %0d above %0d at chains of 16", worst_long, LATENCY_LONG));
  end
  check_no_event();
  audit();
endtask

// match rate: posts and messages with distinct keys over 64 contexts
task automatic test_rate();
  localparam int NUM_KEYS = 640;
  localparam int NUM_RATE_CTX = 64;
  int msg_id[NUM_KEYS];
  int key_ctx[NUM_KEYS];
  int key_rank[NUM_KEYS];
  longint key_tag[NUM_KEYS];
  int order[$];
  int matched_by_post[int];
  int first_dry;
  longint t_first;
  longint t_last;
  int n;
  real per_decision;
  int rate_bins[3][int];

  for (int c = 0; c < NUM_RATE_CTX; c++) begin
    enable(c, longint'($urandom));
  end
  settle();
  // keys are drawn so that no chain of any index ever holds more than two entries
  for (int k = 0; k < NUM_KEYS; k++) begin
    bit fits;
    key_ctx[k] = k % NUM_RATE_CTX;
    do begin
      key_rank[k] = int'($urandom % (1 << RANK_W));
      key_tag[k] = longint'($urandom);
      fits = 1'b1;
      for (int l = 0; l < 3; l++) begin
        int b;
        b = int'(list_bin(l, CTX_W'(key_ctx[k]), RANK_W'(key_rank[k]), TAG_W'(key_tag[k])));
        if (rate_bins[l].exists(b) && rate_bins[l][b] >= 2) fits = 1'b0;
      end
    end while (!fits);
    for (int l = 0; l < 3; l++) begin
      int b;
      b = int'(list_bin(l, CTX_W'(key_ctx[k]), RANK_W'(key_rank[k]), TAG_W'(key_tag[k])));
      if (!rate_bins[l].exists(b)) rate_bins[l][b] = 0;
      rate_bins[l][b]++;
    end
  end

  // queue everything at once, so every source stays busy
  take_cycles.delete();
  for (int k = 0; k < NUM_KEYS; k++) order.push_back(k);
  order.shuffle();
  foreach (order[i]) begin
    int k;
    k = order[i];
    msg_id[k] = msg(i % NP, key_ctx[k], key_rank[k], key_tag[k]);
  end
  order.shuffle();
  foreach (order[i]) begin
    post(key_ctx[order[i]], key_rank[order[i]], key_tag[order[i]], 'h5000_0000 + order[i]);
  end

  // rate while every source has work
  first_dry = 0;
  while (first_dry == 0) begin
    @(posedge clk);
    if (cmd_q.size() == 0) first_dry = take_cycles.size();
    for (int p = 0; p < NP; p++) begin
      if (port_q[p].size() == 0 && first_dry == 0) first_dry = take_cycles.size();
    end
  end
  settle();
  n = first_dry - 8;
  t_first = take_cycles[8];
  t_last = take_cycles[first_dry-1];
  per_decision = real'(t_last - t_first) / real'(n - 1);
  $display("rate: %0d decisions in %0d cycles, %0.3f cycles per decision (target %0d)", n,
           t_last - t_first, per_decision, RATE_CYCLES);
  $display("rate: %0d decision slots without an issue, %0d operations issued again", idle_slots,
           aborts);
  if (per_decision > real'(RATE_CYCLES)) begin
    fail($sformatf("%0.3f cycles per decision, above %0d", per_decision, RATE_CYCLES));
  end

  // each key pairs its post and its message exactly once
  while (events.size() != 0) begin
    evt_t e;
    evt_ctx_t b;
    e = events.pop_front();
    b = ctx_body(e);
    if (e.kind != EVT_MATCH || b.cookie < 'h5000_0000 || b.cookie >= 'h5000_0000 + NUM_KEYS) begin
      fail($sformatf("unexpected event %s cookie %0h", e.kind.name(), b.cookie));
    end else if (matched_by_post.exists(int'(b.cookie - 'h5000_0000))) begin
      fail($sformatf("two MATCH events for cookie %0h", b.cookie));
    end else begin
      matched_by_post[int'(b.cookie-'h5000_0000)] = int'(b.stamp);
      if (b.ctx != CTX_W'(key_ctx[b.cookie-'h5000_0000])) begin
        fail($sformatf("MATCH event for cookie %0h in ctx %0d", b.cookie, b.ctx));
      end
    end
  end
  for (int k = 0; k < NUM_KEYS; k++) begin
    int id;
    id = msg_id[k];
    if (!reqs[id].has_result) begin
      fail($sformatf("key %0d: message has no result", k));
    end else if (reqs[id].status == MST_MATCHED) begin
      if (reqs[id].handle != 'h5000_0000 + k) begin
        fail($sformatf("key %0d: matched cookie %0h", k, reqs[id].handle));
      end
      if (matched_by_post.exists(k)) begin
        fail($sformatf("key %0d: matched by its message and by its post", k));
      end
    end else if (reqs[id].status == MST_UNEXPECTED) begin
      if (!matched_by_post.exists(k)) begin
        fail($sformatf("key %0d: unexpected message never taken by its post", k));
      end else if (HANDLE_W'(matched_by_post[k]) != reqs[id].handle) begin
        fail($sformatf(
             "key %0d: MATCH stamp %0h, message stamp %0h", k, matched_by_post[k], reqs[id].handle
             ));
      end
    end else begin
      fail($sformatf("key %0d: status %s", k, reqs[id].status.name()));
    end
  end
  check_free(POSTED_ENTRIES, UNEXP_ENTRIES);
  audit();
endtask

// a post that finds a header takes its remaining bins late; a younger operation
// holding one of them is issued again after the unlink
task automatic test_late_lock();
  int ctx_a;
  int ctx_b;
  int rank_a;
  int rank_b;
  longint tag_a;
  longint tag_b;
  int x, y, v, w, z;
  ctx_a = 30;
  ctx_b = 31;
  enable(ctx_a, 0);
  enable(ctx_b, 0);
  settle();
  for (int iter = 0; iter < 24; iter++) begin
    rank_a = int'($urandom % (1 << RANK_W));
    rank_b = int'($urandom % (1 << RANK_W));
    tag_a  = longint'($urandom);
    // a tag of context B whose (ctx, tag) bin is the one of context A
    tag_b  = tag_a;
    for (int d = 0; d < 2048; d++) begin
      tag_b = tag_a ^ longint'(d);
      if (bin_ctx_tag(CTX_W'(ctx_b), TAG_W'(tag_b)) == bin_ctx_tag(CTX_W'(ctx_a), TAG_W'(tag_a)))
        break;
    end
    if (bin_exact(
            CTX_W'(ctx_b), RANK_W'(rank_b), TAG_W'(tag_b)
        ) == bin_exact(
            CTX_W'(ctx_a), RANK_W'(rank_a), TAG_W'(tag_a)
        )) begin
      continue;
    end

    // abort: the message of B arrives one decision behind the post of A
    x = msg(0, ctx_a, rank_a, tag_a);
    settle();
    post(ctx_a, rank_a, tag_a, 'hF100 + iter);
    while (!(cmd_valid && cmd_ready)) @(posedge clk);
    y = msg(1, ctx_b, rank_b, tag_b);
    settle();
    check_result(x, MST_UNEXPECTED, '0, 1'b0);
    check_event(EVT_MATCH, ctx_a, 'hF100 + iter, reqs[x].handle);
    check_result(y, MST_UNEXPECTED, '0, 1'b0);
    post(ctx_b, rank_b, tag_b, 'hF200 + iter);
    settle();
    check_event(EVT_MATCH, ctx_b, 'hF200 + iter, reqs[y].handle);

    // forwarding: headers V, X, Y, W on one (ctx, tag) chain; the posts for X and
    // Y follow each other, so Y's pointers change after the walk read them
    v = msg(2, ctx_a, rank_a ^ 1, tag_a);
    x = msg(2, ctx_a, rank_a, tag_a);
    y = msg(2, ctx_b, rank_b, tag_b);
    w = msg(2, ctx_b, rank_b ^ 1, tag_b);
    settle();
    post(ctx_a, rank_a, tag_a, 'hF300 + iter);
    post(ctx_b, rank_b, tag_b, 'hF400 + iter);
    settle();
    check_event(EVT_MATCH, ctx_a, 'hF300 + iter, reqs[x].handle);
    check_event(EVT_MATCH, ctx_b, 'hF400 + iter, reqs[y].handle);
    audit();
    z = msg(3, ctx_a, rank_a ^ 2, tag_a);
    settle();
    post(ctx_b, rank_b ^ 1, tag_b, 'hF500 + iter);
    post(ctx_a, rank_a ^ 1, tag_a, 'hF600 + iter);
    post(ctx_a, rank_a ^ 2, tag_a, 'hF700 + iter);
    settle();
    check_event(EVT_MATCH, ctx_b, 'hF500 + iter, reqs[w].handle);
    check_event(EVT_MATCH, ctx_a, 'hF600 + iter, reqs[v].handle);
    check_event(EVT_MATCH, ctx_a, 'hF700 + iter, reqs[z].handle);
    check_no_event();
    check_free(POSTED_ENTRIES, UNEXP_ENTRIES);
    audit();
  end
  $display("late lock: %0d younger operations issued again", aborts);
  if (aborts == 0) begin
    fail("no younger operation was dropped by a late lock");
  end
endtask

// exact matching model, applied in the order in which the engine takes operations
typedef enum int {
  MODEL_DISABLED,
  MODEL_ACTIVE,
  MODEL_HANDED_OFF
} model_state_e;

model_state_e model_state[int];
logic [POST_COOKIE_W-1:0] model_posted[string][$];
logic [HANDLE_W-1:0] model_unexp[string][$];
int model_plen[int];
int model_ulen[3][int];
int model_posted_count;
int model_unexp_count;
logic [HANDLE_W-1:0] model_stamp;
evt_t model_events[$];
match_status_e model_status[int];
logic [HANDLE_W-1:0] model_handle[int];

function automatic string key_name(input logic [CTX_W-1:0] ctx, input logic [RANK_W-1:0] rank,
                                   input logic [TAG_W-1:0] tag);
  return $sformatf("%0d/%0d/%0d", ctx, rank, tag);
endfunction

function automatic void model_event(input evt_type_e kind, input logic [CTX_W-1:0] ctx,
                                    input logic [POST_COOKIE_W-1:0] cookie,
                                    input logic [HANDLE_W-1:0] stamp);
  evt_ctx_t b;
  b = '0;
  b.ctx = ctx;
  b.cookie = cookie;
  b.stamp = stamp;
  model_events.push_back('{kind: kind, body: b});
endfunction

function automatic void model_handoff(input logic [CTX_W-1:0] ctx, input handoff_reason_e reason);
  evt_handoff_t b;
  b = '0;
  b.ctx = ctx;
  b.reason = reason;
  model_events.push_back('{kind: EVT_HANDOFF, body: b});
  model_state[int'(ctx)] = MODEL_HANDED_OFF;
endfunction

function automatic void model_error(input err_code_e code, input rcmd_t c);
  evt_error_t b;
  b = '0;
  b.code = code;
  b.source = 4'd15;
  b.detail = {13'b0, c.op, c.ctx};
  model_events.push_back('{kind: EVT_ERROR, body: b});
endfunction

function automatic model_state_e state_of(input logic [CTX_W-1:0] ctx);
  if (int'(ctx) >= NUM_CTX || !model_state.exists(int'(ctx))) return MODEL_DISABLED;
  return model_state[int'(ctx)];
endfunction

function automatic void model_message(input int id);
  string k;
  int pb;
  int ub[3];
  bit full;
  k  = key_name(reqs[id].ctx, reqs[id].rank, reqs[id].tag);
  pb = int'(bin_exact(reqs[id].ctx, reqs[id].rank, reqs[id].tag));
  for (int l = 0; l < 3; l++) ub[l] = int'(list_bin(l, reqs[id].ctx, reqs[id].rank, reqs[id].tag));
  model_handle[id] = '0;
  case (state_of(
      reqs[id].ctx
  ))
    MODEL_DISABLED:   model_status[id] = MST_NOT_MATCHED;
    MODEL_HANDED_OFF: model_status[id] = MST_HANDED_OFF;
    default: begin
      if (model_posted.exists(k) && model_posted[k].size() != 0) begin
        model_status[id] = MST_MATCHED;
        model_handle[id] = model_posted[k].pop_front();
        model_plen[pb]--;
        model_posted_count--;
      end else begin
        full = 1'b0;
        for (int l = 0; l < 3; l++) begin
          if (model_ulen[l].exists(ub[l]) && model_ulen[l][ub[l]] >= CHAIN_LIMIT) full = 1'b1;
        end
        if (full || model_unexp_count == UNEXP_ENTRIES) begin
          model_status[id] = MST_HANDED_OFF;
          model_handoff(reqs[id].ctx, full ? HOFF_CHAIN : HOFF_UNEXP);
        end else begin
          model_status[id] = MST_UNEXPECTED;
          model_handle[id] = model_stamp;
          model_unexp[k].push_back(model_stamp);
          model_stamp++;
          for (int l = 0; l < 3; l++) begin
            if (!model_ulen[l].exists(ub[l])) model_ulen[l][ub[l]] = 0;
            model_ulen[l][ub[l]]++;
          end
          model_unexp_count++;
        end
      end
    end
  endcase
endfunction

function automatic void model_command(input rcmd_t c);
  string k;
  int pb;
  k  = key_name(c.ctx, c.rank, c.tag);
  pb = int'(bin_exact(c.ctx, c.rank, c.tag));
  case (c.op)
    RCMD_CTX_ENABLE: begin
      if (int'(c.ctx) < NUM_CTX && state_of(c.ctx) == MODEL_DISABLED) begin
        model_state[int'(c.ctx)] = MODEL_ACTIVE;
      end else begin
        model_error(ERR_CTX_STATE, c);
      end
    end
    RCMD_POST: begin
      if (c.any_src || c.any_tag) begin
        $display("FAIL the exact-matching model takes no wildcard post");
        errors++;
      end else if (state_of(c.ctx) != MODEL_ACTIVE) begin
        model_event(EVT_POST_REJECTED, c.ctx, c.cookie, '0);
      end else if (model_unexp.exists(k) && model_unexp[k].size() != 0) begin
        logic [HANDLE_W-1:0] stamp;
        stamp = model_unexp[k].pop_front();
        model_event(EVT_MATCH, c.ctx, c.cookie, stamp);
        for (int l = 0; l < 3; l++) model_ulen[l][int'(list_bin(l, c.ctx, c.rank, c.tag))]--;
        model_unexp_count--;
      end else if ((model_plen.exists(
              pb
          ) && model_plen[pb] >= CHAIN_LIMIT) || model_posted_count == POSTED_ENTRIES) begin
        model_handoff(c.ctx, (model_posted_count == POSTED_ENTRIES) ? HOFF_POSTED : HOFF_CHAIN);
        model_event(EVT_POST_REJECTED, c.ctx, c.cookie, '0);
      end else begin
        model_posted[k].push_back(c.cookie);
        if (!model_plen.exists(pb)) model_plen[pb] = 0;
        model_plen[pb]++;
        model_posted_count++;
      end
    end
    default: model_error(ERR_BAD_COMMAND, c);
  endcase
endfunction

// run the model over everything taken and compare
task automatic model_check();
  int n_match;
  int n_handoff;
  n_match = 0;
  n_handoff = 0;
  model_stamp = '0;
  model_posted_count = 0;
  model_unexp_count = 0;
  foreach (take_log[i]) begin
    if (take_log[i].is_cmd) model_command(take_log[i].cmd);
    else model_message(take_log[i].id);
  end
  foreach (take_log[i]) begin
    int id;
    if (take_log[i].is_cmd) continue;
    id = take_log[i].id;
    if (model_status[id] == MST_UNEXPECTED || model_status[id] == MST_MATCHED ||
          model_status[id] == MST_NOT_MATCHED || model_status[id] == MST_HANDED_OFF) begin
      check_result(id, model_status[id], model_handle[id]);
    end
    if (model_status[id] == MST_HANDED_OFF) n_handoff++;
  end
  // HANDOFF_DONE waits on deliveries, so only one per handed-off context is checked
  begin
    evt_t kept[$];
    int done_seen[int];
    int done_want[int];
    foreach (model_events[i]) begin
      if (model_events[i].kind == EVT_HANDOFF) done_want[int'(ctx_body(model_events[i]).ctx)] = 1;
    end
    foreach (events[i]) begin
      if (events[i].kind == EVT_HANDOFF_DONE) begin
        int c;
        c = int'(ctx_body(events[i]).ctx);
        if (!done_want.exists(c) || done_seen.exists(c)) begin
          fail($sformatf("HANDOFF_DONE for context %0d, not handed off once", c));
        end
        done_seen[c] = 1;
      end else begin
        kept.push_back(events[i]);
      end
    end
    if (done_seen.num() != done_want.num()) begin
      fail($sformatf("%0d HANDOFF_DONE events for %0d hand-offs", done_seen.num(), done_want.num()
           ));
    end
    events = kept;
  end
  if (events.size() != model_events.size()) begin
    fail($sformatf("%0d events, the model expects %0d", events.size(), model_events.size()));
  end
  for (int i = 0; i < events.size() && i < model_events.size(); i++) begin
    if (events[i] != model_events[i]) begin
      fail($sformatf("event %0d is %h, the model expects %h", i, events[i], model_events[i]));
      break;
    end
    if (events[i].kind == EVT_MATCH) n_match++;
  end
  events.delete();
  check_free(POSTED_ENTRIES - model_posted_count, UNEXP_ENTRIES - model_unexp_count);
  $display(
      "model: %0d operations, %0d MATCH events, %0d messages handed off, %0d posted, %0d unexpected left",
      take_log.size(), n_match, n_handoff, model_posted_count, model_unexp_count);
endtask

// random exact traffic over a few keys per context, with backpressure
task automatic test_stress();
  localparam int NUM_OPS = 4000;
  localparam int FIRST_CTX = 40;
  localparam int NUM_STRESS_CTX = 40;
  longint tags[6];
  int ctx;
  tags[0] = alias_tag(0, 'h9);
  tags[1] = alias_tag(1, 'h9);
  tags[2] = 'h1234;
  tags[3] = 'h777;
  tags[4] = 'h8000_0001;
  tags[5] = 'h3C;
  random_evt_stall = 1'b1;
  random_dlv_gap = 1'b1;
  take_log.delete();
  for (int c = 0; c < NUM_STRESS_CTX; c++) begin
    enable(FIRST_CTX + c, longint'($urandom));
  end
  settle();
  for (int i = 0; i < NUM_OPS; i++) begin
    int r;
    r   = int'($urandom % 100);
    ctx = FIRST_CTX + int'($urandom % NUM_STRESS_CTX);
    if (r < 2) ctx = 200;
    else if (r < 3) ctx = 5000;
    if ($urandom % 100 < 45) begin
      int port;
      port = int'($urandom % NP);
      // an ingress holds far fewer requests than there are tickets
      while (outstanding[port].num() >= 128) @(posedge clk);
      void'(msg(port, ctx, 1 + int'($urandom % 4), tags[$urandom%6]));
    end else if (r < 4) begin
      enable(FIRST_CTX + int'($urandom % NUM_STRESS_CTX), 0);
    end else begin
      post(ctx, 1 + int'($urandom % 4), tags[$urandom%6], 'h6000_0000 + i);
    end
    // the host posts at its own pace
    if ($urandom % 8 == 0) begin
      repeat ($urandom % 6) @(posedge clk);
    end
  end
  settle(2000);
  model_check();
  audit();
endtask

// reset in the middle of traffic, then an access in the first cycle after it
task automatic test_reset();
  int id;
  for (int c = 0; c < 16; c++) enable(c, 0);
  settle();
  for (int i = 0; i < 400; i++) begin
    if (i % 2 == 0) void'(msg(i % NP, i % 16, i % 5, i % 7));
    else post(i % 16, i % 5, i % 7, 'h7000_0000 + i);
  end
  repeat (300) @(posedge clk);
  rst_n = 1'b0;
  for (int p = 0; p < NP; p++) begin
    port_q[p].delete();
    outstanding[p].delete();
  end
  cmd_q.delete();
  dlv_q.delete();
  take_log.delete();
  random_evt_stall = 1'b0;
  // queued before reset ends, so both are offered in its first cycle
  early_run = 1'b1;
  id = msg(0, 1, 2, 3);
  post(2, 1, 1, 'h71);
  do_reset();
  settle();
  check_event(EVT_POST_REJECTED, 2, 'h71);
  // state was reset: the context is disabled again and the stores are empty
  check_result(id, MST_NOT_MATCHED, '0);
  check_free(POSTED_ENTRIES, UNEXP_ENTRIES);
  audit();
  enable(1, 0);
  settle();
  id = msg(1, 1, 2, 3);
  settle();
  check_result(id, MST_UNEXPECTED, '0);
  post(1, 2, 3, 'h72);
  settle();
  check_event(EVT_MATCH, 1, 'h72, 0);
  check_no_event();
  check_free(POSTED_ENTRIES, UNEXP_ENTRIES);
  audit();
endtask

// both stores filled to capacity, so posts overflow into foreign banks and the
// store-full hand-offs are reached
task automatic test_fill();
  localparam int NUM_FILL = POSTED_ENTRIES + 8;
  int key_ctx[NUM_FILL];
  int key_rank[NUM_FILL];
  longint key_tag[NUM_FILL];
  int order[$];
  take_log.delete();
  for (int c = 0; c < NUM_CTX; c++) enable(c, longint'($urandom));
  settle();
  for (int i = 0; i < NUM_FILL; i++) begin
    key_ctx[i]  = i % NUM_CTX;
    key_rank[i] = i;
    key_tag[i]  = longint'($urandom);
    post(key_ctx[i], key_rank[i], key_tag[i], 'h8000_0000 + i);
    order.push_back(i);
  end
  settle();
  $display("fill: posted store holds %0d free entries", posted_free);
  // take every post back, in another order
  order.shuffle();
  foreach (order[i]) begin
    int port;
    port = i % NP;
    while (outstanding[port].num() >= 128) @(posedge clk);
    void'(msg(port, key_ctx[order[i]], key_rank[order[i]], key_tag[order[i]]));
  end
  settle();
  // unexpected store
  for (int i = 0; i < UNEXP_ENTRIES + 400; i++) begin
    int port;
    port = i % NP;
    while (outstanding[port].num() >= 128) @(posedge clk);
    void'(msg(port, i % NUM_CTX, i, longint'($urandom)));
  end
  settle();
  $display("fill: unexpected store holds %0d free entries", unexp_free);
  // completion events wait for a scan over every context
  settle(2000);
  model_check();
  audit();
endtask

// purges under traffic: contexts are disabled and enabled again, and one
// context per round is handed off and resumed, while others keep matching on
// aliasing chains; then every context is disabled and both stores must be
// empty and well formed
task automatic test_purge();
  localparam int FIRST_CTX = 100;
  localparam int NUM_PURGE_CTX = 24;
  localparam int ROUNDS = 5;
  longint tags[4];
  bit disabled[NUM_PURGE_CTX];
  int disables;
  int done_count;
  int handoff_count;
  int handoff_done_count;
  int resume_count;
  int bad_count;
  int ctx;
  int held;
  int held_ctx[int];
  int handoffs[int];
  int handoff_dones[int];
  int other_count;
  tags[0] = alias_tag(0, 'h5);
  tags[1] = alias_tag(1, 'h5);
  tags[2] = 'h42;
  tags[3] = 'h7;
  disables = 0;
  random_evt_stall = 1'b1;
  random_dlv_gap = 1'b1;
  events.delete();
  for (int c = 0; c < NUM_PURGE_CTX; c++) begin
    enable(FIRST_CTX + c, longint'($urandom));
  end
  settle();
  for (int round = 0; round < ROUNDS; round++) begin
    for (int c = 0; c < NUM_PURGE_CTX; c++) disabled[c] = 1'b0;
    held = (round * 5) % NUM_PURGE_CTX;
    held_ctx[FIRST_CTX+held] = 1;
    for (int i = 0; i < 300; i++) begin
      int c;
      c   = int'($urandom % NUM_PURGE_CTX);
      ctx = FIRST_CTX + c;
      // one exact posted chain past its limit hands the context off
      if (i == 150) begin
        for (int k = 0; k <= CHAIN_LIMIT; k++) begin
          post(FIRST_CTX + held, 9, alias_tag(k, 'h99), 'h7100_0000 + k);
        end
      end
      if ($urandom % 100 < 50) begin
        int port;
        port = int'($urandom % NP);
        while (outstanding[port].num() >= 128) @(posedge clk);
        void'(msg(port, ctx, 1 + int'($urandom % 3), tags[$urandom%4]));
      end else begin
        command(RCMD_POST, ctx, 1 + int'($urandom % 3), tags[$urandom%4], 'h7000_0000 + i,
                $urandom % 4 == 0, $urandom % 4 == 1);
      end
      if ((i % 50 == 25) && !disabled[c] && (c != held)) begin
        command(RCMD_CTX_DISABLE, ctx, 0, 0, 0);
        disabled[c] = 1'b1;
        disables++;
      end
      if ($urandom % 4 == 0) begin
        repeat ($urandom % 4) @(posedge clk);
      end
    end
    settle(25000);
    command(RCMD_RESUME_CTX, FIRST_CTX + held, 0, 0, 0);
    for (int c = 0; c < NUM_PURGE_CTX; c++) begin
      if (disabled[c]) enable(FIRST_CTX + c, longint'($urandom));
    end
    settle(25000);
  end

  // everything out
  for (int c = 0; c < NUM_PURGE_CTX; c++) begin
    command(RCMD_CTX_DISABLE, FIRST_CTX + c, 0, 0, 0);
    disables++;
  end
  settle(100000);
  done_count = 0;
  handoff_count = 0;
  handoff_done_count = 0;
  resume_count = 0;
  bad_count = 0;
  foreach (events[i]) begin
    int c;
    evt_handoff_t h;
    c = int'(ctx_body(events[i]).ctx);
    h = evt_handoff_t'(events[i].body);
    if (events[i].kind == EVT_DISABLE_DONE) done_count++;
    if (events[i].kind == EVT_HANDOFF) begin
      handoff_count++;
      handoffs[c] = handoffs.exists(c) ? handoffs[c] + 1 : 1;
      if (h.reason != HOFF_CHAIN) begin
        fail($sformatf("context %0d handed off with reason %0d", c, h.reason));
      end
    end
    if (events[i].kind == EVT_HANDOFF_DONE) begin
      handoff_done_count++;
      handoff_dones[c] = handoff_dones.exists(c) ? handoff_dones[c] + 1 : 1;
    end
    if (events[i].kind == EVT_RESUME_DONE) resume_count++;
    if (events[i].kind == EVT_ERROR) bad_count++;
  end
  events.delete();

  // The random traffic can also fill an unexpected chain that two contexts share, so
  // other contexts may hand off once. Only the held ones are resumed.
  other_count = 0;
  foreach (handoffs[c]) begin
    if (!held_ctx.exists(c)) other_count++;
    if (!handoff_dones.exists(c)) handoff_dones[c] = 0;
    if (handoffs[c] != 1 || handoff_dones[c] != 1) begin
      fail(
          $sformatf(
          "context %0d: %0d hand-offs and %0d HANDOFF_DONE events", c, handoffs[c], handoff_dones[c]
          ));
    end
  end
  foreach (held_ctx[c]) begin
    if (!handoffs.exists(c)) fail($sformatf("held context %0d was not handed off", c));
  end
  $display("purge: %0d hand-offs of the held contexts and %0d of others", ROUNDS, other_count);
  if (handoff_count != ROUNDS + other_count || handoff_done_count != handoff_count ||
      resume_count != ROUNDS) begin
    fail($sformatf(
         "%0d hand-offs, %0d HANDOFF_DONE and %0d RESUME_DONE events, expected %0d, %0d and %0d",
         handoff_count,
         handoff_done_count,
         resume_count,
         ROUNDS + other_count,
         ROUNDS + other_count,
         ROUNDS
         ));
  end
  if (done_count != disables || bad_count != 0) begin
    fail($sformatf(
         "%0d DISABLE_DONE events for %0d disables, %0d errors", done_count, disables, bad_count));
  end
  check_free(POSTED_ENTRIES, UNEXP_ENTRIES);
  audit();
endtask

// a purge races operations of another context on one shared exact bin, in
// both stores: the purged context holds headers and posts on the bin while
// the other context appends, matches and unlinks on it in every other frame
task automatic test_purge_race();
  localparam int CTX_A = 30;
  localparam int CTX_B = 31;
  localparam int NUM_HDR = 8;
  localparam int NUM_POST = 4;
  localparam int NUM_B_OPS = 600;
  longint base;
  longint base_b;
  int id;
  int done_count;
  int bad_count;
  base = 'h0002_4000;
  base_b = base ^ longint'(bin_exact(CTX_W'(CTX_A), 24'd1, TAG_W'(base)) ^
                           bin_exact(CTX_W'(CTX_B), 24'd1, TAG_W'(base)));
  if (bin_exact(
          CTX_W'(CTX_B), 24'd1, TAG_W'(alias_tag(3, base_b))
      ) != bin_exact(
          CTX_W'(CTX_A), 24'd1, TAG_W'(alias_tag(5, base))
      )) begin
    fail("purge_race: keys of the two contexts do not share a bin");
  end
  random_evt_stall = 1'b1;
  random_dlv_gap   = 1'b1;
  events.delete();
  enable(CTX_A, 0);
  enable(CTX_B, 0);
  settle();
  for (int k = 0; k < NUM_HDR; k++) begin
    void'(msg(k % NP, CTX_A, 1, alias_tag(k, base)));
  end
  settle();
  for (int k = 0; k < NUM_POST; k++) begin
    post(CTX_A, 1, alias_tag(100 + k, base), 'h7200_0000 + k);
  end
  settle();
  check_no_event();

  // the other context works the shared bin while the first is purged
  for (int j = 0; j < NUM_B_OPS; j++) begin
    if (j == NUM_B_OPS / 4) command(RCMD_CTX_DISABLE, CTX_A, 0, 0, 0);
    while (outstanding[0].num() >= 64) @(posedge clk);
    void'(msg(0, CTX_B, 1, alias_tag(j % 4, base_b)));
    post(CTX_B, 1, alias_tag((j + 2) % 4, base_b), 'h7300_0000 + j);
    repeat ($urandom % 12) @(posedge clk);
  end
  settle(8000);
  audit();

  // everything out
  command(RCMD_CTX_DISABLE, CTX_B, 0, 0, 0);
  settle(8000);
  done_count = 0;
  bad_count  = 0;
  foreach (events[i]) begin
    if (events[i].kind == EVT_DISABLE_DONE) done_count++;
    else if (events[i].kind != EVT_MATCH) bad_count++;
  end
  events.delete();
  if (done_count != 2 || bad_count != 0) begin
    fail($sformatf("%0d DISABLE_DONE events, %0d others apart from MATCH", done_count, bad_count));
  end
  id = msg(1, CTX_A, 1, alias_tag(0, base));
  settle();
  check_result(id, MST_NOT_MATCHED, '0);
  check_free(POSTED_ENTRIES, UNEXP_ENTRIES);
  audit();
endtask
