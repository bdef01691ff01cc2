module match_formal
  import brg_pkg::*;
#(
    localparam int PORTS = 2,
    localparam int CONTEXTS = 2,
    localparam int POSTS = 4,
    localparam int HEADERS = 4,
    localparam int KEY_W = 2,
    localparam int WALK_LIMIT = 2,
    localparam int RESULT_DEPTH = 4,
    localparam int EVENT_DEPTH = 16,
    localparam int STAMP_W = 8,
    localparam int RESULT_LIMIT = 29,
    parameter bit WALK_PROOF = 1'b0
) (
    input logic                        i_clk,
    input logic [PORTS-1:0]            i_mreq_valid,
    input logic [PORTS-1:0]            i_mreq_ctx,
    input logic [PORTS-1:0][KEY_W-1:0] i_mreq_rank,
    input logic [PORTS-1:0][KEY_W-1:0] i_mreq_tag,
    input logic                        i_cmd_valid,
    input logic                        i_cmd_ctx,
    input logic [KEY_W-1:0]            i_cmd_rank,
    input logic [KEY_W-1:0]            i_cmd_tag,
    input logic [KEY_W-1:0]            i_cmd_mask,
    input logic                        i_cmd_mask_high,
    input logic                        i_cmd_any_src,
    input logic                        i_cmd_any_tag,
    input logic [SEQ_W-1:0]            i_seq,
    input logic                        i_evt_ready
);

  // a ghost mask keeps the tag bits in its low bits and one bit that stands
  // for every mask bit above them, so that a mask can be all ones or other
  // while it covers the whole harness tag
  typedef logic [KEY_W:0] mask_t;

  typedef struct packed {
    logic             ctx;
    logic [KEY_W-1:0] rank;
    logic [KEY_W-1:0] tag;
    logic             any_src;
    mask_t            mask;
    logic [7:0]       cookie;
  } post_t;

  typedef struct packed {
    logic               ctx;
    logic [KEY_W-1:0]   rank;
    logic [KEY_W-1:0]   tag;
    logic [STAMP_W-1:0] stamp;
  } header_t;

  typedef struct packed {
    logic                port;
    logic [TICKET_W-1:0] ticket;
    match_status_e       status;
    logic [HANDLE_W-1:0] handle;
    logic [7:0]          issued;
  } result_t;

  typedef enum logic [1:0] {
    OUTCOME_MATCH,
    OUTCOME_HANDOFF,
    OUTCOME_REJECTED
  } outcome_e;

  typedef struct packed {
    outcome_e           kind;
    logic               ctx;
    logic [7:0]         cookie;
    logic [STAMP_W-1:0] stamp;
  } event_t;

  logic                     first_r = 1'b1;
  logic                     rst_n;
  logic                     init_done;
  logic         [PORTS-1:0] mreq_valid;
  mreq_t        [PORTS-1:0] mreq;
  logic         [PORTS-1:0] mreq_ready;
  logic                     cmd_valid;
  logic                     cmd_ready;
  rcmd_t                    cmd;
  logic                     mres_valid;
  mres_t                    mres;
  logic                     evt_valid;
  logic                     evt_ready;
  evt_t                     evt;
  evt_ctx_t                 evt_body;
  evt_handoff_t             evt_handoff;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  assign rst_n = !first_r;

  match_dut u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_run       (1'b1),
      .o_init_done (init_done),
      .i_mreq_valid(mreq_valid),
      .i_mreq      (mreq),
      .o_mreq_ready(mreq_ready),
      .i_cmd_tvalid(cmd_valid),
      .o_cmd_tready(cmd_ready),
      .i_cmd_tdata (cmd),
      .o_mres_valid(mres_valid),
      .o_mres      (mres),
      .i_mdlv_valid('0),
      .i_mdlv      ('0),
      .o_evt_valid (evt_valid),
      .o_evt       (evt),
      .i_evt_ready (evt_ready)
  );

  // The walk proof narrows the stimulus so that it reaches an age walk
  // hand-off within its depth: messages on port 0 only, posts with ANY_SOURCE,
  // enables at sequence zero and events taken at once.
  logic             mreq_offer     [PORTS];
  logic             cmd_any_src_in;
  logic [SEQ_W-1:0] seq_in;

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      mreq_offer[p] = i_mreq_valid[p] && (!WALK_PROOF || p == 0);
    end
  end

  assign cmd_any_src_in = WALK_PROOF || i_cmd_any_src;
  assign seq_in = WALK_PROOF ? '0 : i_seq;
  assign evt_ready = WALK_PROOF || i_evt_ready;

  function automatic logic tag_fits(input logic [KEY_W-1:0] message_tag,
                                    input logic [KEY_W-1:0] post_tag, input mask_t mask);
    return ((message_tag ^ post_tag) & ~mask[KEY_W-1:0]) == '0;
  endfunction

  // ghost age lists, oldest first, and the outcomes still due
  post_t   [       POSTS-1:0]               post_r;
  logic    [             2:0]               post_count_r;
  header_t [     HEADERS-1:0]               header_r;
  logic    [             2:0]               header_count_r;
  logic    [    CONTEXTS-1:0]               active_r;
  logic    [    CONTEXTS-1:0]               handed_off_r;
  logic    [             1:0]               enabled_r;
  logic    [     STAMP_W-1:0]               stamp_r;
  logic    [             7:0]               cookie_r;
  logic    [       PORTS-1:0][TICKET_W-1:0] ticket_r;
  logic    [             7:0]               cycle_r;
  result_t [RESULT_DEPTH-1:0]               result_r;
  logic    [             2:0]               result_count_r;
  event_t  [ EVENT_DEPTH-1:0]               event_r;
  logic    [             4:0]               event_count_r;

  // offers held until taken
  logic    [       PORTS-1:0]               held_r;
  logic    [       PORTS-1:0]               held_ctx_r;
  logic    [       PORTS-1:0][   KEY_W-1:0] held_rank_r;
  logic    [       PORTS-1:0][   KEY_W-1:0] held_tag_r;
  logic                                     cmd_held_r;
  logic                                     cmd_ctx_r;
  logic    [       KEY_W-1:0]               cmd_rank_r;
  logic    [       KEY_W-1:0]               cmd_tag_r;
  logic    [       KEY_W-1:0]               cmd_mask_r;
  logic                                     cmd_mask_high_r;
  logic                                     cmd_any_src_r;
  logic                                     cmd_any_tag_r;
  logic    [       SEQ_W-1:0]               cmd_seq_r;
  logic    [       PORTS-1:0]               msg_ctx;
  logic    [       PORTS-1:0][   KEY_W-1:0] msg_rank;
  logic    [       PORTS-1:0][   KEY_W-1:0] msg_tag;
  logic                                     post_ctx;
  logic    [       KEY_W-1:0]               post_rank;
  logic    [       KEY_W-1:0]               post_tag;
  logic    [       KEY_W-1:0]               post_mask_field;
  logic                                     post_mask_high;
  logic                                     post_any_src;
  logic                                     post_any_tag;
  mask_t                                    post_mask;
  logic                                     post_walk;
  logic    [       SEQ_W-1:0]               enable_seq;

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      msg_ctx[p]  = held_r[p] ? held_ctx_r[p] : i_mreq_ctx[p];
      msg_rank[p] = held_r[p] ? held_rank_r[p] : i_mreq_rank[p];
      msg_tag[p]  = held_r[p] ? held_tag_r[p] : i_mreq_tag[p];
    end
    post_ctx = cmd_held_r ? cmd_ctx_r : i_cmd_ctx;
    post_rank = cmd_held_r ? cmd_rank_r : i_cmd_rank;
    post_tag = cmd_held_r ? cmd_tag_r : i_cmd_tag;
    post_mask_field = cmd_held_r ? cmd_mask_r : i_cmd_mask;
    post_mask_high = cmd_held_r ? cmd_mask_high_r : i_cmd_mask_high;
    post_any_src = cmd_held_r ? cmd_any_src_r : cmd_any_src_in;
    post_any_tag = cmd_held_r ? cmd_any_tag_r : i_cmd_any_tag;
    enable_seq = cmd_held_r ? cmd_seq_r : seq_in;
  end

  // effective mask and the age walk
  assign post_mask = post_any_tag ? '1 : {post_mask_high, post_mask_field};
  assign post_walk = post_any_src && post_mask != '0 && post_mask != '1;

  // oldest eligible entry for each offer; a walking post sees only the first
  // WALK_LIMIT headers of its context
  logic [PORTS-1:0]      msg_hit;
  logic [PORTS-1:0][1:0] msg_pos;
  logic                  post_hit;
  logic [      1:0]      post_pos;
  logic [      2:0]      post_ctx_headers;
  logic                  post_handoff;
  logic                  enabling;
  logic [PORTS-1:0]      msg_take;
  logic                  cmd_take;
  logic                  result_pop;
  logic                  event_pop;

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      msg_hit[p] = 1'b0;
      msg_pos[p] = '0;
      for (int i = 0; i < POSTS; i++) begin
        if (!msg_hit[p] && 3'(i) < post_count_r && post_r[i].ctx == msg_ctx[p]
            && (post_r[i].any_src || post_r[i].rank == msg_rank[p])
            && tag_fits(
                msg_tag[p], post_r[i].tag, post_r[i].mask
            )) begin
          msg_hit[p] = 1'b1;
          msg_pos[p] = 2'(i);
        end
      end
    end
    post_hit = 1'b0;
    post_pos = '0;
    post_ctx_headers = '0;
    for (int i = 0; i < HEADERS; i++) begin
      if (3'(i) < header_count_r && header_r[i].ctx == post_ctx) begin
        if (!post_hit && (post_any_src || header_r[i].rank == post_rank) && tag_fits(
                header_r[i].tag, post_tag, post_mask
            ) && (!post_walk || post_ctx_headers < 3'(WALK_LIMIT))) begin
          post_hit = 1'b1;
          post_pos = 2'(i);
        end
        post_ctx_headers = post_ctx_headers + 1'b1;
      end
    end
    post_handoff = post_walk && !post_hit && post_ctx_headers > 3'(WALK_LIMIT);
  end

  // context 0 and then context 1 are enabled before any post, and messages
  // may come from the start. An offer stays until taken, and a new one is made
  // only while its store has room for it and every offer held, so that no
  // store fills and no chain passes the chain limit.
  assign enabling = enabled_r != 2'd2;

  always_comb begin
    logic [2:0] room;
    room = 3'(HEADERS) - header_count_r;
    for (int p = 0; p < PORTS; p++) begin
      if (held_r[p]) begin
        room = room - 1'b1;
      end
    end
    for (int p = 0; p < PORTS; p++) begin
      mreq_valid[p] = held_r[p];
      if (!held_r[p] && mreq_offer[p] && rst_n && room != '0) begin
        mreq_valid[p] = 1'b1;
        room = room - 1'b1;
      end
      mreq[p] = '0;
      mreq[p].ctx = CTX_W'(msg_ctx[p]);
      mreq[p].rank = RANK_W'(msg_rank[p]);
      mreq[p].tag = TAG_W'(msg_tag[p]);
      mreq[p].port = PORT_W'(p);
      mreq[p].ticket = ticket_r[p];
    end
    cmd_valid = cmd_held_r || (i_cmd_valid && rst_n && (enabling || post_count_r != 3'(POSTS)));
    cmd = '0;
    if (enabling) begin
      cmd.op = RCMD_CTX_ENABLE;
      cmd.ctx = CTX_W'(enabled_r[0]);
      cmd.cookie = enable_seq;
    end else begin
      cmd.op = RCMD_POST;
      cmd.ctx = CTX_W'(post_ctx);
      cmd.rank = RANK_W'(post_rank);
      cmd.tag = TAG_W'(post_tag);
      cmd.mask = {{(TAG_W - KEY_W) {post_mask_high}}, post_mask_field};
      cmd.any_src = post_any_src;
      cmd.any_tag = post_any_tag;
      cmd.cookie = POST_COOKIE_W'(cookie_r);
    end
  end

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      msg_take[p] = mreq_valid[p] && mreq_ready[p];
    end
  end

  assign cmd_take   = cmd_valid && cmd_ready;
  assign result_pop = mres_valid && result_count_r != '0;
  assign event_pop  = evt_valid && evt_ready && event_count_r != '0;

  // the engine takes effect in handshake order, so the ghost moves at the
  // handshake and the outcome it predicts is queued until the engine reports it
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      post_count_r   <= '0;
      header_count_r <= '0;
      active_r       <= '0;
      handed_off_r   <= '0;
      enabled_r      <= '0;
      stamp_r        <= '0;
      cookie_r       <= '0;
      ticket_r       <= '0;
      cycle_r        <= '0;
      result_count_r <= '0;
      event_count_r  <= '0;
      held_r         <= '0;
      cmd_held_r     <= 1'b0;
    end else begin
      post_t   [       POSTS-1:0] posts;
      header_t [     HEADERS-1:0] headers;
      logic    [             2:0] post_count;
      logic    [             2:0] header_count;
      result_t [RESULT_DEPTH-1:0] results;
      logic    [             2:0] result_count;
      event_t  [ EVENT_DEPTH-1:0] events;
      logic    [             4:0] event_count;
      result_t                    result;

      posts = post_r;
      headers = header_r;
      post_count = post_count_r;
      header_count = header_count_r;
      results = result_r;
      result_count = result_count_r;
      events = event_r;
      event_count = event_count_r;

      if (result_pop) begin
        results = results >> $bits(result_t);
        result_count = result_count - 1'b1;
      end
      if (event_pop) begin
        events = events >> $bits(event_t);
        event_count = event_count - 1'b1;
      end

      // messages
      for (int p = 0; p < PORTS; p++) begin
        if (msg_take[p]) begin
          result = '0;
          result.port = 1'(p);
          result.ticket = ticket_r[p];
          result.issued = cycle_r;
          if (!active_r[msg_ctx[p]]) begin
            result.status = MST_NOT_MATCHED;
          end else if (handed_off_r[msg_ctx[p]]) begin
            result.status = MST_HANDED_OFF;
          end else if (msg_hit[p]) begin
            result.status = MST_MATCHED;
            result.handle = HANDLE_W'(posts[msg_pos[p]].cookie);
            for (int i = 0; i < POSTS - 1; i++) begin
              if (i >= 32'(msg_pos[p])) begin
                posts[i] = posts[i+1];
              end
            end
            post_count = post_count - 1'b1;
          end else begin
            result.status = MST_UNEXPECTED;
            result.handle = HANDLE_W'(stamp_r);
            headers[header_count[1:0]] = '{
                ctx: msg_ctx[p],
                rank: msg_rank[p],
                tag: msg_tag[p],
                stamp: stamp_r
            };
            header_count = header_count + 1'b1;
            stamp_r <= stamp_r + 1'b1;
          end
          if (result_count != 3'(RESULT_DEPTH)) begin
            results[result_count[1:0]] = result;
            result_count = result_count + 1'b1;
          end
          ticket_r[p] <= ticket_r[p] + 1'b1;
        end
      end

      // commands
      if (cmd_take && enabling) begin
        active_r[enabled_r[0]] <= 1'b1;
        enabled_r <= enabled_r + 1'b1;
      end else if (cmd_take) begin
        if (handed_off_r[post_ctx] || post_handoff) begin
          if (post_handoff && event_count != 5'(EVENT_DEPTH)) begin
            events[event_count[3:0]] = '{
                kind: OUTCOME_HANDOFF,
                ctx: post_ctx,
                cookie: '0,
                stamp: '0
            };
            event_count = event_count + 1'b1;
          end
          if (event_count != 5'(EVENT_DEPTH)) begin
            events[event_count[3:0]] = '{
                kind: OUTCOME_REJECTED,
                ctx: post_ctx,
                cookie: cookie_r,
                stamp: '0
            };
            event_count = event_count + 1'b1;
          end
          handed_off_r[post_ctx] <= 1'b1;
        end else if (post_hit) begin
          if (event_count != 5'(EVENT_DEPTH)) begin
            events[event_count[3:0]] = '{
                kind: OUTCOME_MATCH,
                ctx: post_ctx,
                cookie: cookie_r,
                stamp: headers[post_pos].stamp
            };
            event_count = event_count + 1'b1;
          end
          for (int i = 0; i < HEADERS - 1; i++) begin
            if (i >= 32'(post_pos)) begin
              headers[i] = headers[i+1];
            end
          end
          header_count = header_count - 1'b1;
        end else begin
          posts[post_count[1:0]] = '{
              ctx: post_ctx,
              rank: post_rank,
              tag: post_tag,
              any_src: post_any_src,
              mask: post_mask,
              cookie: cookie_r
          };
          post_count = post_count + 1'b1;
        end
        cookie_r <= cookie_r + 1'b1;
      end

      post_r <= posts;
      header_r <= headers;
      post_count_r <= post_count;
      header_count_r <= header_count;
      result_r <= results;
      result_count_r <= result_count;
      event_r <= events;
      event_count_r <= event_count;
      cycle_r <= cycle_r + 1'b1;

      for (int p = 0; p < PORTS; p++) begin
        held_r[p] <= mreq_valid[p] && !mreq_ready[p];
        held_ctx_r[p] <= msg_ctx[p];
        held_rank_r[p] <= msg_rank[p];
        held_tag_r[p] <= msg_tag[p];
      end
      cmd_held_r <= cmd_valid && !cmd_ready;
      cmd_ctx_r <= post_ctx;
      cmd_rank_r <= post_rank;
      cmd_tag_r <= post_tag;
      cmd_mask_r <= post_mask_field;
      cmd_mask_high_r <= post_mask_high;
      cmd_any_src_r <= post_any_src;
      cmd_any_tag_r <= post_any_tag;
      cmd_seq_r <= enable_seq;
    end
  end

  assign evt_body = evt_ctx_t'(evt.body);
  assign evt_handoff = evt_handoff_t'(evt.body);

  always_ff @(posedge i_clk) begin
    if (rst_n) begin
      // one operation per decision
      assert ($countones({msg_take, cmd_take}) <= 1);

      // a message gets one result, in handshake order, from the oldest
      // eligible post of its context under the post's mask or as an
      // unexpected entry with the next stamp
      if (mres_valid) begin
        assert (result_count_r != '0);
        assert (mres.port == PORT_W'(result_r[0].port) && mres.ticket == result_r[0].ticket
            && mres.status == result_r[0].status);
        if (result_r[0].status == MST_MATCHED || result_r[0].status == MST_UNEXPECTED) begin
          assert (mres.handle == result_r[0].handle);
        end
      end

      // a post that finds a header takes the oldest eligible one, a walk
      // that finds none within the limit of a longer age list hands the
      // context off, and the engine raises no other event
      if (evt_valid) begin
        assert (event_count_r != '0);
        if (event_r[0].kind == OUTCOME_MATCH) begin
          assert (evt.kind == EVT_MATCH && evt_body.ctx == CTX_W'(event_r[0].ctx)
              && evt_body.cookie == POST_COOKIE_W'(event_r[0].cookie)
              && evt_body.stamp == HANDLE_W'(event_r[0].stamp) && evt_body.rsvd == '0);
        end else if (event_r[0].kind == OUTCOME_HANDOFF) begin
          assert (evt.kind == EVT_HANDOFF && evt_handoff.reason == HOFF_AGE
              && evt_handoff.ctx == CTX_W'(event_r[0].ctx));
        end else begin
          assert (evt.kind == EVT_POST_REJECTED && evt_body.ctx == CTX_W'(event_r[0].ctx)
              && evt_body.cookie == POST_COOKIE_W'(event_r[0].cookie));
        end
      end

      // results are due within the chain-of-16 latency
      if (result_count_r != '0) begin
        assert (8'(cycle_r - result_r[0].issued) <= 8'(RESULT_LIMIT));
      end

      // the ghost queues never overflow
      if (msg_take != '0) begin
        assert (result_count_r != 3'(RESULT_DEPTH));
      end
      if (cmd_take && !enabling) begin
        assert (event_count_r <= 5'(EVENT_DEPTH - 2));
      end

      // nothing is taken before the init sweep ends
      if (!init_done) begin
        assert (msg_take == '0 && !cmd_take);
      end
    end
  end

  // reach of the walk cases, run by match_cover.sby
  always_ff @(posedge i_clk) begin
    if (rst_n) begin
      cover (evt_valid && event_r[0].kind == OUTCOME_HANDOFF);
      cover (evt_valid && event_r[0].kind == OUTCOME_REJECTED && event_count_r == 5'd1);
      cover (cmd_take && !enabling && post_walk && post_hit && post_ctx_headers > 3'(WALK_LIMIT));
      cover (cmd_take && !enabling && post_walk && !post_hit && post_ctx_headers == 3'(WALK_LIMIT));
      cover (msg_take[0] && msg_hit[0] && post_r[msg_pos[0]].mask != '0
          && post_r[msg_pos[0]].mask != '1 && post_r[msg_pos[0]].tag != msg_tag[0]);
    end
  end

endmodule
