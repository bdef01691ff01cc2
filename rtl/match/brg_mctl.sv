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
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    input  logic                                         i_run,
    input  cfg_t                                         i_cfg,
    output logic                                         o_init_done,
    // match requests from each ingress
    input  logic  [    NUM_PORTS-1:0]                    i_mreq_valid,
    input  mreq_t [    NUM_PORTS-1:0]                    i_mreq,
    output logic  [    NUM_PORTS-1:0]                    o_mreq_ready,
    // host receive command channel
    input  logic                                         i_cmd_tvalid,
    output logic                                         o_cmd_tready,
    input  logic  [       RCMD_W-1:0]                    i_cmd_tdata,
    // results to brg_eject, deliveries back
    output logic                                         o_mres_valid,
    output mres_t                                        o_mres,
    input  logic  [  NUM_STREAMS-1:0]                    i_mdlv_valid,
    input  mdlv_t [  NUM_STREAMS-1:0]                    i_mdlv,
    // flow resume to brg_ord_tbl (flow index already hashed)
    output logic                                         o_flow_resume_valid,
    output logic  [       FLOW_W-1:0]                    o_flow_resume_flow,
    output logic                                         o_flow_resume_repin,
    // posted store
    input  logic                                         i_post_init_done,
    output logic                                         o_post_bin_rd_en,
    output logic  [    NUM_INDEX-1:0][    BIN_IDX_W-1:0] o_post_bin_rd_bin,
    input  logic  [    NUM_INDEX-1:0][       PPTR_W-1:0] i_post_bin_head,
    input  logic  [    NUM_INDEX-1:0][       PPTR_W-1:0] i_post_bin_tail,
    input  logic  [    NUM_INDEX-1:0][        LEN_W-1:0] i_post_bin_len,
    output logic  [    NUM_INDEX-1:0]                    o_post_bin_wr_en,
    output logic  [    NUM_INDEX-1:0][    BIN_IDX_W-1:0] o_post_bin_wr_bin,
    output logic  [    NUM_INDEX-1:0][       PPTR_W-1:0] o_post_bin_wr_head,
    output logic  [    NUM_INDEX-1:0][       PPTR_W-1:0] o_post_bin_wr_tail,
    output logic  [    NUM_INDEX-1:0][        LEN_W-1:0] o_post_bin_wr_len,
    output logic                                         o_post_walk_start,
    output logic  [    NUM_INDEX-1:0]                    o_post_walk_mask,
    output logic                                         o_post_walk_window,
    output logic  [        CTX_W-1:0]                    o_post_walk_ctx,
    output logic  [       RANK_W-1:0]                    o_post_walk_rank,
    output logic  [        TAG_W-1:0]                    o_post_walk_tag,
    output logic                                         o_post_walk_by_cookie,
    output logic  [POST_COOKIE_W-1:0]                    o_post_walk_cookie,
    input  logic                                         i_post_walk_more,
    input  logic  [    NUM_INDEX-1:0]                    i_post_cand_found,
    input  logic  [    NUM_INDEX-1:0][       PPTR_W-1:0] i_post_cand_ptr,
    input  logic  [    NUM_INDEX-1:0][       PPTR_W-1:0] i_post_cand_prev,
    input  logic  [    NUM_INDEX-1:0][       PPTR_W-1:0] i_post_cand_next,
    input  logic  [    NUM_INDEX-1:0]                    i_post_cand_head,
    input  logic  [    NUM_INDEX-1:0]                    i_post_cand_tail,
    input  logic  [    NUM_INDEX-1:0][        SEQ_W-1:0] i_post_cand_seq,
    input  logic  [    NUM_INDEX-1:0][POST_COOKIE_W-1:0] i_post_cand_cookie,
    output logic                                         o_post_purge_rd_en,
    output logic  [       PPTR_W-1:0]                    o_post_purge_rd_ptr,
    input  logic  [        CTX_W-1:0]                    i_post_purge_ctx,
    input  logic  [       PPTR_W-1:0]                    i_post_purge_next,
    output logic                                         o_post_key_wr_en,
    output logic  [       PPTR_W-1:0]                    o_post_key_wr_ptr,
    output logic  [        CTX_W-1:0]                    o_post_key_wr_ctx,
    output logic  [       RANK_W-1:0]                    o_post_key_wr_rank,
    output logic  [        TAG_W-1:0]                    o_post_key_wr_tag,
    output logic  [        SEQ_W-1:0]                    o_post_key_wr_seq,
    output logic  [POST_COOKIE_W-1:0]                    o_post_key_wr_cookie,
    output logic                                         o_post_next_wr_en,
    output logic  [       PPTR_W-1:0]                    o_post_next_wr_ptr,
    output logic  [       PPTR_W-1:0]                    o_post_next_wr_data,
    input  logic  [    NUM_INDEX-1:0]                    i_post_place_valid,
    input  logic  [    NUM_INDEX-1:0][       PPTR_W-1:0] i_post_place_ptr,
    output logic                                         o_post_alloc_en,
    output logic  [       PPTR_W-1:0]                    o_post_alloc_ptr,
    output logic                                         o_post_free_en,
    output logic  [       PPTR_W-1:0]                    o_post_free_ptr,
    input  logic  [      PFREE_W-1:0]                    i_post_free_count,
    // unexpected store
    input  logic                                         i_unexp_init_done,
    output logic                                         o_unexp_bin_rd_en,
    output logic  [   NUM_HASHED-1:0][    BIN_IDX_W-1:0] o_unexp_bin_rd_bin,
    output logic  [    CTX_IDX_W-1:0]                    o_unexp_bin_rd_ctx,
    input  logic  [     NUM_LIST-1:0][       UPTR_W-1:0] i_unexp_bin_head,
    input  logic  [     NUM_LIST-1:0][       UPTR_W-1:0] i_unexp_bin_tail,
    input  logic  [     NUM_LIST-1:0][       ULEN_W-1:0] i_unexp_bin_len,
    output logic  [     NUM_LIST-1:0]                    o_unexp_bin_wr_en,
    output logic  [   NUM_HASHED-1:0][    BIN_IDX_W-1:0] o_unexp_bin_wr_bin,
    output logic  [    CTX_IDX_W-1:0]                    o_unexp_bin_wr_ctx,
    output logic  [     NUM_LIST-1:0][       UPTR_W-1:0] o_unexp_bin_wr_head,
    output logic  [     NUM_LIST-1:0][       UPTR_W-1:0] o_unexp_bin_wr_tail,
    output logic  [     NUM_LIST-1:0][       ULEN_W-1:0] o_unexp_bin_wr_len,
    output logic                                         o_unexp_walk_start,
    output logic  [              1:0]                    o_unexp_walk_list,
    output logic                                         o_unexp_walk_window,
    output logic  [        CTX_W-1:0]                    o_unexp_walk_ctx,
    output logic  [       RANK_W-1:0]                    o_unexp_walk_rank,
    output logic  [        TAG_W-1:0]                    o_unexp_walk_tag,
    output logic                                         o_unexp_walk_any_src,
    output logic                                         o_unexp_walk_any_tag,
    input  logic                                         i_unexp_walk_more,
    input  logic                                         i_unexp_cand_found,
    input  logic  [       UPTR_W-1:0]                    i_unexp_cand_ptr,
    input  logic  [        CTX_W-1:0]                    i_unexp_cand_ctx,
    input  logic  [       RANK_W-1:0]                    i_unexp_cand_rank,
    input  logic  [        TAG_W-1:0]                    i_unexp_cand_tag,
    input  logic  [     HANDLE_W-1:0]                    i_unexp_cand_stamp,
    input  logic  [     NUM_LIST-1:0][       UPTR_W-1:0] i_unexp_cand_prev,
    input  logic  [     NUM_LIST-1:0][       UPTR_W-1:0] i_unexp_cand_next,
    output logic                                         o_unexp_purge_rd_en,
    output logic  [       UPTR_W-1:0]                    o_unexp_purge_rd_ptr,
    input  logic  [        CTX_W-1:0]                    i_unexp_purge_ctx,
    input  logic  [       RANK_W-1:0]                    i_unexp_purge_rank,
    input  logic  [        TAG_W-1:0]                    i_unexp_purge_tag,
    input  logic  [     NUM_LIST-1:0][       UPTR_W-1:0] i_unexp_purge_prev,
    input  logic  [     NUM_LIST-1:0][       UPTR_W-1:0] i_unexp_purge_next,
    output logic                                         o_unexp_key_wr_en,
    output logic  [       UPTR_W-1:0]                    o_unexp_key_wr_ptr,
    output logic  [        CTX_W-1:0]                    o_unexp_key_wr_ctx,
    output logic  [       RANK_W-1:0]                    o_unexp_key_wr_rank,
    output logic  [        TAG_W-1:0]                    o_unexp_key_wr_tag,
    output logic  [     HANDLE_W-1:0]                    o_unexp_key_wr_stamp,
    output logic  [     NUM_LIST-1:0]                    o_unexp_prev_wr_en,
    output logic  [     NUM_LIST-1:0][       UPTR_W-1:0] o_unexp_prev_wr_ptr,
    output logic  [     NUM_LIST-1:0][       UPTR_W-1:0] o_unexp_prev_wr_data,
    output logic  [     NUM_LIST-1:0]                    o_unexp_next_wr_en,
    output logic  [     NUM_LIST-1:0][       UPTR_W-1:0] o_unexp_next_wr_ptr,
    output logic  [     NUM_LIST-1:0][       UPTR_W-1:0] o_unexp_next_wr_data,
    input  logic                                         i_unexp_alloc_valid,
    input  logic  [       UPTR_W-1:0]                    i_unexp_alloc_ptr,
    output logic                                         o_unexp_alloc_en,
    output logic                                         o_unexp_free_en,
    output logic  [       UPTR_W-1:0]                    o_unexp_free_ptr,
    input  logic  [       ULEN_W-1:0]                    i_unexp_free_count,
    // events and status
    output logic                                         o_evt_valid,
    output evt_t                                         o_evt,
    input  logic                                         i_evt_ready,
    output logic  [             13:0]                    o_posted_free,
    output logic  [             13:0]                    o_unexp_free
);

  localparam int EVT_DEPTH = 8;
  localparam int EVT_COUNT_W = $clog2(EVT_DEPTH + 1);
  // room for the event pushed now and two events each from two operations
  localparam logic [EVT_COUNT_W-1:0] EVT_ISSUE_LIMIT = EVT_COUNT_W'(EVT_DEPTH - 5);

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
  logic run_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r <= 1'b0;
    end else begin
      init_done_r <= i_post_init_done && i_unexp_init_done;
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

  // purge
  logic purge_lock_valid;
  issue_t purge_lock;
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
  logic [EVT_COUNT_W-1:0] evt_count;
  logic issue_slot;
  logic issue_fire;
  issue_t issue_rec;
  logic restart_valid;
  logic [CTX_IDX_W-1:0] restart_ctx;
  logic abort;

  assign issue_slot = at_write && run_ok && (evt_count <= EVT_ISSUE_LIMIT);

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
      .i_abort            (abort),
      .i_abort_op         (s1_r.op),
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

  assign o_post_bin_rd_en = (at_bins && s1_valid_r && s1_r.probe) || purge_post_bin_rd_en;
  always_comb begin
    for (int i = 0; i < NUM_INDEX; i++) begin
      o_post_bin_rd_bin[i] = purge_post_bin_rd_en ? purge_post_bin_rd_bin : BIN_IDX_W'(s1_r.bin[i]);
    end
  end

  assign seq_rd_en = at_bins && s1_valid_r && s1_r.probe;

  assign o_post_walk_start = at_walk && s1_valid_r && s1_r.probe &&
      ((s1_r.op.kind == OP_MSG) || (s1_r.op.kind == OP_CANCEL));
  assign o_post_walk_mask = (s1_r.op.kind == OP_CANCEL) ? NUM_INDEX'(1) << s1_r.op.index : '1;
  assign o_post_walk_by_cookie = (s1_r.op.kind == OP_CANCEL);
  assign o_post_walk_cookie = s1_r.op.cookie;
  assign o_post_walk_window = at_walk || (phase_r == PHASE_STRETCH);
  assign o_post_walk_ctx = s1_r.op.ctx;
  assign o_post_walk_rank = s1_r.op.rank;
  assign o_post_walk_tag = s1_r.op.tag;

  assign o_unexp_walk_start = at_walk && s1_valid_r && s1_r.probe && (s1_r.op.kind == OP_POST);
  assign o_unexp_walk_list = s1_r.op.index;
  assign o_unexp_walk_window = o_post_walk_window;
  assign o_unexp_walk_ctx = s1_r.op.ctx;
  assign o_unexp_walk_rank = s1_r.op.rank;
  assign o_unexp_walk_tag = s1_r.op.tag;
  assign o_unexp_walk_any_src = s1_r.op.index[0];
  assign o_unexp_walk_any_tag = s1_r.op.index[1];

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
  logic [NUM_INDEX-1:0] pick_found;
  logic [NUM_INDEX-1:0] pick_win;
  logic [NUM_INDEX-1:0][NUM_INDEX-1:0] pick_older;
  logic pick_any;
  logic [1:0] pick_idx;
  logic [NUM_HASHED-1:0][BIN_IDX_W-1:0] late_bin;
  logic unexp_hit;
  logic s2_decide;

  assign s2_decide = at_bins && s2_valid_r;
  assign pick_found = (s2_r.probe && ((s2_r.op.kind == OP_MSG) || (s2_r.op.kind == OP_CANCEL))) ?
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
  assign unexp_hit = s2_r.probe && (s2_r.op.kind == OP_POST) && i_unexp_cand_found;

  assign late_bin[IDX_EXACT] = BIN_IDX_W'(bin_exact(
      i_unexp_cand_ctx, i_unexp_cand_rank, i_unexp_cand_tag
  ));
  assign late_bin[IDX_CTX_TAG] = BIN_IDX_W'(bin_ctx_tag(i_unexp_cand_ctx, i_unexp_cand_tag));
  assign late_bin[IDX_CTX_RANK] = BIN_IDX_W'(bin_ctx_rank(i_unexp_cand_ctx, i_unexp_cand_rank));

  // late locks of a post that found a header
  // The younger operation in stage 1 has only read so far. If it holds one of
  // the header's bins it drops out and is issued again after this unlink.
  always_comb begin
    abort = 1'b0;
    if (s2_decide && unexp_hit && s1_valid_r) begin
      for (int l = 0; l < NUM_HASHED; l++) begin
        if (s1_r.ulock[l] && (BIN_IDX_W'(s1_r.bin[l]) == late_bin[l])) begin
          abort = 1'b1;
        end
      end
    end
  end

  // outcome registers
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
  logic evt0_valid_r;
  evt_t evt0_r;
  logic evt1_valid_r;
  evt_t evt1_r;
  logic mres_valid_r;
  mres_t mres_r;
  logic mres_count_r;
  logic state_wr_r;
  ctx_state_e state_wr_state_r;
  purge_kind_e state_wr_kind_r;
  logic [HANDLE_W-1:0] stamp_r;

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

  always_comb begin
    unexp_chain_full = 1'b0;
    for (int l = 0; l < NUM_HASHED; l++) begin
      if (32'(s2_ubin_r[l].len) >= CHAIN_LIMIT) begin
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
    mres.port          = s2_r.op.port;
    mres.ticket        = s2_r.op.ticket;
    state_wr           = 1'b0;
    state_wr_state_nxt = CTX_PURGING;
    state_wr_kind_nxt  = PURGE_HANDOFF;
    unique case (s2_r.op.kind)
      OP_MSG: begin
        mres_valid = 1'b1;
        if (!s2_r.probe) begin
          if (!s2_r.in_range || (s2_r.state == CTX_DISABLED) ||
              ((s2_r.state == CTX_PURGING) && (s2_r.purge == PURGE_DISABLE))) begin
            mres.status = MST_NOT_MATCHED;
          end else begin
            mres.status = MST_HANDED_OFF;
          end
        end else if (pick_any) begin
          do_post_unlink = 1'b1;
          mres.status = MST_MATCHED;
          mres.handle = i_post_cand_cookie[pick_idx];
        end else if (unexp_chain_full || !i_unexp_alloc_valid) begin
          mres.status = MST_HANDED_OFF;
          state_wr = 1'b1;
          evt0_valid = 1'b1;
          evt0 = handoff_event(s2_r.op.ctx, unexp_chain_full ? HOFF_CHAIN : HOFF_UNEXP);
        end else begin
          do_unexp_append = 1'b1;
          mres.status = MST_UNEXPECTED;
          mres.handle = stamp_r;
        end
      end
      OP_POST: begin
        if (!s2_r.probe) begin
          evt0_valid = 1'b1;
          evt0 = ctx_event(EVT_POST_REJECTED, s2_r.op.ctx, s2_r.op.cookie, '0);
        end else if (unexp_hit) begin
          do_unexp_unlink = 1'b1;
          evt0_valid = 1'b1;
          evt0 = ctx_event(EVT_MATCH, s2_r.op.ctx, s2_r.op.cookie, i_unexp_cand_stamp);
        end else if ((32'(s2_pbin_r[s2_r.op.index].len) >= CHAIN_LIMIT) ||
                     !i_post_place_valid[s2_r.op.index]) begin
          state_wr = 1'b1;
          evt0_valid = 1'b1;
          evt0 = handoff_event(s2_r.op.ctx,
                               i_post_place_valid[s2_r.op.index] ? HOFF_CHAIN : HOFF_POSTED);
          evt1_valid = 1'b1;
          evt1 = ctx_event(EVT_POST_REJECTED, s2_r.op.ctx, s2_r.op.cookie, '0);
        end else begin
          do_post_append = 1'b1;
        end
      end
      OP_CANCEL: begin
        evt0_valid = 1'b1;
        if (s2_r.probe && pick_any) begin
          do_post_unlink = 1'b1;
          evt0 = ctx_event(EVT_CANCEL_DONE, s2_r.op.ctx, s2_r.op.cookie, '0);
        end else begin
          evt0 = ctx_event(EVT_CANCEL_MISS, s2_r.op.ctx, s2_r.op.cookie, '0);
        end
      end
      OP_RESUME: begin
        if (s2_r.in_range && (s2_r.state == CTX_SOFTWARE)) begin
          state_wr = 1'b1;
          state_wr_state_nxt = CTX_PURGING;
          state_wr_kind_nxt = PURGE_RESUME;
        end else begin
          evt0_valid = 1'b1;
          evt0 = error_event(ERR_CTX_STATE, s2_r.op);
        end
      end
      OP_ENABLE: begin
        if (s2_r.in_range && (s2_r.state == CTX_DISABLED)) begin
          do_enable = 1'b1;
          state_wr = 1'b1;
          state_wr_state_nxt = CTX_ACTIVE;
          state_wr_kind_nxt = PURGE_DISABLE;
        end else begin
          evt0_valid = 1'b1;
          evt0 = error_event(ERR_CTX_STATE, s2_r.op);
        end
      end
      OP_DISABLE: begin
        if (s2_r.in_range && ((s2_r.state == CTX_ACTIVE) || (s2_r.state == CTX_SOFTWARE))) begin
          state_wr = 1'b1;
          state_wr_state_nxt = CTX_PURGING;
          state_wr_kind_nxt = PURGE_DISABLE;
        end else begin
          evt0_valid = 1'b1;
          evt0 = error_event(ERR_CTX_STATE, s2_r.op);
        end
      end
      default: begin
        evt0_valid = 1'b1;
        evt0 = error_event(ERR_BAD_COMMAND, s2_r.op);
      end
    endcase
  end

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
    end else begin
      mres_valid_r <= 1'b0;
      state_wr_r   <= 1'b0;
      if (at_walk) begin
        evt0_valid_r <= 1'b0;
      end
      if (at_write) begin
        do_post_unlink_r  <= 1'b0;
        do_post_append_r  <= 1'b0;
        do_unexp_append_r <= 1'b0;
        do_unexp_unlink_r <= 1'b0;
        do_enable_r       <= 1'b0;
        evt1_valid_r      <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_decide) begin
      evt0_r           <= evt0;
      evt1_r           <= evt1;
      mres_r           <= mres;
      mres_count_r     <= s2_r.in_range;
      state_wr_state_r <= state_wr_state_nxt;
      state_wr_kind_r  <= state_wr_kind_nxt;
      win_idx_r        <= pick_idx;
      win_ptr_r        <= i_post_cand_ptr[pick_idx];
      win_prev_r       <= i_post_cand_prev[pick_idx];
      win_next_r       <= i_post_cand_next[pick_idx];
      win_head_r       <= i_post_cand_head[pick_idx];
      win_tail_r       <= i_post_cand_tail[pick_idx];
      x_ptr_r          <= i_unexp_cand_ptr;
      x_prev_r         <= i_unexp_cand_prev;
      x_next_r         <= i_unexp_cand_next;
      x_bin_r          <= late_bin;
      x_ctx_r          <= CTX_IDX_W'(i_unexp_cand_ctx);
    end
    if (at_late) begin
      for (int l = 0; l < NUM_LIST; l++) begin
        x_ubin_r[l] <= ubin_t'{
            head: i_unexp_bin_head[l],
            tail: i_unexp_bin_tail[l],
            len: i_unexp_bin_len[l]
        };
      end
    end
  end

  assign o_mres_valid = mres_valid_r;
  assign o_mres = mres_r;

  // stage 2, second cycle: late bin read of the header's lists
  assign late_read = at_walk && do_unexp_unlink_r;

  assign o_unexp_bin_rd_en = (at_bins && s1_valid_r && s1_r.probe) || late_read ||
      purge_unexp_bin_rd_en;
  always_comb begin
    for (int l = 0; l < NUM_HASHED; l++) begin
      o_unexp_bin_rd_bin[l] = purge_unexp_bin_rd_en ? purge_unexp_bin_rd_bin[l] :
          late_read ? x_bin_r[l] : BIN_IDX_W'(s1_r.bin[l]);
    end
  end
  assign o_unexp_bin_rd_ctx = purge_unexp_bin_rd_en ? purge_ctx :
      late_read ? x_ctx_r : CTX_IDX_W'(s1_r.op.ctx);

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
    o_post_free_en = write_post_free_en || purge_post_free_en;
    o_post_free_ptr = purge_post_free_en ? purge_post_free_ptr : write_post_free_ptr;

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
    o_unexp_free_en  = write_unexp_free_en || purge_unexp_free_en;
    o_unexp_free_ptr = purge_unexp_free_en ? purge_unexp_free_ptr : write_unexp_free_ptr;
  end

  // arrival stamps
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stamp_r <= '0;
    end else if (at_write && do_unexp_append_r) begin
      stamp_r <= stamp_r + 1'b1;
    end
  end

  // context table updates
  assign state_wr_en = state_wr_r;
  assign state_wr_state = state_wr_state_r;
  assign state_wr_kind = state_wr_kind_r;
  assign entry_inc = at_write && (do_post_append_r || do_unexp_append_r);
  assign entry_dec = (at_write && (do_post_unlink_r || do_unexp_unlink_r)) || purge_entry_dec;
  assign seq_wr_en = at_write && (do_post_append_r || do_enable_r);
  assign seq_wr_data = do_enable_r ? s2_r.op.cookie : s2_seq_r + 1'b1;
  assign scan_allow = at_bins && run_ok && (evt_count <= EVT_ISSUE_LIMIT);

  brg_mctl_ctx #(
      .NUM_CTX       (NUM_CTX),
      .POSTED_ENTRIES(POSTED_ENTRIES),
      .UNEXP_ENTRIES (UNEXP_ENTRIES),
      .NUM_BUSY      (4)
  ) u_ctx (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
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
      .i_seq_rd_ctx(CTX_IDX_W'(s1_r.op.ctx)),
      .o_seq(seq_rd_data),
      .i_seq_wr_en(seq_wr_en),
      .i_seq_wr_ctx(CTX_IDX_W'(s2_r.op.ctx)),
      .i_seq_wr_data(seq_wr_data),
      .i_scan_allow(scan_allow),
      .i_busy_valid({purge_busy, restart_valid, s2_valid_r, s1_valid_r}),
      .i_busy_ctx({purge_ctx, restart_ctx, CTX_IDX_W'(s2_r.op.ctx), CTX_IDX_W'(s1_r.op.ctx)}),
      .o_done_valid(done_valid),
      .o_done_ctx(done_ctx),
      .o_done_kind(done_kind)
  );

  // pipeline advance
  always_comb begin
    s1_valid_nxt = s1_valid_r;
    if (abort) begin
      s1_valid_nxt = 1'b0;
    end
    if (at_write) begin
      s1_valid_nxt = issue_fire;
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
    if (at_write) begin
      s1_r      <= issue_rec;
      s2_r      <= s1_r;
      s2_pbin_r <= s1_pbin_r;
      s2_ubin_r <= s1_ubin_r;
      s2_seq_r  <= s1_seq_r;
    end
  end

  // events
  logic evt_push;
  evt_t evt_push_data;
  logic evt_push_ready;

  always_comb begin
    evt_push = 1'b0;
    evt_push_data = '0;
    if (at_walk && evt0_valid_r) begin
      evt_push = 1'b1;
      evt_push_data = evt0_r;
    end else if (at_write && evt1_valid_r) begin
      evt_push = 1'b1;
      evt_push_data = evt1_r;
    end else if (done_valid) begin
      evt_push = 1'b1;
      unique case (done_kind)
        PURGE_DISABLE: evt_push_data = ctx_event(EVT_DISABLE_DONE, CTX_W'(done_ctx), '0, '0);
        PURGE_HANDOFF: evt_push_data = ctx_event(EVT_HANDOFF_DONE, CTX_W'(done_ctx), '0, '0);
        default: evt_push_data = ctx_event(EVT_RESUME_DONE, CTX_W'(done_ctx), '0, '0);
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) evt_push |-> evt_push_ready)
  else $error("brg_mctl: event pushed into a full queue");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      at_write |-> !(i_post_walk_more || i_unexp_walk_more))
  else $error("brg_mctl: walk still running at the write slot");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_valid_r && s2_valid_r && s1_r.ctx_lock && s2_r.ctx_lock |-> s1_r.op.ctx != s2_r.op.ctx)
  else $error("brg_mctl: two operations of one context in flight");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_unexp_alloc_en |-> i_unexp_alloc_valid)
  else $error("brg_mctl: unexpected append without a free entry");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_post_alloc_en |-> i_post_place_valid[s2_r.op.index])
  else $error("brg_mctl: posted append without a free entry");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(pick_win))
  else $error("brg_mctl: two oldest posted candidates");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_wr_en |-> s2_valid_r)
  else $error("brg_mctl: context state written without an operation");

endmodule
