module brg_match_sva
  import brg_pkg::*;
#(
    parameter int NUM_PORTS = brg_pkg::NUM_PORTS,
    parameter int NUM_CTX = brg_pkg::NUM_CTX,
    parameter int AGE_WALK_LIMIT = brg_pkg::AGE_WALK_LIMIT,
    parameter int RESULT_LIMIT = 29
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  o_init_done,
    input logic  [NUM_PORTS-1:0] i_mreq_valid,
    input mreq_t [NUM_PORTS-1:0] i_mreq,
    input logic  [NUM_PORTS-1:0] o_mreq_ready,
    input logic                  i_cmd_tvalid,
    input logic                  o_cmd_tready,
    input logic  [   RCMD_W-1:0] i_cmd_tdata,
    input logic                  o_mres_valid,
    input mres_t                 o_mres,
    input logic                  o_evt_valid,
    input evt_t                  o_evt,
    input logic                  i_evt_ready
);

  typedef enum logic [1:0] {
    WANT_APPEND,
    WANT_MATCH,
    WANT_REJECT,
    WANT_HANDOFF
  } want_e;

  typedef struct {
    logic [POST_COOKIE_W-1:0] cookie;
    logic [RANK_W-1:0]        rank;
    logic [TAG_W-1:0]         tag;
    logic                     any_src;
    logic [TAG_W-1:0]         mask;
  } post_t;

  typedef struct {
    logic [RANK_W-1:0] rank;
    logic [TAG_W-1:0]  tag;
    int unsigned       id;
  } header_t;

  typedef struct {
    logic [CTX_W-1:0]    ctx;
    logic [PORT_W-1:0]   port;
    logic [TICKET_W-1:0] ticket;
    logic                checked;
    match_status_e       status;
    logic [HANDLE_W-1:0] handle;
    int unsigned         id;
    longint unsigned     issued;
  } result_t;

  typedef struct {
    logic [CTX_W-1:0]         ctx;
    logic [POST_COOKIE_W-1:0] cookie;
    logic                     checked;
    want_e                    want;
    int unsigned              id;
  } post_op_t;

  // the ghost follows each context from reset until an operation it does not
  // model (cancel, disable, resume) or a hand-off. The outcomes of operations
  // issued before a cancel, disable or resume are still checked, and so are
  // those before an age walk hand-off, which the ghost predicts. Other
  // hand-offs are seen only once reported, and no outcome of the context is
  // checked after that.
  post_t                           post_q        [NUM_CTX]      [$];
  header_t                         header_q      [NUM_CTX]      [$];
  logic                            tracked_r     [NUM_CTX];
  logic                            active_r      [NUM_CTX];
  logic                            lost_r        [NUM_CTX];
  logic                            age_cut_r     [NUM_CTX];
  result_t                         result_q      [      $];
  post_op_t                        post_op_q     [      $];
  logic            [ HANDLE_W-1:0] stamp_of      [int unsigned];
  logic            [ HANDLE_W-1:0] unexp_count_r;
  int unsigned                     next_id_r;
  longint unsigned                 cycle_r;

  rcmd_t                           cmd;
  evt_ctx_t                        evt_body;
  evt_handoff_t                    evt_handoff;
  logic            [NUM_PORTS-1:0] msg_take;
  logic                            cmd_take;
  logic                            decisions_ok;
  logic                            result_known;
  logic                            result_ok;
  logic                            event_pop;
  logic                            event_post;
  logic                            event_found;
  logic                            event_ok;
  logic                            skipped_ok;
  logic                            event_age;
  logic                            age_found;
  logic                            age_ok;
  logic                            result_late;

  assign cmd = rcmd_t'(i_cmd_tdata);
  assign evt_body = evt_ctx_t'(o_evt.body);
  assign evt_handoff = evt_handoff_t'(o_evt.body);
  assign cmd_take = i_cmd_tvalid && o_cmd_tready && cmd.op != RCMD_RESUME_FLOW;
  assign msg_take = i_mreq_valid & o_mreq_ready;
  assign decisions_ok = $countones({msg_take, cmd_take}) <= 1;
  assign event_pop = o_evt_valid && i_evt_ready;
  assign event_post = event_pop && (o_evt.kind == EVT_MATCH || o_evt.kind == EVT_POST_REJECTED);
  assign event_age = event_pop && o_evt.kind == EVT_HANDOFF && evt_handoff.reason == HOFF_AGE;

  function automatic logic in_range(input logic [CTX_W-1:0] ctx);
    return 32'(ctx) < NUM_CTX;
  endfunction

  function automatic logic tag_fits(input logic [TAG_W-1:0] message_tag,
                                    input logic [TAG_W-1:0] post_tag, input logic [TAG_W-1:0] mask);
    return ((message_tag ^ post_tag) & ~mask) == '0;
  endfunction

  // results, in handshake order
  always_comb begin
    result_known = result_q.size() != 0;
    result_ok = 1'b1;
    result_late = 1'b0;
    if (result_known) begin
      result_late = cycle_r - result_q[0].issued > longint'(RESULT_LIMIT);
      result_ok   = o_mres.port == result_q[0].port && o_mres.ticket == result_q[0].ticket;
      if (o_mres.status == MST_UNEXPECTED) begin
        result_ok = result_ok && o_mres.handle == unexp_count_r;
      end
      if (result_q[0].checked && !lost_r[int'(result_q[0].ctx)]
          && (o_mres.status == MST_MATCHED || o_mres.status == MST_UNEXPECTED))
      begin
        result_ok = result_ok && o_mres.status == result_q[0].status;
        if (o_mres.status == MST_MATCHED) begin
          result_ok = result_ok && o_mres.handle == result_q[0].handle;
        end
      end
    end
  end

  // a post event belongs to the first post of its context and cookie still
  // waiting, and the posts passed over appended
  always_comb begin
    event_found = 1'b0;
    event_ok = 1'b1;
    skipped_ok = 1'b1;
    if (event_post) begin
      foreach (post_op_q[i]) begin
        if (!event_found && post_op_q[i].ctx == evt_body.ctx
            && post_op_q[i].cookie == evt_body.cookie) begin
          event_found = 1'b1;
          if (post_op_q[i].checked && !lost_r[int'(evt_body.ctx)] && o_evt.kind == EVT_MATCH) begin
            event_ok = post_op_q[i].want == WANT_MATCH && stamp_of.exists(post_op_q[i].id) &&
                evt_body.stamp == stamp_of[post_op_q[i].id];
          end
          if (post_op_q[i].checked && !lost_r[int'(evt_body.ctx)]
              && o_evt.kind == EVT_POST_REJECTED) begin
            event_ok = post_op_q[i].want == WANT_REJECT
                || (post_op_q[i].want == WANT_HANDOFF && age_cut_r[int'(evt_body.ctx)]);
          end
        end else if (!event_found && post_op_q[i].checked && !lost_r[int'(post_op_q[i].ctx)]
            && post_op_q[i].want != WANT_APPEND) begin
          skipped_ok = 1'b0;
        end
      end
    end
  end

  // an age walk hand-off belongs to the first post of its context still
  // waiting for an event, which the ghost saw walk to the limit in vain
  always_comb begin
    age_found = 1'b0;
    age_ok = 1'b1;
    if (event_age && in_range(evt_handoff.ctx) && !lost_r[int'(evt_handoff.ctx)]) begin
      foreach (post_op_q[i]) begin
        if (!age_found && post_op_q[i].ctx == evt_handoff.ctx
            && (post_op_q[i].want != WANT_APPEND || !post_op_q[i].checked)) begin
          age_found = 1'b1;
          age_ok = !post_op_q[i].checked || post_op_q[i].want == WANT_HANDOFF;
        end
      end
      age_ok = age_ok && age_found;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        post_q[c].delete();
        header_q[c].delete();
        tracked_r[c] <= 1'b1;
        active_r[c] <= 1'b0;
        lost_r[c] <= 1'b0;
        age_cut_r[c] <= 1'b0;
      end
      result_q.delete();
      post_op_q.delete();
      stamp_of.delete();
      unexp_count_r <= '0;
      next_id_r <= 0;
      cycle_r <= 0;
    end else begin
      cycle_r <= cycle_r + 1;

      // outcomes reported
      if (o_mres_valid && result_known) begin
        if (o_mres.status == MST_UNEXPECTED) begin
          stamp_of[result_q[0].id] = o_mres.handle;
          unexp_count_r <= unexp_count_r + 1'b1;
        end
        result_q.pop_front();
      end
      if (event_post && event_found) begin
        while (post_op_q[0].ctx != evt_body.ctx || post_op_q[0].cookie != evt_body.cookie) begin
          void'(post_op_q.pop_front());
        end
        void'(post_op_q.pop_front());
      end
      if (event_age && age_found && age_ok) begin
        age_cut_r[int'(evt_handoff.ctx)] <= 1'b1;
      end else if (event_pop && o_evt.kind == EVT_HANDOFF && in_range(evt_handoff.ctx)) begin
        tracked_r[int'(evt_handoff.ctx)] <= 1'b0;
        lost_r[int'(evt_handoff.ctx)] <= 1'b1;
      end
      if (o_mres_valid && result_known && o_mres.status == MST_HANDED_OFF && in_range(
              result_q[0].ctx
          )) begin
        tracked_r[int'(result_q[0].ctx)] <= 1'b0;
        lost_r[int'(result_q[0].ctx)] <= 1'b1;
      end

      // a message takes the oldest eligible post of its context, or appends
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (msg_take[p]) begin
          result_t r;
          int ctx;
          ctx = int'(i_mreq[p].ctx);
          r.ctx = i_mreq[p].ctx;
          r.port = i_mreq[p].port;
          r.ticket = i_mreq[p].ticket;
          r.checked = in_range(i_mreq[p].ctx) && tracked_r[ctx];
          r.status = MST_NOT_MATCHED;
          r.handle = '0;
          r.id = next_id_r;
          r.issued = cycle_r;
          next_id_r <= next_id_r + 1;
          if (r.checked && active_r[ctx]) begin
            int pick;
            pick = -1;
            foreach (post_q[ctx][i]) begin
              if (pick < 0 && (post_q[ctx][i].any_src || post_q[ctx][i].rank == i_mreq[p].rank)
                  && tag_fits(
                      i_mreq[p].tag, post_q[ctx][i].tag, post_q[ctx][i].mask
                  )) begin
                pick = i;
              end
            end
            if (pick >= 0) begin
              r.status = MST_MATCHED;
              r.handle = post_q[ctx][pick].cookie;
              post_q[ctx].delete(pick);
            end else begin
              header_t h;
              h.rank = i_mreq[p].rank;
              h.tag = i_mreq[p].tag;
              h.id = r.id;
              r.status = MST_UNEXPECTED;
              header_q[ctx].push_back(h);
            end
          end
          result_q.push_back(r);
        end
      end

      // a post takes the oldest eligible header of its context, or appends. A
      // post with ANY_SOURCE and a mask neither zero nor all ones reads at
      // most AGE_WALK_LIMIT headers, and hands off when the list is longer.
      if (cmd_take) begin
        int ctx;
        ctx = int'(cmd.ctx);
        if (cmd.op == RCMD_POST) begin
          post_op_t op;
          logic [TAG_W-1:0] mask;
          logic walk;
          mask = cmd.any_tag ? '1 : cmd.mask;
          walk = cmd.any_src && mask != '0 && mask != '1;
          op.ctx = cmd.ctx;
          op.cookie = cmd.cookie;
          op.checked = in_range(cmd.ctx) && tracked_r[ctx];
          op.want = op.checked && active_r[ctx] ? WANT_APPEND : WANT_REJECT;
          op.id = 0;
          if (op.checked && active_r[ctx]) begin
            int pick;
            pick = -1;
            foreach (header_q[ctx][i]) begin
              if (pick < 0 && (cmd.any_src || header_q[ctx][i].rank == cmd.rank) && tag_fits(
                      header_q[ctx][i].tag, cmd.tag, mask
                  ) && (!walk || i < AGE_WALK_LIMIT)) begin
                pick = i;
              end
            end
            if (pick >= 0) begin
              op.want = WANT_MATCH;
              op.id   = header_q[ctx][pick].id;
              header_q[ctx].delete(pick);
            end else if (walk && header_q[ctx].size() > AGE_WALK_LIMIT) begin
              op.want = WANT_HANDOFF;
              tracked_r[ctx] <= 1'b0;
            end else begin
              post_t e;
              e.cookie = cmd.cookie;
              e.rank = cmd.rank;
              e.tag = cmd.tag;
              e.any_src = cmd.any_src;
              e.mask = mask;
              post_q[ctx].push_back(e);
            end
          end
          post_op_q.push_back(op);
        end else if (in_range(cmd.ctx) && cmd.op == RCMD_CTX_ENABLE) begin
          active_r[ctx] <= 1'b1;
        end else if (in_range(cmd.ctx)) begin
          tracked_r[ctx] <= 1'b0;
        end
      end
    end
  end

  a_one_decision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) decisions_ok);
  a_no_early_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_init_done |-> msg_take == '0 && !cmd_take);
  a_result_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mres_valid |-> result_known && result_ok);
  a_result_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !result_late);
  a_post_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      event_post |-> event_found && event_ok && skipped_ok);
  a_age_handoff :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) event_age |-> age_ok);

endmodule

bind brg_match brg_match_sva #(
    .NUM_PORTS     (NUM_PORTS),
    .NUM_CTX       (NUM_CTX),
    .AGE_WALK_LIMIT(AGE_WALK_LIMIT)
) u_brg_match_sva (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .o_init_done (o_init_done),
    .i_mreq_valid(i_mreq_valid),
    .i_mreq      (i_mreq),
    .o_mreq_ready(o_mreq_ready),
    .i_cmd_tvalid(i_cmd_tvalid),
    .o_cmd_tready(o_cmd_tready),
    .i_cmd_tdata (i_cmd_tdata),
    .o_mres_valid(o_mres_valid),
    .o_mres      (o_mres),
    .o_evt_valid (o_evt_valid),
    .o_evt       (o_evt),
    .i_evt_ready (i_evt_ready)
);
