module brg_mctl_decide
  import brg_pkg::*;
  import brg_match_pkg::*;
#(
    parameter  int NUM_CTX        = brg_pkg::NUM_CTX,
    parameter  int POSTED_ENTRIES = brg_pkg::POSTED_ENTRIES,
    parameter  int UNEXP_ENTRIES  = brg_pkg::UNEXP_ENTRIES,
    parameter  int MATCH_BINS     = brg_pkg::MATCH_BINS,
    parameter  int CHAIN_LIMIT    = brg_pkg::CHAIN_LIMIT,
    localparam int BANK_ENTRIES   = POSTED_ENTRIES / NUM_INDEX,
    localparam int PPTR_W         = 2 + ((BANK_ENTRIES > 1) ? $clog2(BANK_ENTRIES) : 1),
    localparam int UPTR_W         = (UNEXP_ENTRIES > 1) ? $clog2(UNEXP_ENTRIES) : 1,
    localparam int BIN_IDX_W      = (MATCH_BINS > 1) ? $clog2(MATCH_BINS) : 1,
    localparam int CTX_IDX_W      = (NUM_CTX > 1) ? $clog2(NUM_CTX) : 1,
    localparam int LEN_W          = $clog2(CHAIN_LIMIT + 1),
    localparam int ULEN_W         = $clog2(UNEXP_ENTRIES + 1),
    localparam int UBIN_W         = 2 * UPTR_W + ULEN_W
) (
    input  logic                                            i_clk,
    input  logic                                            i_rst_n,
    // frame slots
    input  logic                                            i_at_bins,
    input  logic                                            i_at_walk,
    input  logic                                            i_at_late,
    input  logic                                            i_at_write,
    // operations in flight and the chain lengths read by stage 2
    // stage 1 is checked on its unexpected bins only, stage 2 not on its locks
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                            i_s1_valid,
    input  issue_t                                          i_s1,
    input  logic                                            i_s2_valid,
    input  issue_t                                          i_s2,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [ NUM_INDEX-1:0][        LEN_W-1:0] i_s2_post_len,
    input  logic        [NUM_HASHED-1:0][       ULEN_W-1:0] i_s2_unexp_len,
    // posted candidates
    input  logic        [ NUM_INDEX-1:0]                    i_post_cand_found,
    input  logic        [ NUM_INDEX-1:0][       PPTR_W-1:0] i_post_cand_ptr,
    input  logic        [ NUM_INDEX-1:0][       PPTR_W-1:0] i_post_cand_prev,
    input  logic        [ NUM_INDEX-1:0][       PPTR_W-1:0] i_post_cand_next,
    input  logic        [ NUM_INDEX-1:0]                    i_post_cand_head,
    input  logic        [ NUM_INDEX-1:0]                    i_post_cand_tail,
    input  logic        [ NUM_INDEX-1:0][        SEQ_W-1:0] i_post_cand_seq,
    input  logic        [ NUM_INDEX-1:0][POST_COOKIE_W-1:0] i_post_cand_cookie,
    input  logic        [ NUM_INDEX-1:0]                    i_post_place_valid,
    // unexpected candidate and the late bin read of its lists
    input  logic                                            i_unexp_cand_found,
    input  logic                                            i_unexp_walk_over,
    input  logic        [    UPTR_W-1:0]                    i_unexp_cand_ptr,
    input  logic        [     CTX_W-1:0]                    i_unexp_cand_ctx,
    input  logic        [    RANK_W-1:0]                    i_unexp_cand_rank,
    input  logic        [     TAG_W-1:0]                    i_unexp_cand_tag,
    input  logic        [  HANDLE_W-1:0]                    i_unexp_cand_stamp,
    input  logic        [  NUM_LIST-1:0][       UPTR_W-1:0] i_unexp_cand_prev,
    input  logic        [  NUM_LIST-1:0][       UPTR_W-1:0] i_unexp_cand_next,
    input  logic                                            i_unexp_alloc_valid,
    input  logic        [  NUM_LIST-1:0][       UPTR_W-1:0] i_unexp_bin_head,
    input  logic        [  NUM_LIST-1:0][       UPTR_W-1:0] i_unexp_bin_tail,
    input  logic        [  NUM_LIST-1:0][       ULEN_W-1:0] i_unexp_bin_len,
    // stage 1 operation dropped by a late lock
    output logic                                            o_abort,
    // outcome, held until the write slot
    output logic                                            o_post_unlink,
    output logic                                            o_post_append,
    output logic                                            o_unexp_append,
    output logic                                            o_unexp_unlink,
    output logic                                            o_enable,
    output logic        [           1:0]                    o_win_idx,
    output logic        [    PPTR_W-1:0]                    o_win_ptr,
    output logic        [    PPTR_W-1:0]                    o_win_prev,
    output logic        [    PPTR_W-1:0]                    o_win_next,
    output logic                                            o_win_head,
    output logic                                            o_win_tail,
    output logic        [    UPTR_W-1:0]                    o_x_ptr,
    output logic        [  NUM_LIST-1:0][       UPTR_W-1:0] o_x_prev,
    output logic        [  NUM_LIST-1:0][       UPTR_W-1:0] o_x_next,
    output logic        [NUM_HASHED-1:0][    BIN_IDX_W-1:0] o_x_row,
    output logic        [ CTX_IDX_W-1:0]                    o_x_ctx,
    output logic        [  NUM_LIST-1:0][       UBIN_W-1:0] o_x_bin,
    output logic        [  HANDLE_W-1:0]                    o_stamp,
    // purge ends from the context table, and the event queue
    input  logic                                            i_done_valid,
    input  logic        [ CTX_IDX_W-1:0]                    i_done_ctx,
    input  purge_kind_e                                     i_done_kind,
    output logic                                            o_evt_valid,
    output evt_t                                            o_evt,
    input  logic                                            i_evt_ready,
    output logic                                            o_evt_room,
    // result and context state
    output logic                                            o_mres_valid,
    output mres_t                                           o_mres,
    output logic                                            o_mres_count,
    output logic                                            o_state_wr,
    output ctx_state_e                                      o_state_wr_state,
    output purge_kind_e                                     o_state_wr_kind,
    // per-context counters
    output logic                                            o_ctx_cnt_valid,
    output ctx_cnt_t                                        o_ctx_cnt
);

  // oldest pick or unexpected candidate
  logic [NUM_INDEX-1:0] pick_found;
  logic [NUM_INDEX-1:0] pick_win;
  logic [NUM_INDEX-1:0][NUM_INDEX-1:0] pick_older;
  logic pick_any;
  logic [1:0] pick_idx;
  logic [NUM_HASHED-1:0][BIN_IDX_W-1:0] late_bin;
  logic unexp_hit;
  logic s2_decide;

  assign s2_decide = i_at_bins && i_s2_valid;
  assign pick_found = (i_s2.probe && ((i_s2.op.kind == OP_MSG) || (i_s2.op.kind == OP_CANCEL))) ?
      i_post_cand_found : '0;

  always_comb begin
    for (int i = 0; i < NUM_INDEX; i++) begin
      for (int j = 0; j < NUM_INDEX; j++) begin
        pick_older[i][j] = seq_older(i_post_cand_seq[i], i_post_cand_seq[j]);
      end
    end
    pick_idx = '0;
    for (int i = 0; i < NUM_INDEX; i++) begin
      pick_win[i] = pick_found[i];
      for (int j = 0; j < NUM_INDEX; j++) begin
        if ((j != i) && pick_found[j] && !pick_older[i][j]) begin
          pick_win[i] = 1'b0;
        end
      end
      if (pick_win[i]) begin
        pick_idx = 2'(i);
      end
    end
  end

  assign pick_any = |pick_found;
  assign unexp_hit = i_s2.probe && (i_s2.op.kind == OP_POST) && i_unexp_cand_found;

  assign late_bin[IDX_EXACT] = BIN_IDX_W'(bin_exact(
      i_unexp_cand_ctx, i_unexp_cand_rank, i_unexp_cand_tag
  ));
  assign late_bin[IDX_CTX_TAG] = BIN_IDX_W'(bin_ctx_tag(i_unexp_cand_ctx, i_unexp_cand_tag));
  assign late_bin[IDX_CTX_RANK] = BIN_IDX_W'(bin_ctx_rank(i_unexp_cand_ctx, i_unexp_cand_rank));

  // late locks of a post that found a header
  // The younger operation in stage 1 has only read so far. If it holds one of
  // the header's bins it drops out and is issued again after this unlink.
  always_comb begin
    o_abort = 1'b0;
    if (s2_decide && unexp_hit && i_s1_valid) begin
      for (int l = 0; l < NUM_HASHED; l++) begin
        if (i_s1.ulock[l] && (BIN_IDX_W'(i_s1.bin[l]) == late_bin[l])) begin
          o_abort = 1'b1;
        end
      end
    end
  end

  // outcome
  logic do_post_unlink;
  logic do_post_append;
  logic do_unexp_append;
  logic do_unexp_unlink;
  logic do_enable;
  logic evt0_valid;
  evt_t evt0;
  logic evt1_valid;
  evt_t evt1;
  logic mres_valid;
  mres_t mres;
  logic state_wr;
  ctx_state_e state_wr_state_nxt;
  purge_kind_e state_wr_kind_nxt;
  logic unexp_chain_full;
  logic [NUM_CTX_CNT-1:0] cnt_inc;
  logic [HANDLE_W-1:0] stamp_r;

  always_comb begin
    unexp_chain_full = 1'b0;
    for (int l = 0; l < NUM_HASHED; l++) begin
      if (32'(i_s2_unexp_len[l]) >= CHAIN_LIMIT) begin
        unexp_chain_full = 1'b1;
      end
    end
  end

  always_comb begin
    do_post_unlink     = 1'b0;
    do_post_append     = 1'b0;
    do_unexp_append    = 1'b0;
    do_unexp_unlink    = 1'b0;
    do_enable          = 1'b0;
    evt0_valid         = 1'b0;
    evt0               = '0;
    evt1_valid         = 1'b0;
    evt1               = '0;
    mres_valid         = 1'b0;
    mres               = '0;
    mres.port          = i_s2.op.port;
    mres.ticket        = i_s2.op.ticket;
    state_wr           = 1'b0;
    state_wr_state_nxt = CTX_PURGING;
    state_wr_kind_nxt  = PURGE_HANDOFF;
    cnt_inc            = '0;
    unique case (i_s2.op.kind)
      OP_MSG: begin
        mres_valid = 1'b1;
        cnt_inc[CNT_MSG] = 1'b1;
        if (!i_s2.probe) begin
          if (!i_s2.in_range || (i_s2.state == CTX_DISABLED) ||
              ((i_s2.state == CTX_PURGING) && (i_s2.purge == PURGE_DISABLE))) begin
            mres.status = MST_NOT_MATCHED;
          end else begin
            mres.status = MST_HANDED_OFF;
          end
        end else if (pick_any) begin
          do_post_unlink = 1'b1;
          mres.status = MST_MATCHED;
          mres.handle = i_post_cand_cookie[pick_idx];
          cnt_inc[CNT_MSG_MATCH] = 1'b1;
        end else if (unexp_chain_full || !i_unexp_alloc_valid) begin
          mres.status = MST_HANDED_OFF;
          state_wr = 1'b1;
          evt0_valid = 1'b1;
          evt0 = handoff_event(i_s2.op.ctx, unexp_chain_full ? HOFF_CHAIN : HOFF_UNEXP);
          cnt_inc[CNT_HANDOFF] = 1'b1;
        end else begin
          do_unexp_append = 1'b1;
          mres.status = MST_UNEXPECTED;
          mres.handle = stamp_r;
          cnt_inc[CNT_UNEXP] = 1'b1;
        end
      end
      OP_POST: begin
        cnt_inc[CNT_POST] = 1'b1;
        if (!i_s2.probe) begin
          evt0_valid = 1'b1;
          evt0 = ctx_event(EVT_POST_REJECTED, i_s2.op.ctx, i_s2.op.cookie, '0);
          cnt_inc[CNT_REJECT] = 1'b1;
        end else if (unexp_hit) begin
          do_unexp_unlink = 1'b1;
          evt0_valid = 1'b1;
          evt0 = ctx_event(EVT_MATCH, i_s2.op.ctx, i_s2.op.cookie, i_unexp_cand_stamp);
          cnt_inc[CNT_POST_MATCH] = 1'b1;
        end else if (i_unexp_walk_over) begin
          state_wr = 1'b1;
          evt0_valid = 1'b1;
          evt0 = handoff_event(i_s2.op.ctx, HOFF_AGE);
          evt1_valid = 1'b1;
          evt1 = ctx_event(EVT_POST_REJECTED, i_s2.op.ctx, i_s2.op.cookie, '0);
          cnt_inc[CNT_HANDOFF] = 1'b1;
          cnt_inc[CNT_REJECT] = 1'b1;
        end else if ((32'(i_s2_post_len[i_s2.op.index]) >= CHAIN_LIMIT) ||
                     !i_post_place_valid[i_s2.op.index]) begin
          state_wr = 1'b1;
          evt0_valid = 1'b1;
          evt0 = handoff_event(i_s2.op.ctx,
                               i_post_place_valid[i_s2.op.index] ? HOFF_CHAIN : HOFF_POSTED);
          evt1_valid = 1'b1;
          evt1 = ctx_event(EVT_POST_REJECTED, i_s2.op.ctx, i_s2.op.cookie, '0);
          cnt_inc[CNT_HANDOFF] = 1'b1;
          cnt_inc[CNT_REJECT] = 1'b1;
        end else begin
          do_post_append = 1'b1;
        end
      end
      OP_CANCEL: begin
        evt0_valid = 1'b1;
        cnt_inc[CNT_CANCEL] = 1'b1;
        if (i_s2.probe && pick_any) begin
          do_post_unlink = 1'b1;
          evt0 = ctx_event(EVT_CANCEL_DONE, i_s2.op.ctx, i_s2.op.cookie, '0);
        end else begin
          evt0 = ctx_event(EVT_CANCEL_MISS, i_s2.op.ctx, i_s2.op.cookie, '0);
        end
      end
      OP_RESUME: begin
        if (i_s2.in_range && (i_s2.state == CTX_SOFTWARE)) begin
          state_wr = 1'b1;
          state_wr_state_nxt = CTX_PURGING;
          state_wr_kind_nxt = PURGE_RESUME;
        end else begin
          evt0_valid = 1'b1;
          evt0 = error_event(ERR_CTX_STATE, i_s2.op);
          cnt_inc[CNT_REJECT] = 1'b1;
        end
      end
      OP_ENABLE: begin
        if (i_s2.in_range && (i_s2.state == CTX_DISABLED)) begin
          do_enable = 1'b1;
          state_wr = 1'b1;
          state_wr_state_nxt = CTX_ACTIVE;
          state_wr_kind_nxt = PURGE_DISABLE;
        end else begin
          evt0_valid = 1'b1;
          evt0 = error_event(ERR_CTX_STATE, i_s2.op);
          cnt_inc[CNT_REJECT] = 1'b1;
        end
      end
      OP_DISABLE: begin
        if (i_s2.in_range && ((i_s2.state == CTX_ACTIVE) || (i_s2.state == CTX_SOFTWARE))) begin
          state_wr = 1'b1;
          state_wr_state_nxt = CTX_PURGING;
          state_wr_kind_nxt = PURGE_DISABLE;
        end else begin
          evt0_valid = 1'b1;
          evt0 = error_event(ERR_CTX_STATE, i_s2.op);
          cnt_inc[CNT_REJECT] = 1'b1;
        end
      end
      default: begin
        evt0_valid = 1'b1;
        evt0 = error_event(ERR_BAD_COMMAND, i_s2.op);
      end
    endcase
  end

  // outcome registers
  logic do_post_unlink_r;
  logic do_post_append_r;
  logic do_unexp_append_r;
  logic do_unexp_unlink_r;
  logic do_enable_r;
  logic evt0_valid_r;
  logic evt1_valid_r;
  logic mres_valid_r;
  logic state_wr_r;
  logic cnt_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      do_post_unlink_r  <= 1'b0;
      do_post_append_r  <= 1'b0;
      do_unexp_append_r <= 1'b0;
      do_unexp_unlink_r <= 1'b0;
      do_enable_r       <= 1'b0;
      evt0_valid_r      <= 1'b0;
      evt1_valid_r      <= 1'b0;
      mres_valid_r      <= 1'b0;
      state_wr_r        <= 1'b0;
      cnt_valid_r       <= 1'b0;
    end else if (s2_decide) begin
      do_post_unlink_r  <= do_post_unlink;
      do_post_append_r  <= do_post_append;
      do_unexp_append_r <= do_unexp_append;
      do_unexp_unlink_r <= do_unexp_unlink;
      do_enable_r       <= do_enable;
      evt0_valid_r      <= evt0_valid;
      evt1_valid_r      <= evt1_valid;
      mres_valid_r      <= mres_valid;
      state_wr_r        <= state_wr;
      cnt_valid_r       <= i_s2.in_range && (cnt_inc != '0);
    end else begin
      mres_valid_r <= 1'b0;
      state_wr_r   <= 1'b0;
      cnt_valid_r  <= 1'b0;
      if (i_at_walk) begin
        evt0_valid_r <= 1'b0;
      end
      if (i_at_write) begin
        do_post_unlink_r  <= 1'b0;
        do_post_append_r  <= 1'b0;
        do_unexp_append_r <= 1'b0;
        do_unexp_unlink_r <= 1'b0;
        do_enable_r       <= 1'b0;
        evt1_valid_r      <= 1'b0;
      end
    end
  end

  evt_t evt0_r;
  evt_t evt1_r;

  always_ff @(posedge i_clk) begin
    if (s2_decide) begin
      evt0_r           <= evt0;
      evt1_r           <= evt1;
      o_mres           <= mres;
      o_mres_count     <= i_s2.in_range;
      o_state_wr_state <= state_wr_state_nxt;
      o_state_wr_kind  <= state_wr_kind_nxt;
      o_ctx_cnt.ctx    <= brg_pkg::CTX_IDX_W'(i_s2.op.ctx);
      o_ctx_cnt.inc    <= cnt_inc;
      o_win_idx        <= pick_idx;
      o_win_ptr        <= i_post_cand_ptr[pick_idx];
      o_win_prev       <= i_post_cand_prev[pick_idx];
      o_win_next       <= i_post_cand_next[pick_idx];
      o_win_head       <= i_post_cand_head[pick_idx];
      o_win_tail       <= i_post_cand_tail[pick_idx];
      o_x_ptr          <= i_unexp_cand_ptr;
      o_x_prev         <= i_unexp_cand_prev;
      o_x_next         <= i_unexp_cand_next;
      o_x_row          <= late_bin;
      o_x_ctx          <= CTX_IDX_W'(i_unexp_cand_ctx);
    end
    if (i_at_late) begin
      for (int l = 0; l < NUM_LIST; l++) begin
        o_x_bin[l] <= {i_unexp_bin_head[l], i_unexp_bin_tail[l], i_unexp_bin_len[l]};
      end
    end
  end

  // arrival stamps
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stamp_r <= '0;
    end else if (i_at_write && do_unexp_append_r) begin
      stamp_r <= stamp_r + 1'b1;
    end
  end

  assign o_post_unlink = do_post_unlink_r;
  assign o_post_append = do_post_append_r;
  assign o_unexp_append = do_unexp_append_r;
  assign o_unexp_unlink = do_unexp_unlink_r;
  assign o_enable = do_enable_r;
  assign o_stamp = stamp_r;
  assign o_mres_valid = mres_valid_r;
  assign o_state_wr = state_wr_r;
  assign o_ctx_cnt_valid = cnt_valid_r;

  // events, in the order raised
  localparam int EVT_DEPTH = 8;
  localparam int EVT_COUNT_W = $clog2(EVT_DEPTH + 1);
  // room for the event pushed now and two events each from two operations
  localparam logic [EVT_COUNT_W-1:0] EVT_ISSUE_LIMIT = EVT_COUNT_W'(EVT_DEPTH - 5);

  logic evt_push;
  evt_t evt_push_data;
  logic evt_push_ready;
  logic [EVT_COUNT_W-1:0] evt_count;

  always_comb begin
    evt_push = 1'b0;
    evt_push_data = '0;
    if (i_at_walk && evt0_valid_r) begin
      evt_push = 1'b1;
      evt_push_data = evt0_r;
    end else if (i_at_write && evt1_valid_r) begin
      evt_push = 1'b1;
      evt_push_data = evt1_r;
    end else if (i_done_valid) begin
      evt_push = 1'b1;
      unique case (i_done_kind)
        PURGE_DISABLE: evt_push_data = ctx_event(EVT_DISABLE_DONE, CTX_W'(i_done_ctx), '0, '0);
        PURGE_HANDOFF: evt_push_data = ctx_event(EVT_HANDOFF_DONE, CTX_W'(i_done_ctx), '0, '0);
        default: evt_push_data = ctx_event(EVT_RESUME_DONE, CTX_W'(i_done_ctx), '0, '0);
      endcase
    end
  end

  brg_fifo #(
      .WIDTH(EVT_W),
      .DEPTH(EVT_DEPTH)
  ) u_evt_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(evt_push),
      .o_push_ready(evt_push_ready),
      .i_push_data (evt_push_data),
      .o_pop_valid (o_evt_valid),
      .i_pop_ready (i_evt_ready),
      .o_pop_data  (o_evt),
      .o_count     (evt_count)
  );

  assign o_evt_room = (evt_count <= EVT_ISSUE_LIMIT);

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n) evt_push |-> evt_push_ready)
  else $error("brg_mctl_decide: event pushed into a full queue");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(pick_win))
  else $error("brg_mctl_decide: two oldest posted candidates");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_state_wr |-> i_s2_valid)
  else $error("brg_mctl_decide: context state written without an operation");

  // one increment set per cycle, and one per operation
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cnt_valid_r |-> !$past(cnt_valid_r))
  else $error("brg_mctl_decide: two counter increment sets in a row");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cnt_valid_r |-> 32'(o_ctx_cnt.ctx) < NUM_CTX && !o_ctx_cnt.inc[CNT_NOT_MATCHED])
  else $error("brg_mctl_decide: counter increment outside the context range");

endmodule
