module brg_mctl
  import brg_pkg::*;
  import brg_match_pkg::*;
#(
    parameter  int NUM_PORTS      = brg_pkg::NUM_PORTS,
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
    localparam int PFREE_W        = $clog2(POSTED_ENTRIES + 1)
) (
    input  logic                                             i_clk,
    input  logic                                             i_rst_n,
    input  logic                                             i_run,
    input  cfg_t                                             i_cfg,
    output logic                                             o_init_done,
    // match requests from each ingress
    input  logic      [    NUM_PORTS-1:0]                    i_mreq_valid,
    input  mreq_t     [    NUM_PORTS-1:0]                    i_mreq,
    output logic      [    NUM_PORTS-1:0]                    o_mreq_ready,
    // host receive command channel
    input  logic                                             i_cmd_tvalid,
    output logic                                             o_cmd_tready,
    input  logic      [       RCMD_W-1:0]                    i_cmd_tdata,
    // results to brg_eject, deliveries back
    output logic                                             o_mres_valid,
    output mres_t                                            o_mres,
    input  logic      [  NUM_STREAMS-1:0]                    i_mdlv_valid,
    input  mdlv_t     [  NUM_STREAMS-1:0]                    i_mdlv,
    // flow resume to brg_ord_tbl (flow index already hashed)
    output logic                                             o_flow_resume_valid,
    output logic      [       FLOW_W-1:0]                    o_flow_resume_flow,
    output logic                                             o_flow_resume_repin,
    // posted store
    input  logic                                             i_post_init_done,
    output logic                                             o_post_bin_rd_en,
    output logic      [    NUM_INDEX-1:0][    BIN_IDX_W-1:0] o_post_bin_rd_bin,
    input  logic      [    NUM_INDEX-1:0][       PPTR_W-1:0] i_post_bin_head,
    input  logic      [    NUM_INDEX-1:0][       PPTR_W-1:0] i_post_bin_tail,
    input  logic      [    NUM_INDEX-1:0][        LEN_W-1:0] i_post_bin_len,
    output logic      [    NUM_INDEX-1:0]                    o_post_bin_wr_en,
    output logic      [    NUM_INDEX-1:0][    BIN_IDX_W-1:0] o_post_bin_wr_bin,
    output logic      [    NUM_INDEX-1:0][       PPTR_W-1:0] o_post_bin_wr_head,
    output logic      [    NUM_INDEX-1:0][       PPTR_W-1:0] o_post_bin_wr_tail,
    output logic      [    NUM_INDEX-1:0][        LEN_W-1:0] o_post_bin_wr_len,
    output logic                                             o_post_walk_start,
    output logic      [    NUM_INDEX-1:0]                    o_post_walk_mask,
    output logic                                             o_post_walk_window,
    output logic      [        CTX_W-1:0]                    o_post_walk_ctx,
    output logic      [       RANK_W-1:0]                    o_post_walk_rank,
    output logic      [        TAG_W-1:0]                    o_post_walk_tag,
    output logic      [        TAG_W-1:0]                    o_post_walk_tag_mask,
    output logic                                             o_post_walk_by_cookie,
    output logic      [POST_COOKIE_W-1:0]                    o_post_walk_cookie,
    input  logic                                             i_post_walk_more,
    input  logic      [    NUM_INDEX-1:0]                    i_post_cand_found,
    input  logic      [    NUM_INDEX-1:0][       PPTR_W-1:0] i_post_cand_ptr,
    input  logic      [    NUM_INDEX-1:0][       PPTR_W-1:0] i_post_cand_prev,
    input  logic      [    NUM_INDEX-1:0][       PPTR_W-1:0] i_post_cand_next,
    input  logic      [    NUM_INDEX-1:0]                    i_post_cand_head,
    input  logic      [    NUM_INDEX-1:0]                    i_post_cand_tail,
    input  logic      [    NUM_INDEX-1:0][        SEQ_W-1:0] i_post_cand_seq,
    input  logic      [    NUM_INDEX-1:0][POST_COOKIE_W-1:0] i_post_cand_cookie,
    output logic                                             o_post_purge_rd_en,
    output logic      [       PPTR_W-1:0]                    o_post_purge_rd_ptr,
    input  logic      [        CTX_W-1:0]                    i_post_purge_ctx,
    input  logic      [       PPTR_W-1:0]                    i_post_purge_next,
    output logic                                             o_post_key_wr_en,
    output logic      [       PPTR_W-1:0]                    o_post_key_wr_ptr,
    output logic      [        CTX_W-1:0]                    o_post_key_wr_ctx,
    output logic      [       RANK_W-1:0]                    o_post_key_wr_rank,
    output logic      [        TAG_W-1:0]                    o_post_key_wr_tag,
    output logic      [        TAG_W-1:0]                    o_post_key_wr_mask,
    output logic      [        SEQ_W-1:0]                    o_post_key_wr_seq,
    output logic      [POST_COOKIE_W-1:0]                    o_post_key_wr_cookie,
    output logic                                             o_post_next_wr_en,
    output logic      [       PPTR_W-1:0]                    o_post_next_wr_ptr,
    output logic      [       PPTR_W-1:0]                    o_post_next_wr_data,
    input  logic      [    NUM_INDEX-1:0]                    i_post_place_valid,
    input  logic      [    NUM_INDEX-1:0][       PPTR_W-1:0] i_post_place_ptr,
    output logic                                             o_post_alloc_en,
    output logic      [       PPTR_W-1:0]                    o_post_alloc_ptr,
    output logic                                             o_post_free_en,
    output logic      [       PPTR_W-1:0]                    o_post_free_ptr,
    input  logic      [      PFREE_W-1:0]                    i_post_free_count,
    // unexpected store
    input  logic                                             i_unexp_init_done,
    output logic                                             o_unexp_bin_rd_en,
    output logic      [   NUM_HASHED-1:0][    BIN_IDX_W-1:0] o_unexp_bin_rd_bin,
    output logic      [    CTX_IDX_W-1:0]                    o_unexp_bin_rd_ctx,
    input  logic      [     NUM_LIST-1:0][       UPTR_W-1:0] i_unexp_bin_head,
    input  logic      [     NUM_LIST-1:0][       UPTR_W-1:0] i_unexp_bin_tail,
    input  logic      [     NUM_LIST-1:0][       ULEN_W-1:0] i_unexp_bin_len,
    output logic      [     NUM_LIST-1:0]                    o_unexp_bin_wr_en,
    output logic      [   NUM_HASHED-1:0][    BIN_IDX_W-1:0] o_unexp_bin_wr_bin,
    output logic      [    CTX_IDX_W-1:0]                    o_unexp_bin_wr_ctx,
    output logic      [     NUM_LIST-1:0][       UPTR_W-1:0] o_unexp_bin_wr_head,
    output logic      [     NUM_LIST-1:0][       UPTR_W-1:0] o_unexp_bin_wr_tail,
    output logic      [     NUM_LIST-1:0][       ULEN_W-1:0] o_unexp_bin_wr_len,
    output logic                                             o_unexp_walk_start,
    output logic      [              1:0]                    o_unexp_walk_list,
    output logic                                             o_unexp_walk_window,
    output logic      [        CTX_W-1:0]                    o_unexp_walk_ctx,
    output logic      [       RANK_W-1:0]                    o_unexp_walk_rank,
    output logic      [        TAG_W-1:0]                    o_unexp_walk_tag,
    output logic                                             o_unexp_walk_any_src,
    output logic      [        TAG_W-1:0]                    o_unexp_walk_mask,
    input  logic                                             i_unexp_walk_more,
    input  logic                                             i_unexp_walk_over,
    input  logic                                             i_unexp_cand_found,
    input  logic      [       UPTR_W-1:0]                    i_unexp_cand_ptr,
    input  logic      [        CTX_W-1:0]                    i_unexp_cand_ctx,
    input  logic      [       RANK_W-1:0]                    i_unexp_cand_rank,
    input  logic      [        TAG_W-1:0]                    i_unexp_cand_tag,
    input  logic      [     HANDLE_W-1:0]                    i_unexp_cand_stamp,
    input  logic      [     NUM_LIST-1:0][       UPTR_W-1:0] i_unexp_cand_prev,
    input  logic      [     NUM_LIST-1:0][       UPTR_W-1:0] i_unexp_cand_next,
    output logic                                             o_unexp_purge_rd_en,
    output logic      [       UPTR_W-1:0]                    o_unexp_purge_rd_ptr,
    input  logic      [        CTX_W-1:0]                    i_unexp_purge_ctx,
    input  logic      [       RANK_W-1:0]                    i_unexp_purge_rank,
    input  logic      [        TAG_W-1:0]                    i_unexp_purge_tag,
    input  logic      [     NUM_LIST-1:0][       UPTR_W-1:0] i_unexp_purge_prev,
    input  logic      [     NUM_LIST-1:0][       UPTR_W-1:0] i_unexp_purge_next,
    output logic                                             o_unexp_key_wr_en,
    output logic      [       UPTR_W-1:0]                    o_unexp_key_wr_ptr,
    output logic      [        CTX_W-1:0]                    o_unexp_key_wr_ctx,
    output logic      [       RANK_W-1:0]                    o_unexp_key_wr_rank,
    output logic      [        TAG_W-1:0]                    o_unexp_key_wr_tag,
    output logic      [     HANDLE_W-1:0]                    o_unexp_key_wr_stamp,
    output logic      [     NUM_LIST-1:0]                    o_unexp_prev_wr_en,
    output logic      [     NUM_LIST-1:0][       UPTR_W-1:0] o_unexp_prev_wr_ptr,
    output logic      [     NUM_LIST-1:0][       UPTR_W-1:0] o_unexp_prev_wr_data,
    output logic      [     NUM_LIST-1:0]                    o_unexp_next_wr_en,
    output logic      [     NUM_LIST-1:0][       UPTR_W-1:0] o_unexp_next_wr_ptr,
    output logic      [     NUM_LIST-1:0][       UPTR_W-1:0] o_unexp_next_wr_data,
    input  logic                                             i_unexp_alloc_valid,
    input  logic      [       UPTR_W-1:0]                    i_unexp_alloc_ptr,
    output logic                                             o_unexp_alloc_en,
    output logic                                             o_unexp_free_en,
    output logic      [       UPTR_W-1:0]                    o_unexp_free_ptr,
    input  logic      [       ULEN_W-1:0]                    i_unexp_free_count,
    // events and status
    output logic                                             o_evt_valid,
    output evt_t                                             o_evt,
    input  logic                                             i_evt_ready,
    output logic      [             13:0]                    o_posted_free,
    output logic      [             13:0]                    o_unexp_free,
    // per-context counters and the context read
    output logic                                             o_ctx_cnt_valid,
    output ctx_cnt_t                                         o_ctx_cnt,
    input  logic                                             i_ctx_peek_valid,
    input  logic      [    CTX_IDX_W-1:0]                    i_ctx_peek_ctx,
    output logic                                             o_ctx_peek_done,
    output ctx_peek_t                                        o_ctx_peek
);

  typedef logic [1:0] phase_t;
  localparam phase_t PHASE_BINS = 2'd0;
  localparam phase_t PHASE_WALK = 2'd1;
  localparam phase_t PHASE_STRETCH = 2'd2;
  localparam phase_t PHASE_WRITE = 2'd3;

  typedef struct packed {
    logic [PPTR_W-1:0] head;
    logic [PPTR_W-1:0] tail;
    logic [LEN_W-1:0]  len;
  } pbin_t;

  typedef struct packed {
    logic [UPTR_W-1:0] head;
    logic [UPTR_W-1:0] tail;
    logic [ULEN_W-1:0] len;
  } ubin_t;

  // frame phase
  phase_t phase_r;
  logic   stretch_r;
  logic   walk_more;

  assign walk_more = i_post_walk_more || i_unexp_walk_more;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r   <= PHASE_BINS;
      stretch_r <= 1'b0;
    end else begin
      unique case (phase_r)
        PHASE_BINS: phase_r <= PHASE_WALK;
        PHASE_WALK: phase_r <= PHASE_STRETCH;
        PHASE_STRETCH: begin
          if (walk_more) begin
            stretch_r <= 1'b1;
          end else begin
            phase_r   <= PHASE_WRITE;
            stretch_r <= 1'b0;
          end
        end
        default: phase_r <= PHASE_BINS;
      endcase
    end
  end

  logic at_bins;
  logic at_walk;
  logic at_late;
  logic at_write;

  assign at_bins  = (phase_r == PHASE_BINS);
  assign at_walk  = (phase_r == PHASE_WALK);
  assign at_late  = (phase_r == PHASE_STRETCH) && !stretch_r;
  assign at_write = (phase_r == PHASE_WRITE);

  // init
  logic init_done_r;
  logic count_init_done;
  logic run_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r <= 1'b0;
    end else begin
      init_done_r <= i_post_init_done && i_unexp_init_done && count_init_done;
    end
  end

  assign o_init_done = init_done_r;
  assign run_ok = i_run && init_done_r;

  // context table
  ctx_state_e [NUM_CTX-1:0] ctx_state;
  purge_kind_e [NUM_CTX-1:0] ctx_kind;
  logic state_wr_en;
  ctx_state_e state_wr_state;
  purge_kind_e state_wr_kind;
  logic entry_inc;
  logic entry_dec;
  logic seq_rd_en;
  logic [SEQ_W-1:0] seq_rd_data;
  logic seq_wr_en;
  logic [SEQ_W-1:0] seq_wr_data;
  logic scan_allow;
  logic done_valid;
  logic [CTX_IDX_W-1:0] done_ctx;
  purge_kind_e done_kind;

  // pipeline registers
  logic s1_valid_r;
  logic s1_valid_nxt;
  issue_t s1_r;
  pbin_t [NUM_INDEX-1:0] s1_pbin_r;
  ubin_t [NUM_LIST-1:0] s1_ubin_r;
  logic [SEQ_W-1:0] s1_seq_r;
  logic s2_valid_r;
  // the lock set of the operation in stage 2 is not checked again
  /* verilator lint_off UNUSEDSIGNAL */
  issue_t s2_r;
  /* verilator lint_on UNUSEDSIGNAL */
  pbin_t [NUM_INDEX-1:0] s2_pbin_r;
  ubin_t [NUM_LIST-1:0] s2_ubin_r;
  logic [SEQ_W-1:0] s2_seq_r;
  logic [SEQ_W-1:0] s2_seq_inc_r;

  // purge
  logic purge_lock_valid;
  issue_t purge_lock;
  logic purge_block_valid;
  issue_t purge_block;
  logic purge_block_posts;
  logic purge_busy;
  logic [CTX_IDX_W-1:0] purge_ctx;
  logic [NUM_CTX-1:0] has_entries;
  logic late_next_r;
  logic purge_post_bin_rd_en;
  logic [BIN_IDX_W-1:0] purge_post_bin_rd_bin;
  logic purge_unexp_bin_rd_en;
  logic [NUM_HASHED-1:0][BIN_IDX_W-1:0] purge_unexp_bin_rd_bin;
  logic [NUM_INDEX-1:0] purge_post_bin_wr_en;
  logic [BIN_IDX_W-1:0] purge_post_bin_wr_bin;
  logic [PPTR_W-1:0] purge_post_bin_wr_head;
  logic [PPTR_W-1:0] purge_post_bin_wr_tail;
  logic [LEN_W-1:0] purge_post_bin_wr_len;
  logic purge_post_next_wr_en;
  logic [PPTR_W-1:0] purge_post_next_wr_ptr;
  logic [PPTR_W-1:0] purge_post_next_wr_data;
  logic purge_post_free_en;
  logic [PPTR_W-1:0] purge_post_free_ptr;
  logic [NUM_LIST-1:0] purge_unexp_bin_wr_en;
  logic [NUM_HASHED-1:0][BIN_IDX_W-1:0] purge_unexp_bin_wr_bin;
  logic [NUM_LIST-1:0][UPTR_W-1:0] purge_unexp_bin_wr_head;
  logic [NUM_LIST-1:0][UPTR_W-1:0] purge_unexp_bin_wr_tail;
  logic [NUM_LIST-1:0][ULEN_W-1:0] purge_unexp_bin_wr_len;
  logic [NUM_LIST-1:0] purge_unexp_prev_wr_en;
  logic [NUM_LIST-1:0][UPTR_W-1:0] purge_unexp_prev_wr_ptr;
  logic [NUM_LIST-1:0][UPTR_W-1:0] purge_unexp_prev_wr_data;
  logic [NUM_LIST-1:0] purge_unexp_next_wr_en;
  logic [NUM_LIST-1:0][UPTR_W-1:0] purge_unexp_next_wr_ptr;
  logic [NUM_LIST-1:0][UPTR_W-1:0] purge_unexp_next_wr_data;
  logic purge_unexp_free_en;
  logic [UPTR_W-1:0] purge_unexp_free_ptr;
  logic purge_entry_dec;

  // writes of the operation in stage 2
  logic [NUM_INDEX-1:0] write_post_bin_wr_en;
  logic [NUM_INDEX-1:0][BIN_IDX_W-1:0] write_post_bin_wr_bin;
  logic [NUM_INDEX-1:0][PPTR_W-1:0] write_post_bin_wr_head;
  logic [NUM_INDEX-1:0][PPTR_W-1:0] write_post_bin_wr_tail;
  logic [NUM_INDEX-1:0][LEN_W-1:0] write_post_bin_wr_len;
  logic write_post_next_wr_en;
  logic [PPTR_W-1:0] write_post_next_wr_ptr;
  logic [PPTR_W-1:0] write_post_next_wr_data;
  logic write_post_free_en;
  logic [PPTR_W-1:0] write_post_free_ptr;
  logic [NUM_LIST-1:0] write_unexp_bin_wr_en;
  logic [NUM_HASHED-1:0][BIN_IDX_W-1:0] write_unexp_bin_wr_bin;
  logic [CTX_IDX_W-1:0] write_unexp_bin_wr_ctx;
  logic [NUM_LIST-1:0][UPTR_W-1:0] write_unexp_bin_wr_head;
  logic [NUM_LIST-1:0][UPTR_W-1:0] write_unexp_bin_wr_tail;
  logic [NUM_LIST-1:0][ULEN_W-1:0] write_unexp_bin_wr_len;
  logic [NUM_LIST-1:0] write_unexp_prev_wr_en;
  logic [NUM_LIST-1:0][UPTR_W-1:0] write_unexp_prev_wr_ptr;
  logic [NUM_LIST-1:0][UPTR_W-1:0] write_unexp_prev_wr_data;
  logic [NUM_LIST-1:0] write_unexp_next_wr_en;
  logic [NUM_LIST-1:0][UPTR_W-1:0] write_unexp_next_wr_ptr;
  logic [NUM_LIST-1:0][UPTR_W-1:0] write_unexp_next_wr_data;
  logic write_unexp_free_en;
  logic [UPTR_W-1:0] write_unexp_free_ptr;

  // issue
  logic evt_room;
  logic issue_slot;
  logic issue_fire;
  issue_t issue_rec;
  logic restart_valid;
  logic [CTX_IDX_W-1:0] restart_ctx;
  logic abort;

  assign issue_slot = at_bins && run_ok && evt_room;

  brg_mctl_issue #(
      .NUM_PORTS (NUM_PORTS),
      .NUM_CTX   (NUM_CTX),
      .MATCH_BINS(MATCH_BINS)
  ) u_issue (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_run              (run_ok),
      .i_slot             (issue_slot),
      .i_mreq_valid       (i_mreq_valid),
      .i_mreq             (i_mreq),
      .o_mreq_ready       (o_mreq_ready),
      .i_cmd_tvalid       (i_cmd_tvalid),
      .o_cmd_tready       (o_cmd_tready),
      .i_cmd_tdata        (i_cmd_tdata),
      .i_state            (ctx_state),
      .i_kind             (ctx_kind),
      .i_held_valid       (s1_valid_r),
      .i_held             (s1_r),
      .i_purge_valid      (purge_lock_valid),
      .i_purge            (purge_lock),
      .i_block_valid      (purge_block_valid),
      .i_block            (purge_block),
      .i_block_posts      (purge_block_posts),
      .i_abort            (abort),
      .i_abort_op         (issue_rec.op),
      .o_issue_fire       (issue_fire),
      .o_issue            (issue_rec),
      .o_restart_valid    (restart_valid),
      .o_restart_ctx      (restart_ctx),
      .o_flow_resume_valid(o_flow_resume_valid),
      .o_flow_resume_flow (o_flow_resume_flow),
      .o_flow_resume_repin(o_flow_resume_repin)
  );

  // stage 1: bin reads, walks
  logic late_read;

  // the operation enters stage 1 in slot 0, and reads its bins in that cycle
  logic issue_read;

  assign issue_read = at_bins && issue_fire && issue_rec.probe;
  assign o_post_bin_rd_en = issue_read || purge_post_bin_rd_en;
  always_comb begin
    for (int i = 0; i < NUM_INDEX; i++) begin
      o_post_bin_rd_bin[i] = purge_post_bin_rd_en ? purge_post_bin_rd_bin :
          BIN_IDX_W'(issue_rec.bin[i]);
    end
  end

  assign seq_rd_en = issue_read;

  assign o_post_walk_start = at_walk && s1_valid_r && s1_r.probe &&
      ((s1_r.op.kind == OP_MSG) || (s1_r.op.kind == OP_CANCEL));
  assign o_post_walk_mask = (s1_r.op.kind == OP_CANCEL) ? NUM_INDEX'(1) << s1_r.op.index : '1;
  assign o_post_walk_by_cookie = (s1_r.op.kind == OP_CANCEL);
  assign o_post_walk_cookie = s1_r.op.cookie;
  assign o_post_walk_window = at_walk || (phase_r == PHASE_STRETCH);
  assign o_post_walk_ctx = s1_r.op.ctx;
  assign o_post_walk_rank = s1_r.op.rank;
  assign o_post_walk_tag = s1_r.op.tag;
  assign o_post_walk_tag_mask = s1_r.op.mask;

  assign o_unexp_walk_start = at_walk && s1_valid_r && s1_r.probe && (s1_r.op.kind == OP_POST);
  assign o_unexp_walk_list = s1_r.op.index;
  assign o_unexp_walk_window = o_post_walk_window;
  assign o_unexp_walk_ctx = s1_r.op.ctx;
  assign o_unexp_walk_rank = s1_r.op.rank;
  assign o_unexp_walk_tag = s1_r.op.tag;
  assign o_unexp_walk_any_src = s1_r.op.index[0];
  assign o_unexp_walk_mask = s1_r.op.mask;

  always_ff @(posedge i_clk) begin
    if (at_walk) begin
      for (int i = 0; i < NUM_INDEX; i++) begin
        s1_pbin_r[i] <= pbin_t'{
            head: i_post_bin_head[i],
            tail: i_post_bin_tail[i],
            len: i_post_bin_len[i]
        };
      end
      for (int l = 0; l < NUM_LIST; l++) begin
        s1_ubin_r[l] <= ubin_t'{
            head: i_unexp_bin_head[l],
            tail: i_unexp_bin_tail[l],
            len: i_unexp_bin_len[l]
        };
      end
      s1_seq_r <= seq_rd_data;
    end
  end

  // stage 2, first cycle: oldest pick or unexpected candidate, outcome
  logic do_post_unlink_r;
  logic do_post_append_r;
  logic do_unexp_append_r;
  logic do_unexp_unlink_r;
  logic do_enable_r;
  logic [1:0] win_idx_r;
  logic [PPTR_W-1:0] win_ptr_r;
  logic [PPTR_W-1:0] win_prev_r;
  logic [PPTR_W-1:0] win_next_r;
  logic win_head_r;
  logic win_tail_r;
  logic [UPTR_W-1:0] x_ptr_r;
  logic [NUM_LIST-1:0][UPTR_W-1:0] x_prev_r;
  logic [NUM_LIST-1:0][UPTR_W-1:0] x_next_r;
  logic [NUM_HASHED-1:0][BIN_IDX_W-1:0] x_bin_r;
  logic [CTX_IDX_W-1:0] x_ctx_r;
  ubin_t [NUM_LIST-1:0] x_ubin_r;
  logic mres_valid_r;
  logic mres_count_r;
  logic state_wr_r;
  ctx_state_e state_wr_state_r;
  purge_kind_e state_wr_kind_r;
  logic [HANDLE_W-1:0] stamp_r;
  logic [NUM_INDEX-1:0][LEN_W-1:0] s2_post_len;
  logic [NUM_HASHED-1:0][ULEN_W-1:0] s2_unexp_len;

  always_comb begin
    for (int i = 0; i < NUM_INDEX; i++) begin
      s2_post_len[i] = s2_pbin_r[i].len;
    end
    for (int l = 0; l < NUM_HASHED; l++) begin
      s2_unexp_len[l] = s2_ubin_r[l].len;
    end
  end

  brg_mctl_decide #(
      .NUM_CTX       (NUM_CTX),
      .POSTED_ENTRIES(POSTED_ENTRIES),
      .UNEXP_ENTRIES (UNEXP_ENTRIES),
      .MATCH_BINS    (MATCH_BINS),
      .CHAIN_LIMIT   (CHAIN_LIMIT)
  ) u_decide (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_at_bins          (at_bins),
      .i_at_walk          (at_walk),
      .i_at_late          (at_late),
      .i_at_write         (at_write),
      .i_s1_valid         (issue_fire),
      .i_s1               (issue_rec),
      .i_s2_valid         (s2_valid_r),
      .i_s2               (s2_r),
      .i_s2_post_len      (s2_post_len),
      .i_s2_unexp_len     (s2_unexp_len),
      .i_post_cand_found  (i_post_cand_found),
      .i_post_cand_ptr    (i_post_cand_ptr),
      .i_post_cand_prev   (i_post_cand_prev),
      .i_post_cand_next   (i_post_cand_next),
      .i_post_cand_head   (i_post_cand_head),
      .i_post_cand_tail   (i_post_cand_tail),
      .i_post_cand_seq    (i_post_cand_seq),
      .i_post_cand_cookie (i_post_cand_cookie),
      .i_post_place_valid (i_post_place_valid),
      .i_unexp_cand_found (i_unexp_cand_found),
      .i_unexp_walk_over  (i_unexp_walk_over),
      .i_unexp_cand_ptr   (i_unexp_cand_ptr),
      .i_unexp_cand_ctx   (i_unexp_cand_ctx),
      .i_unexp_cand_rank  (i_unexp_cand_rank),
      .i_unexp_cand_tag   (i_unexp_cand_tag),
      .i_unexp_cand_stamp (i_unexp_cand_stamp),
      .i_unexp_cand_prev  (i_unexp_cand_prev),
      .i_unexp_cand_next  (i_unexp_cand_next),
      .i_unexp_alloc_valid(i_unexp_alloc_valid),
      .i_unexp_bin_head   (i_unexp_bin_head),
      .i_unexp_bin_tail   (i_unexp_bin_tail),
      .i_unexp_bin_len    (i_unexp_bin_len),
      .o_abort            (abort),
      .o_post_unlink      (do_post_unlink_r),
      .o_post_append      (do_post_append_r),
      .o_unexp_append     (do_unexp_append_r),
      .o_unexp_unlink     (do_unexp_unlink_r),
      .o_enable           (do_enable_r),
      .o_win_idx          (win_idx_r),
      .o_win_ptr          (win_ptr_r),
      .o_win_prev         (win_prev_r),
      .o_win_next         (win_next_r),
      .o_win_head         (win_head_r),
      .o_win_tail         (win_tail_r),
      .o_x_ptr            (x_ptr_r),
      .o_x_prev           (x_prev_r),
      .o_x_next           (x_next_r),
      .o_x_row            (x_bin_r),
      .o_x_ctx            (x_ctx_r),
      .o_x_bin            (x_ubin_r),
      .o_stamp            (stamp_r),
      .i_done_valid       (done_valid),
      .i_done_ctx         (done_ctx),
      .i_done_kind        (done_kind),
      .o_evt_valid        (o_evt_valid),
      .o_evt              (o_evt),
      .i_evt_ready        (i_evt_ready),
      .o_evt_room         (evt_room),
      .o_mres_valid       (mres_valid_r),
      .o_mres             (o_mres),
      .o_mres_count       (mres_count_r),
      .o_state_wr         (state_wr_r),
      .o_state_wr_state   (state_wr_state_r),
      .o_state_wr_kind    (state_wr_kind_r),
      .o_ctx_cnt_valid    (o_ctx_cnt_valid),
      .o_ctx_cnt          (o_ctx_cnt)
  );

  assign o_mres_valid = mres_valid_r;

  // stage 2, second cycle: late bin read of the header's lists
  assign late_read = at_walk && do_unexp_unlink_r;

  assign o_unexp_bin_rd_en = issue_read || late_read || purge_unexp_bin_rd_en;
  always_comb begin
    for (int l = 0; l < NUM_HASHED; l++) begin
      o_unexp_bin_rd_bin[l] = purge_unexp_bin_rd_en ? purge_unexp_bin_rd_bin[l] :
          late_read ? x_bin_r[l] : BIN_IDX_W'(issue_rec.bin[l]);
    end
  end
  assign o_unexp_bin_rd_ctx = purge_unexp_bin_rd_en ? purge_ctx :
      late_read ? x_ctx_r : CTX_IDX_W'(issue_rec.op.ctx);

  // stage 2, last cycle: writes
  brg_mctl_write #(
      .NUM_CTX       (NUM_CTX),
      .POSTED_ENTRIES(POSTED_ENTRIES),
      .UNEXP_ENTRIES (UNEXP_ENTRIES),
      .MATCH_BINS    (MATCH_BINS),
      .CHAIN_LIMIT   (CHAIN_LIMIT)
  ) u_write (
      .i_write             (at_write),
      .i_post_append       (do_post_append_r),
      .i_post_unlink       (do_post_unlink_r),
      .i_unexp_append      (do_unexp_append_r),
      .i_unexp_unlink      (do_unexp_unlink_r),
      .i_op                (s2_r.op),
      .i_bin               (s2_r.bin),
      .i_post_bin          (s2_pbin_r),
      .i_unexp_bin         (s2_ubin_r),
      .i_seq               (s2_seq_r),
      .i_stamp             (stamp_r),
      .i_win_idx           (win_idx_r),
      .i_win_ptr           (win_ptr_r),
      .i_win_prev          (win_prev_r),
      .i_win_next          (win_next_r),
      .i_win_head          (win_head_r),
      .i_win_tail          (win_tail_r),
      .i_x_ptr             (x_ptr_r),
      .i_x_prev            (x_prev_r),
      .i_x_next            (x_next_r),
      .i_x_row             (x_bin_r),
      .i_x_ctx             (x_ctx_r),
      .i_x_bin             (x_ubin_r),
      .i_post_new          (i_post_place_ptr[s2_r.op.index]),
      .i_unexp_new         (i_unexp_alloc_ptr),
      .o_post_bin_wr_en    (write_post_bin_wr_en),
      .o_post_bin_wr_bin   (write_post_bin_wr_bin),
      .o_post_bin_wr_head  (write_post_bin_wr_head),
      .o_post_bin_wr_tail  (write_post_bin_wr_tail),
      .o_post_bin_wr_len   (write_post_bin_wr_len),
      .o_post_key_wr_en    (o_post_key_wr_en),
      .o_post_key_wr_ptr   (o_post_key_wr_ptr),
      .o_post_key_wr_ctx   (o_post_key_wr_ctx),
      .o_post_key_wr_rank  (o_post_key_wr_rank),
      .o_post_key_wr_tag   (o_post_key_wr_tag),
      .o_post_key_wr_mask  (o_post_key_wr_mask),
      .o_post_key_wr_seq   (o_post_key_wr_seq),
      .o_post_key_wr_cookie(o_post_key_wr_cookie),
      .o_post_next_wr_en   (write_post_next_wr_en),
      .o_post_next_wr_ptr  (write_post_next_wr_ptr),
      .o_post_next_wr_data (write_post_next_wr_data),
      .o_post_alloc_en     (o_post_alloc_en),
      .o_post_alloc_ptr    (o_post_alloc_ptr),
      .o_post_free_en      (write_post_free_en),
      .o_post_free_ptr     (write_post_free_ptr),
      .o_unexp_bin_wr_en   (write_unexp_bin_wr_en),
      .o_unexp_bin_wr_bin  (write_unexp_bin_wr_bin),
      .o_unexp_bin_wr_ctx  (write_unexp_bin_wr_ctx),
      .o_unexp_bin_wr_head (write_unexp_bin_wr_head),
      .o_unexp_bin_wr_tail (write_unexp_bin_wr_tail),
      .o_unexp_bin_wr_len  (write_unexp_bin_wr_len),
      .o_unexp_key_wr_en   (o_unexp_key_wr_en),
      .o_unexp_key_wr_ptr  (o_unexp_key_wr_ptr),
      .o_unexp_key_wr_ctx  (o_unexp_key_wr_ctx),
      .o_unexp_key_wr_rank (o_unexp_key_wr_rank),
      .o_unexp_key_wr_tag  (o_unexp_key_wr_tag),
      .o_unexp_key_wr_stamp(o_unexp_key_wr_stamp),
      .o_unexp_prev_wr_en  (write_unexp_prev_wr_en),
      .o_unexp_prev_wr_ptr (write_unexp_prev_wr_ptr),
      .o_unexp_prev_wr_data(write_unexp_prev_wr_data),
      .o_unexp_next_wr_en  (write_unexp_next_wr_en),
      .o_unexp_next_wr_ptr (write_unexp_next_wr_ptr),
      .o_unexp_next_wr_data(write_unexp_next_wr_data),
      .o_unexp_alloc_en    (o_unexp_alloc_en),
      .o_unexp_free_en     (write_unexp_free_en),
      .o_unexp_free_ptr    (write_unexp_free_ptr)
  );

  // purge of disabled contexts, in slot 0 of the entry arrays
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      late_next_r <= 1'b0;
    end else begin
      late_next_r <= at_late;
    end
  end

  brg_mctl_purge #(
      .NUM_CTX       (NUM_CTX),
      .POSTED_ENTRIES(POSTED_ENTRIES),
      .UNEXP_ENTRIES (UNEXP_ENTRIES),
      .MATCH_BINS    (MATCH_BINS),
      .CHAIN_LIMIT   (CHAIN_LIMIT)
  ) u_purge (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_run               (run_ok),
      .i_at_bins           (at_bins),
      .i_at_late           (at_late),
      .i_late_next         (late_next_r),
      .i_state             (ctx_state),
      .i_kind              (ctx_kind),
      .i_has_entries       (has_entries),
      .i_s1_valid          (s1_valid_r),
      .i_s1                (s1_r),
      .i_s2_valid          (s2_valid_r),
      .i_s2                (s2_r),
      .i_late_valid        (do_unexp_unlink_r),
      .i_late_bin          (x_bin_r),
      .o_lock_valid        (purge_lock_valid),
      .o_lock              (purge_lock),
      .o_block_valid       (purge_block_valid),
      .o_block             (purge_block),
      .o_block_posts       (purge_block_posts),
      .o_busy              (purge_busy),
      .o_ctx               (purge_ctx),
      .o_unexp_rd_en       (o_unexp_purge_rd_en),
      .o_unexp_rd_ptr      (o_unexp_purge_rd_ptr),
      .i_unexp_rd_ctx      (i_unexp_purge_ctx),
      .i_unexp_rd_rank     (i_unexp_purge_rank),
      .i_unexp_rd_tag      (i_unexp_purge_tag),
      .i_unexp_rd_prev     (i_unexp_purge_prev),
      .i_unexp_rd_next     (i_unexp_purge_next),
      .o_unexp_bin_rd_en   (purge_unexp_bin_rd_en),
      .o_unexp_bin_rd_bin  (purge_unexp_bin_rd_bin),
      .i_unexp_bin_head    (i_unexp_bin_head),
      .i_unexp_bin_tail    (i_unexp_bin_tail),
      .i_unexp_bin_len     (i_unexp_bin_len),
      .o_unexp_prev_wr_en  (purge_unexp_prev_wr_en),
      .o_unexp_prev_wr_ptr (purge_unexp_prev_wr_ptr),
      .o_unexp_prev_wr_data(purge_unexp_prev_wr_data),
      .o_unexp_next_wr_en  (purge_unexp_next_wr_en),
      .o_unexp_next_wr_ptr (purge_unexp_next_wr_ptr),
      .o_unexp_next_wr_data(purge_unexp_next_wr_data),
      .o_unexp_bin_wr_en   (purge_unexp_bin_wr_en),
      .o_unexp_bin_wr_bin  (purge_unexp_bin_wr_bin),
      .o_unexp_bin_wr_head (purge_unexp_bin_wr_head),
      .o_unexp_bin_wr_tail (purge_unexp_bin_wr_tail),
      .o_unexp_bin_wr_len  (purge_unexp_bin_wr_len),
      .o_unexp_free_en     (purge_unexp_free_en),
      .o_unexp_free_ptr    (purge_unexp_free_ptr),
      .o_post_rd_en        (o_post_purge_rd_en),
      .o_post_rd_ptr       (o_post_purge_rd_ptr),
      .i_post_rd_ctx       (i_post_purge_ctx),
      .i_post_rd_next      (i_post_purge_next),
      .o_post_bin_rd_en    (purge_post_bin_rd_en),
      .o_post_bin_rd_bin   (purge_post_bin_rd_bin),
      .i_post_bin_head     (i_post_bin_head),
      .i_post_bin_tail     (i_post_bin_tail),
      .i_post_bin_len      (i_post_bin_len),
      .o_post_next_wr_en   (purge_post_next_wr_en),
      .o_post_next_wr_ptr  (purge_post_next_wr_ptr),
      .o_post_next_wr_data (purge_post_next_wr_data),
      .o_post_bin_wr_en    (purge_post_bin_wr_en),
      .o_post_bin_wr_bin   (purge_post_bin_wr_bin),
      .o_post_bin_wr_head  (purge_post_bin_wr_head),
      .o_post_bin_wr_tail  (purge_post_bin_wr_tail),
      .o_post_bin_wr_len   (purge_post_bin_wr_len),
      .o_post_free_en      (purge_post_free_en),
      .o_post_free_ptr     (purge_post_free_ptr),
      .o_entry_dec         (purge_entry_dec)
  );

  // frees of the purge and the operation
  // A free pointer fans out to every macro of a free queue in the store, so it
  // leaves from a register, loaded in the cycle before the free. The purge frees
  // a cycle after its unlink, in slot 1, and the operation's pointer holds from
  // its decision in slot 0 to its write.
  logic purge_post_free_r;
  logic purge_unexp_free_r;
  logic [PPTR_W-1:0] post_free_ptr_r;
  logic [UPTR_W-1:0] unexp_free_ptr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      purge_post_free_r  <= 1'b0;
      purge_unexp_free_r <= 1'b0;
    end else begin
      purge_post_free_r  <= purge_post_free_en;
      purge_unexp_free_r <= purge_unexp_free_en;
    end
  end

  always_ff @(posedge i_clk) begin
    post_free_ptr_r  <= purge_post_free_en ? purge_post_free_ptr : write_post_free_ptr;
    unexp_free_ptr_r <= purge_unexp_free_en ? purge_unexp_free_ptr : write_unexp_free_ptr;
  end

  // purge writes in slot 0, operation writes in slot 3
  always_comb begin
    o_post_bin_wr_en = write_post_bin_wr_en | purge_post_bin_wr_en;
    for (int i = 0; i < NUM_INDEX; i++) begin
      o_post_bin_wr_bin[i]  = purge_post_bin_wr_en[i] ? purge_post_bin_wr_bin : write_post_bin_wr_bin[i];
      o_post_bin_wr_head[i] = purge_post_bin_wr_en[i] ? purge_post_bin_wr_head : write_post_bin_wr_head[i];
      o_post_bin_wr_tail[i] = purge_post_bin_wr_en[i] ? purge_post_bin_wr_tail : write_post_bin_wr_tail[i];
      o_post_bin_wr_len[i]  = purge_post_bin_wr_en[i] ? purge_post_bin_wr_len : write_post_bin_wr_len[i];
    end
    o_post_next_wr_en = write_post_next_wr_en || purge_post_next_wr_en;
    o_post_next_wr_ptr = purge_post_next_wr_en ? purge_post_next_wr_ptr : write_post_next_wr_ptr;
    o_post_next_wr_data = purge_post_next_wr_en ? purge_post_next_wr_data : write_post_next_wr_data;
    o_post_free_en = write_post_free_en || purge_post_free_r;
    o_post_free_ptr = post_free_ptr_r;

    o_unexp_bin_wr_en = write_unexp_bin_wr_en | purge_unexp_bin_wr_en;
    o_unexp_bin_wr_bin  = (purge_unexp_bin_wr_en != '0) ? purge_unexp_bin_wr_bin : write_unexp_bin_wr_bin;
    o_unexp_bin_wr_ctx = (purge_unexp_bin_wr_en != '0) ? purge_ctx : write_unexp_bin_wr_ctx;
    o_unexp_bin_wr_head = (purge_unexp_bin_wr_en != '0) ? purge_unexp_bin_wr_head : write_unexp_bin_wr_head;
    o_unexp_bin_wr_tail = (purge_unexp_bin_wr_en != '0) ? purge_unexp_bin_wr_tail : write_unexp_bin_wr_tail;
    o_unexp_bin_wr_len  = (purge_unexp_bin_wr_en != '0) ? purge_unexp_bin_wr_len : write_unexp_bin_wr_len;
    o_unexp_prev_wr_en = write_unexp_prev_wr_en | purge_unexp_prev_wr_en;
    o_unexp_next_wr_en = write_unexp_next_wr_en | purge_unexp_next_wr_en;
    for (int l = 0; l < NUM_LIST; l++) begin
      o_unexp_prev_wr_ptr[l]  = purge_unexp_prev_wr_en[l] ? purge_unexp_prev_wr_ptr[l] : write_unexp_prev_wr_ptr[l];
      o_unexp_prev_wr_data[l] = purge_unexp_prev_wr_en[l] ? purge_unexp_prev_wr_data[l] : write_unexp_prev_wr_data[l];
      o_unexp_next_wr_ptr[l]  = purge_unexp_next_wr_en[l] ? purge_unexp_next_wr_ptr[l] : write_unexp_next_wr_ptr[l];
      o_unexp_next_wr_data[l] = purge_unexp_next_wr_en[l] ? purge_unexp_next_wr_data[l] : write_unexp_next_wr_data[l];
    end
    o_unexp_free_en  = write_unexp_free_en || purge_unexp_free_r;
    o_unexp_free_ptr = unexp_free_ptr_r;
  end

  // context table updates
  assign state_wr_en = state_wr_r;
  assign state_wr_state = state_wr_state_r;
  assign state_wr_kind = state_wr_kind_r;
  assign entry_inc = at_write && (do_post_append_r || do_unexp_append_r);
  assign entry_dec = (at_write && (do_post_unlink_r || do_unexp_unlink_r)) || purge_entry_dec;
  // an enable writes the sequence in slot 1, in the cycle its state is written
  assign seq_wr_en = (at_write && do_post_append_r) || (at_walk && do_enable_r);
  assign seq_wr_data = do_enable_r ? s2_r.op.cookie : s2_seq_inc_r;
  assign scan_allow = at_late && run_ok && evt_room;

  brg_mctl_ctx #(
      .NUM_CTX       (NUM_CTX),
      .POSTED_ENTRIES(POSTED_ENTRIES),
      .UNEXP_ENTRIES (UNEXP_ENTRIES),
      .NUM_BUSY      (4)
  ) u_ctx (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .o_init_done(count_init_done),
      .o_state(ctx_state),
      .o_kind(ctx_kind),
      .i_state_wr_en(state_wr_en),
      .i_state_wr_ctx(CTX_IDX_W'(s2_r.op.ctx)),
      .i_state_wr_state(state_wr_state),
      .i_state_wr_kind(state_wr_kind),
      .o_has_entries(has_entries),
      .i_entry_inc(entry_inc),
      .i_entry_dec(entry_dec),
      .i_entry_ctx(purge_entry_dec ? purge_ctx : CTX_IDX_W'(s2_r.op.ctx)),
      .i_result_en(mres_valid_r && mres_count_r),
      .i_result_ctx(CTX_IDX_W'(s2_r.op.ctx)),
      .i_mdlv_valid(i_mdlv_valid),
      .i_mdlv(i_mdlv),
      .i_seq_rd_en(seq_rd_en),
      .i_seq_rd_ctx(CTX_IDX_W'(issue_rec.op.ctx)),
      .o_seq(seq_rd_data),
      .i_seq_wr_en(seq_wr_en),
      .i_seq_wr_ctx(CTX_IDX_W'(s2_r.op.ctx)),
      .i_seq_wr_data(seq_wr_data),
      .i_scan_read(at_walk),
      .i_scan_allow(scan_allow),
      .i_busy_valid({purge_busy, restart_valid, s2_valid_r, s1_valid_r}),
      .i_busy_ctx({purge_ctx, restart_ctx, CTX_IDX_W'(s2_r.op.ctx), CTX_IDX_W'(s1_r.op.ctx)}),
      .o_done_valid(done_valid),
      .o_done_ctx(done_ctx),
      .o_done_kind(done_kind),
      .i_peek_valid(i_ctx_peek_valid),
      .i_peek_ctx(i_ctx_peek_ctx),
      .i_peek_allow(!at_bins),
      .o_peek_done(o_ctx_peek_done),
      .o_peek(o_ctx_peek)
  );

  // pipeline advance
  always_comb begin
    s1_valid_nxt = s1_valid_r;
    if (at_bins) begin
      s1_valid_nxt = issue_fire && !abort;
    end
    if (at_write) begin
      s1_valid_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= s1_valid_nxt;
      if (at_write) begin
        s2_valid_r <= s1_valid_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (at_bins) begin
      s1_r <= issue_rec;
    end
    if (at_write) begin
      s2_r         <= s1_r;
      s2_pbin_r    <= s1_pbin_r;
      s2_ubin_r    <= s1_ubin_r;
      s2_seq_r     <= s1_seq_r;
      s2_seq_inc_r <= s1_seq_r + 1'b1;
    end
  end

  // store status
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_posted_free <= '0;
      o_unexp_free  <= '0;
    end else begin
      o_posted_free <= 14'(i_post_free_count);
      o_unexp_free  <= 14'(i_unexp_free_count);
    end
  end

  // configuration is not used by matching
  logic cfg_unused;
  assign cfg_unused = ^i_cfg;

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      at_write |-> !(i_post_walk_more || i_unexp_walk_more))
  else $error("brg_mctl: walk still running at the write slot");

  // the decision was taken from registers, so check it against the operation it follows
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue_fire |-> !(s2_valid_r && conflicts(
      issue_rec, s2_r
  )))
  else $error("brg_mctl: operation issued into the locks of stage 2");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_valid_r && s2_valid_r && s1_r.ctx_lock && s2_r.ctx_lock |-> s1_r.op.ctx != s2_r.op.ctx)
  else $error("brg_mctl: two operations of one context in flight");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_unexp_alloc_en |-> i_unexp_alloc_valid)
  else $error("brg_mctl: unexpected append without a free entry");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_post_alloc_en |-> i_post_place_valid[s2_r.op.index])
  else $error("brg_mctl: posted append without a free entry");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_post_alloc_en |-> (s2_r.op.mask != '0) == s2_r.op.index[1])
  else $error("brg_mctl: masked post appended outside the ANY_TAG and both-wildcards indexes");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_unexp_walk_start && (s1_r.op.index == 2'(LIST_AGE)) |-> s1_r.op.mask != '0)
  else $error("brg_mctl: age list walk without a mask");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(purge_post_free_r && (write_post_free_en || o_post_alloc_en)) &&
      !(purge_unexp_free_r && (write_unexp_free_en || o_unexp_alloc_en)))
  else $error("brg_mctl: purge free meets a free or an allocation of the operation");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write_post_free_en |-> post_free_ptr_r == write_post_free_ptr)
  else $error("brg_mctl: posted free pointer of the operation changed before its write");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write_unexp_free_en |-> unexp_free_ptr_r == write_unexp_free_ptr)
  else $error("brg_mctl: unexpected free pointer of the operation changed before its write");

endmodule
