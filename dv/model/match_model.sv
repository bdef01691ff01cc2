class match_model;

  // sizes
  localparam int NUM_CTX = 256;
  localparam int POSTED_ENTRIES = 8192;
  localparam int UNEXP_ENTRIES = 8192;
  localparam int NUM_BINS = 2048;
  localparam int CHAIN_LIMIT = 16;
  localparam int AGE_WALK_LIMIT = 16;

  // match status
  localparam bit [2:0] ST_NONE = 3'd0;
  localparam bit [2:0] ST_MATCHED = 3'd1;
  localparam bit [2:0] ST_UNEXPECTED = 3'd2;
  localparam bit [2:0] ST_HANDED_OFF = 3'd3;
  localparam bit [2:0] ST_NOT_MATCHED = 3'd4;

  // event types
  localparam bit [3:0] EV_MATCH = 4'd2;
  localparam bit [3:0] EV_HANDOFF = 4'd3;
  localparam bit [3:0] EV_HANDOFF_DONE = 4'd4;
  localparam bit [3:0] EV_DISABLE_DONE = 4'd5;
  localparam bit [3:0] EV_RESUME_DONE = 4'd6;
  localparam bit [3:0] EV_POST_REJECTED = 4'd7;
  localparam bit [3:0] EV_CANCEL_DONE = 4'd8;
  localparam bit [3:0] EV_CANCEL_MISS = 4'd9;
  localparam bit [3:0] EV_ERROR = 4'd12;

  // hand-off reasons and error codes
  localparam bit [3:0] HOFF_CHAIN = 4'd1;
  localparam bit [3:0] HOFF_POSTED = 4'd2;
  localparam bit [3:0] HOFF_UNEXP = 4'd3;
  localparam bit [3:0] HOFF_AGE = 4'd4;
  localparam bit [7:0] ERR_BAD_COMMAND = 8'd9;
  localparam bit [7:0] ERR_CTX_STATE = 8'd10;
  localparam bit [3:0] SRC_COMMAND = 4'd15;

  // receive command ops
  localparam bit [2:0] OP_POST = 3'd0;
  localparam bit [2:0] OP_CANCEL = 3'd1;
  localparam bit [2:0] OP_CTX_ENABLE = 3'd2;
  localparam bit [2:0] OP_CTX_DISABLE = 3'd3;
  localparam bit [2:0] OP_RESUME_CTX = 3'd4;
  localparam bit [2:0] OP_RESUME_FLOW = 3'd5;

  // posted indexes: 0 exact, 1 ANY_SOURCE, 2 ANY_TAG, 3 both; a post with a
  // nonzero effective mask sits on ANY_TAG, or on both with ANY_SOURCE
  localparam int IDX_EXACT = 0;
  localparam int IDX_ANY_SRC = 1;
  localparam int IDX_ANY_TAG = 2;
  localparam int IDX_BOTH = 3;

  // context states
  localparam int CTX_OFF = 0;
  localparam int CTX_ON = 1;
  localparam int CTX_HANDED_OFF = 2;
  localparam int CTX_RESUMING = 3;

  typedef struct {
    bit [2:0]  status;
    bit [31:0] handle;
  } result_t;

  // stamp is the model's own stamp, mapped to the design's by check_stamp
  typedef struct {
    bit [3:0]  kind;
    bit [15:0] ctx;
    bit [31:0] cookie;
    bit [31:0] stamp;
    bit [3:0]  reason;
    bit [7:0]  code;
    bit [3:0]  source;
    bit [2:0]  op;
  } event_t;

  typedef struct {
    bit [11:0] flow;
    bit              repin;
  } flow_resume_t;

  // tag holds only the bits the mask leaves clear, and any_tag is set for a
  // mask of all ones
  typedef struct {
    bit [31:0] seq;
    bit [23:0] rank;
    bit [31:0] tag;
    bit [31:0] mask;
    bit        any_src;
    bit        any_tag;
    bit [31:0] cookie;
    int        index;
    bit [10:0] bin;
  } post_t;

  typedef struct {
    bit [31:0] stamp;
    bit [23:0] rank;
    bit [31:0] tag;
    bit [10:0] bin_exact;
    bit [10:0] bin_any_src;
    bit [10:0] bin_any_tag;
  } header_t;

  // state
  int                  ctx_state[int];
  bit           [31:0] seq_next[int];
  post_t               posts[int]                     [       $];
  header_t             headers[int]                   [       $];
  int                  posted_len        [4]          [NUM_BINS];
  int                  unexp_len         [3]          [NUM_BINS];
  int                  posted_live;
  int                  unexp_live;
  bit           [31:0] stamp_next;

  // results issued and not yet delivered, and the waits of the done events
  int                  outstanding[int];
  int                  handoff_wait[int];
  int                  disable_wait[int];

  event_t              events            [$];
  flow_resume_t        flow_resumes      [$];

  // stamp relation between model and design
  bit           [31:0] stamp_seen[bit         [31:0]];
  bit           [31:0] stamp_model[bit        [31:0]];
  int                  stamp_ctx[bit          [31:0]];

  function new();
    reset();
  endfunction

  function void reset();
    for (int c = 0; c < NUM_CTX; c++) begin
      ctx_state[c] = CTX_OFF;
      seq_next[c]  = '0;
      posts[c].delete();
      headers[c].delete();
      outstanding[c]  = 0;
      handoff_wait[c] = -1;
      disable_wait[c] = -1;
    end
    for (int b = 0; b < NUM_BINS; b++) begin
      for (int i = 0; i < 4; i++) posted_len[i][b] = 0;
      for (int i = 0; i < 3; i++) unexp_len[i][b] = 0;
    end
    posted_live = 0;
    unexp_live  = 0;
    stamp_next  = '0;
    events.delete();
    flow_resumes.delete();
    stamp_seen.delete();
    stamp_model.delete();
    stamp_ctx.delete();
  endfunction

  // hashes

  static function bit [10:0] fold(bit [79:0] key);
    bit [87:0] padded;
    bit [10:0] acc;
    padded = {8'h00, key};
    acc = '0;
    for (int s = 0; s < 8; s++) acc = acc ^ padded[s*11+:11];
    return acc;
  endfunction

  static function bit [10:0] bin_exact(bit [15:0] ctx, bit [23:0] rank, bit [31:0] tag);
    return fold({8'h00, ctx, rank, tag});
  endfunction

  static function bit [10:0] bin_any_src(bit [15:0] ctx, bit [31:0] tag);
    return fold({8'h5a, 24'h0, ctx, tag});
  endfunction

  static function bit [10:0] bin_any_tag(bit [15:0] ctx, bit [23:0] rank);
    return fold({8'ha5, 32'h0, ctx, rank});
  endfunction

  static function bit [10:0] bin_both(bit [15:0] ctx);
    return fold({8'h3c, 56'h0, ctx});
  endfunction

  static function bit [11:0] flow_hash(bit [19:0] nid, bit [2:0] cls);
    return nid[11:0] ^ {4'b0, nid[19:12]} ^ {cls, 9'b0};
  endfunction

  // a older than b, wrap-safe
  static function bit seq_older(bit [31:0] a, bit [31:0] b);
    bit [31:0] diff;
    diff = a - b;
    return diff[31];
  endfunction

  // masks

  static function bit [31:0] effective_mask(bit any_tag, bit [31:0] mask);
    return any_tag ? '1 : mask;
  endfunction

  static function bit tag_eligible(bit [31:0] post_tag, bit [31:0] mask, bit [31:0] tag);
    return ((post_tag ^ tag) & ~mask) == '0;
  endfunction

  static function bit [10:0] post_bin(bit [15:0] ctx, bit [23:0] rank, bit any_src, bit [31:0] tag,
                                      bit any_tag, bit [31:0] mask = '0);
    bit wild;
    wild = effective_mask(any_tag, mask) != '0;
    if (any_src && wild) return bin_both(ctx);
    if (any_src) return bin_any_src(ctx, tag);
    if (wild) return bin_any_tag(ctx, rank);
    return bin_exact(ctx, rank, tag);
  endfunction

  static function int post_index(bit any_src, bit any_tag, bit [31:0] mask = '0);
    bit wild;
    wild = effective_mask(any_tag, mask) != '0;
    return any_src && wild ? IDX_BOTH : any_src ? IDX_ANY_SRC : wild ? IDX_ANY_TAG : IDX_EXACT;
  endfunction

  // queries

  function int posted_free();
    return POSTED_ENTRIES - posted_live;
  endfunction

  function int unexp_free();
    return UNEXP_ENTRIES - unexp_live;
  endfunction

  function int posted_chain(int index, bit [10:0] bin);
    return posted_len[index][bin];
  endfunction

  function int unexp_chain(int index, bit [10:0] bin);
    return unexp_len[index][bin];
  endfunction

  function int state_of(int ctx);
    return ctx < NUM_CTX ? ctx_state[ctx] : CTX_OFF;
  endfunction

  function int live_posts(int ctx);
    return posts[ctx].size();
  endfunction

  function int live_headers(int ctx);
    return headers[ctx].size();
  endfunction

  function int stored_headers();
    return int'(stamp_next);
  endfunction

  // events

  function void raise(bit [3:0] kind, int ctx, bit [31:0] cookie = '0, bit [31:0] stamp = '0,
                      bit [3:0] reason = '0, bit [7:0] code = '0, bit [2:0] op = '0);
    event_t e;
    e.kind = kind;
    e.ctx = 16'(ctx);
    e.cookie = cookie;
    e.stamp = stamp;
    e.reason = reason;
    e.code = code;
    e.source = kind == EV_ERROR ? SRC_COMMAND : 4'd0;
    e.op = op;
    events.push_back(e);
  endfunction

  // command errors carry the context and op of the command
  function void raise_error(bit [7:0] code, int ctx, bit [2:0] op);
    raise(EV_ERROR, ctx, '0, '0, '0, code, op);
  endfunction

  // a context is handed off from the cut until RESUME_DONE
  function bit handed_off(int ctx);
    return ctx < NUM_CTX && (ctx_state[ctx] == CTX_HANDED_OFF || ctx_state[ctx] == CTX_RESUMING);
  endfunction

  // hand-off

  function void hand_off(int ctx, bit [3:0] reason);
    ctx_state[ctx] = CTX_HANDED_OFF;
    raise(EV_HANDOFF, ctx, '0, '0, reason);
  endfunction

  function void arm_handoff_done(int ctx);
    handoff_wait[ctx] = outstanding[ctx];
    if (handoff_wait[ctx] == 0) begin
      handoff_wait[ctx] = -1;
      raise(EV_HANDOFF_DONE, ctx);
    end
  endfunction

  // message arrival

  function result_t message(int ctx, bit [23:0] rank, bit [31:0] tag);
    result_t r;
    int best;
    bit [10:0] key_bins[3];
    r.handle = '0;

    if (ctx >= NUM_CTX || ctx_state[ctx] == CTX_OFF) begin
      r.status = ST_NOT_MATCHED;
      if (ctx < NUM_CTX) outstanding[ctx]++;
      return r;
    end
    outstanding[ctx]++;
    if (handed_off(ctx)) begin
      r.status = ST_HANDED_OFF;
      return r;
    end

    // oldest eligible post
    best = -1;
    foreach (posts[ctx][i]) begin
      if ((posts[ctx][i].any_src || posts[ctx][i].rank == rank) &&
          tag_eligible(posts[ctx][i].tag, posts[ctx][i].mask, tag)) begin
        if (best < 0 || seq_older(posts[ctx][i].seq, posts[ctx][best].seq)) best = i;
      end
    end
    if (best >= 0) begin
      r.status = ST_MATCHED;
      r.handle = posts[ctx][best].cookie;
      unlink_post(ctx, best);
      return r;
    end

    // store as unexpected, or cut
    key_bins[0] = bin_exact(16'(ctx), rank, tag);
    key_bins[1] = bin_any_src(16'(ctx), tag);
    key_bins[2] = bin_any_tag(16'(ctx), rank);
    if (unexp_live >= UNEXP_ENTRIES) begin
      r.status = ST_HANDED_OFF;
      hand_off(ctx, HOFF_UNEXP);
      arm_handoff_done(ctx);
      return r;
    end
    for (int i = 0; i < 3; i++) begin
      if (unexp_len[i][key_bins[i]] >= CHAIN_LIMIT) begin
        r.status = ST_HANDED_OFF;
        hand_off(ctx, HOFF_CHAIN);
        arm_handoff_done(ctx);
        return r;
      end
    end
    begin
      header_t h;
      h.stamp = stamp_next;
      h.rank = rank;
      h.tag = tag;
      h.bin_exact = key_bins[0];
      h.bin_any_src = key_bins[1];
      h.bin_any_tag = key_bins[2];
      headers[ctx].push_back(h);
      for (int i = 0; i < 3; i++) unexp_len[i][key_bins[i]]++;
      unexp_live++;
      stamp_ctx[stamp_next] = ctx;
      r.status = ST_UNEXPECTED;
      r.handle = stamp_next;
      stamp_next++;
    end
    return r;
  endfunction

  function void unlink_post(int ctx, int i);
    posted_len[posts[ctx][i].index][posts[ctx][i].bin]--;
    posted_live--;
    posts[ctx].delete(i);
  endfunction

  function void unlink_header(int ctx, int i);
    unexp_len[0][headers[ctx][i].bin_exact]--;
    unexp_len[1][headers[ctx][i].bin_any_src]--;
    unexp_len[2][headers[ctx][i].bin_any_tag]--;
    unexp_live--;
    headers[ctx].delete(i);
  endfunction

  // receive commands

  function void post(int ctx, bit [23:0] rank, bit any_src, bit [31:0] tag, bit any_tag,
                     bit [31:0] cookie, bit [31:0] mask = '0);
    int best;
    int index;
    bit [31:0] effective;
    bit [10:0] bin;

    if (ctx >= NUM_CTX || ctx_state[ctx] != CTX_ON) begin
      raise(EV_POST_REJECTED, ctx, cookie);
      return;
    end
    effective = effective_mask(any_tag, mask);

    // oldest eligible unexpected header, by arrival
    best = -1;
    foreach (headers[ctx][i]) begin
      if ((any_src || headers[ctx][i].rank == rank) &&
          tag_eligible(tag, effective, headers[ctx][i].tag)) begin
        if (best < 0 || seq_older(headers[ctx][i].stamp, headers[ctx][best].stamp)) best = i;
      end
    end

    // a partial mask with ANY_SOURCE reads at most AGE_WALK_LIMIT headers of the age
    // list, which is the order of headers[ctx]
    if (any_src && effective != '0 && effective != '1) begin
      if (best >= AGE_WALK_LIMIT) best = -1;
      if (best < 0 && headers[ctx].size() > AGE_WALK_LIMIT) begin
        hand_off(ctx, HOFF_AGE);
        raise(EV_POST_REJECTED, ctx, cookie);
        arm_handoff_done(ctx);
        return;
      end
    end

    if (best >= 0) begin
      raise(EV_MATCH, ctx, cookie, headers[ctx][best].stamp);
      unlink_header(ctx, best);
      return;
    end

    // store, or cut
    index = post_index(any_src, any_tag, mask);
    bin   = post_bin(16'(ctx), rank, any_src, tag, any_tag, mask);
    if (posted_live >= POSTED_ENTRIES || posted_len[index][bin] >= CHAIN_LIMIT) begin
      hand_off(ctx, posted_live >= POSTED_ENTRIES ? HOFF_POSTED : HOFF_CHAIN);
      raise(EV_POST_REJECTED, ctx, cookie);
      arm_handoff_done(ctx);
      return;
    end
    begin
      post_t p;
      p.seq = seq_next[ctx];
      p.rank = any_src ? '0 : rank;
      p.tag = tag & ~effective;
      p.mask = effective;
      p.any_src = any_src;
      p.any_tag = effective == '1;
      p.cookie = cookie;
      p.index = index;
      p.bin = bin;
      posts[ctx].push_back(p);
      posted_len[index][bin]++;
      posted_live++;
      seq_next[ctx]++;
    end
  endfunction

  // the oldest live post of the context with this key, effective mask and
  // cookie; the rank of an ANY_SOURCE post and the masked tag bits take no part
  function void cancel(int ctx, bit [23:0] rank, bit any_src, bit [31:0] tag, bit any_tag,
                       bit [31:0] cookie, bit [31:0] mask = '0);
    int best;
    bit [31:0] effective;
    best = -1;
    effective = effective_mask(any_tag, mask);
    if (ctx < NUM_CTX && ctx_state[ctx] == CTX_ON) begin
      foreach (posts[ctx][i]) begin
        if (posts[ctx][i].cookie == cookie && posts[ctx][i].any_src == any_src &&
            posts[ctx][i].mask == effective && (any_src || posts[ctx][i].rank == rank) &&
            tag_eligible(posts[ctx][i].tag, effective, tag) &&
            (best < 0 || seq_older(
                posts[ctx][i].seq, posts[ctx][best].seq
            )))
          best = i;
      end
    end
    if (best < 0) begin
      raise(EV_CANCEL_MISS, ctx, cookie);
    end else begin
      unlink_post(ctx, best);
      raise(EV_CANCEL_DONE, ctx, cookie);
    end
  endfunction

  function void purge(int ctx);
    while (posts[ctx].size() > 0) unlink_post(ctx, 0);
    while (headers[ctx].size() > 0) unlink_header(ctx, 0);
  endfunction

  function void enable(int ctx, bit [31:0] seq);
    if (ctx >= NUM_CTX || ctx_state[ctx] != CTX_OFF) begin
      raise_error(ERR_CTX_STATE, ctx, OP_CTX_ENABLE);
      return;
    end
    ctx_state[ctx] = CTX_ON;
    seq_next[ctx]  = seq;
  endfunction

  function void disable_ctx(int ctx);
    if (ctx >= NUM_CTX || ctx_state[ctx] == CTX_OFF) begin
      raise_error(ERR_CTX_STATE, ctx, OP_CTX_DISABLE);
      return;
    end
    purge(ctx);
    ctx_state[ctx] = CTX_OFF;
    handoff_wait[ctx] = -1;
    disable_wait[ctx] = outstanding[ctx];
    if (disable_wait[ctx] == 0) begin
      disable_wait[ctx] = -1;
      raise(EV_DISABLE_DONE, ctx);
    end
  endfunction

  // The purge is applied at once. The context stays handed off until every
  // result of it has been delivered, and the design may end its purge later,
  // so a test offers nothing to the context between the last delivery and
  // the RESUME_DONE it sees.
  function void resume_ctx(int ctx);
    if (ctx >= NUM_CTX || ctx_state[ctx] != CTX_HANDED_OFF) begin
      raise_error(ERR_CTX_STATE, ctx, OP_RESUME_CTX);
      return;
    end
    purge(ctx);
    ctx_state[ctx] = CTX_RESUMING;
    resume_check(ctx);
  endfunction

  function void resume_check(int ctx);
    if (ctx_state[ctx] == CTX_RESUMING && outstanding[ctx] == 0) begin
      ctx_state[ctx] = CTX_ON;
      raise(EV_RESUME_DONE, ctx);
    end
  endfunction

  function void resume_flow(bit [19:0] nid, bit [2:0] cls, bit repin);
    flow_resume_t f;
    f.flow  = flow_hash(nid, cls);
    f.repin = repin;
    flow_resumes.push_back(f);
  endfunction

  // one beat of the receive command channel
  function void command(bit [255:0] data);
    bit [2:0] op;
    int       ctx;
    op  = data[2:0];
    ctx = int'(data[106:91]);
    case (op)
      OP_POST: post(ctx, data[90:67], data[108], data[66:35], data[107], data[34:3], data[159:128]);
      OP_CANCEL:
      cancel(ctx, data[90:67], data[108], data[66:35], data[107], data[34:3], data[159:128]);
      OP_CTX_ENABLE: enable(ctx, data[34:3]);
      OP_CTX_DISABLE: disable_ctx(ctx);
      OP_RESUME_CTX: resume_ctx(ctx);
      OP_RESUME_FLOW: resume_flow(data[86:67], data[37:35], data[109]);
      default: raise_error(ERR_BAD_COMMAND, ctx, op);
    endcase
  endfunction

  static function bit [255:0] encode(bit [2:0] op, bit [15:0] ctx, bit [23:0] rank = '0,
                                     bit [31:0] tag = '0, bit [31:0] cookie = '0,
                                     bit any_src = 1'b0, bit any_tag = 1'b0, bit repin = 1'b0,
                                     bit [31:0] mask = '0);
    bit [255:0] data;
    data = '0;
    data[159:128] = mask;
    data[109] = repin;
    data[108] = any_src;
    data[107] = any_tag;
    data[106:91] = ctx;
    data[90:67] = rank;
    data[66:35] = tag;
    data[34:3] = cookie;
    data[2:0] = op;
    return data;
  endfunction

  // one result reported delivered to the host
  function void delivered(int ctx);
    if (ctx >= NUM_CTX) return;
    if (outstanding[ctx] > 0) outstanding[ctx]--;
    if (handoff_wait[ctx] > 0) begin
      handoff_wait[ctx]--;
      if (handoff_wait[ctx] == 0) begin
        handoff_wait[ctx] = -1;
        raise(EV_HANDOFF_DONE, ctx);
      end
    end
    if (disable_wait[ctx] > 0) begin
      disable_wait[ctx]--;
      if (disable_wait[ctx] == 0) begin
        disable_wait[ctx] = -1;
        raise(EV_DISABLE_DONE, ctx);
      end
    end
    resume_check(ctx);
  endfunction

  // Stamps are compared as a relation, because headers of different contexts
  // may be stored in another order than the model takes them: one model stamp
  // maps to exactly one design stamp.
  function string check_stamp(bit [31:0] model_stamp, bit [31:0] seen);
    if (stamp_seen.exists(model_stamp)) begin
      if (stamp_seen[model_stamp] != seen)
        return $sformatf(
            "stamp of header %0d seen as 0x%08x, earlier as 0x%08x",
            model_stamp,
            seen,
            stamp_seen[model_stamp]
        );
      return "";
    end
    if (stamp_model.exists(seen))
      return $sformatf(
          "stamp 0x%08x given to headers %0d and %0d", seen, stamp_model[seen], model_stamp
      );
    stamp_seen[model_stamp] = seen;
    stamp_model[seen] = model_stamp;
    return "";
  endfunction

  // every stored header got one stamp, the stamps run from zero without a
  // gap, and the headers of one context carry rising stamps
  function string check_stamps();
    bit [31:0] base;
    bit [31:0] last[int];
    int low;
    int high;
    int offset;
    int n;
    n = 0;
    low = 0;
    high = 0;
    foreach (stamp_seen[m]) begin
      if (n == 0) base = stamp_seen[m];
      offset = int'(stamp_seen[m] - base);
      if (offset < low) low = offset;
      if (offset > high) high = offset;
      if (stamp_ctx.exists(m)) begin
        if (last.exists(stamp_ctx[m]) && !seq_older(last[stamp_ctx[m]], stamp_seen[m]))
          return $sformatf(
              "context %0d: header %0d has stamp 0x%08x, not after 0x%08x",
              stamp_ctx[m],
              m,
              stamp_seen[m],
              last[stamp_ctx[m]]
          );
        last[stamp_ctx[m]] = stamp_seen[m];
      end
      n++;
    end
    if (n > 0 && high - low + 1 != n)
      return $sformatf("%0d stamps spread over %0d values", n, high - low + 1);
    if (n > 0 && base + 32'(low) != '0)
      return $sformatf("stamps start at 0x%08x after reset, not at zero", base + 32'(low));
    return "";
  endfunction

endclass
