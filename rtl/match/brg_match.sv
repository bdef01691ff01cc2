module brg_match
  import brg_pkg::*;
  import brg_match_pkg::*;
#(
    parameter  int NUM_PORTS      = brg_pkg::NUM_PORTS,
    parameter  int NUM_CTX        = brg_pkg::NUM_CTX,
    parameter  int POSTED_ENTRIES = brg_pkg::POSTED_ENTRIES,
    parameter  int UNEXP_ENTRIES  = brg_pkg::UNEXP_ENTRIES,
    parameter  int MATCH_BINS     = brg_pkg::MATCH_BINS,
    parameter  int CHAIN_LIMIT    = brg_pkg::CHAIN_LIMIT,
    parameter  int AGE_WALK_LIMIT = brg_pkg::AGE_WALK_LIMIT,
    localparam int BANK_ENTRIES   = POSTED_ENTRIES / NUM_INDEX,
    localparam int PPTR_W         = 2 + ((BANK_ENTRIES > 1) ? $clog2(BANK_ENTRIES) : 1),
    localparam int UPTR_W         = (UNEXP_ENTRIES > 1) ? $clog2(UNEXP_ENTRIES) : 1,
    localparam int BIN_IDX_W      = (MATCH_BINS > 1) ? $clog2(MATCH_BINS) : 1,
    localparam int CTX_IDX_W      = (NUM_CTX > 1) ? $clog2(NUM_CTX) : 1,
    localparam int LEN_W          = $clog2(CHAIN_LIMIT + 1),
    localparam int ULEN_W         = $clog2(UNEXP_ENTRIES + 1),
    localparam int PFREE_W        = $clog2(POSTED_ENTRIES + 1)
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_run,
    input  cfg_t                        i_cfg,
    output logic                        o_init_done,
    input  logic      [  NUM_PORTS-1:0] i_mreq_valid,
    input  mreq_t     [  NUM_PORTS-1:0] i_mreq,
    output logic      [  NUM_PORTS-1:0] o_mreq_ready,
    input  logic                        i_cmd_tvalid,
    output logic                        o_cmd_tready,
    input  logic      [     RCMD_W-1:0] i_cmd_tdata,
    output logic                        o_mres_valid,
    output mres_t                       o_mres,
    input  logic      [NUM_STREAMS-1:0] i_mdlv_valid,
    input  mdlv_t     [NUM_STREAMS-1:0] i_mdlv,
    output logic                        o_flow_resume_valid,
    output logic      [     FLOW_W-1:0] o_flow_resume_flow,
    output logic                        o_flow_resume_repin,
    output logic                        o_evt_valid,
    output evt_t                        o_evt,
    input  logic                        i_evt_ready,
    output logic      [           13:0] o_posted_free,
    output logic      [           13:0] o_unexp_free,
    output logic                        o_ctx_cnt_valid,
    output ctx_cnt_t                    o_ctx_cnt,
    input  logic                        i_ctx_peek_valid,
    input  logic      [  CTX_IDX_W-1:0] i_ctx_peek_ctx,
    output logic                        o_ctx_peek_done,
    output ctx_peek_t                   o_ctx_peek
);

  // posted store
  logic post_init_done;
  logic post_bin_rd_en;
  logic [NUM_INDEX-1:0][BIN_IDX_W-1:0] post_bin_rd_bin;
  logic [NUM_INDEX-1:0][PPTR_W-1:0] post_bin_head;
  logic [NUM_INDEX-1:0][PPTR_W-1:0] post_bin_tail;
  logic [NUM_INDEX-1:0][LEN_W-1:0] post_bin_len;
  logic [NUM_INDEX-1:0] post_bin_wr_en;
  logic [NUM_INDEX-1:0][BIN_IDX_W-1:0] post_bin_wr_bin;
  logic [NUM_INDEX-1:0][PPTR_W-1:0] post_bin_wr_head;
  logic [NUM_INDEX-1:0][PPTR_W-1:0] post_bin_wr_tail;
  logic [NUM_INDEX-1:0][LEN_W-1:0] post_bin_wr_len;
  logic post_walk_start;
  logic [NUM_INDEX-1:0] post_walk_mask;
  logic post_walk_window;
  logic [CTX_W-1:0] post_walk_ctx;
  logic [RANK_W-1:0] post_walk_rank;
  logic [TAG_W-1:0] post_walk_tag;
  logic [TAG_W-1:0] post_walk_tag_mask;
  logic post_purge_rd_en;
  logic [PPTR_W-1:0] post_purge_rd_ptr;
  logic [CTX_W-1:0] post_purge_ctx;
  logic [PPTR_W-1:0] post_purge_next;
  logic unexp_purge_rd_en;
  logic [UPTR_W-1:0] unexp_purge_rd_ptr;
  logic [CTX_W-1:0] unexp_purge_ctx;
  logic [RANK_W-1:0] unexp_purge_rank;
  logic [TAG_W-1:0] unexp_purge_tag;
  logic [NUM_LIST-1:0][UPTR_W-1:0] unexp_purge_prev;
  logic [NUM_LIST-1:0][UPTR_W-1:0] unexp_purge_next;
  logic post_walk_by_cookie;
  logic [POST_COOKIE_W-1:0] post_walk_cookie;
  logic post_walk_more;
  logic [NUM_INDEX-1:0] post_cand_found;
  logic [NUM_INDEX-1:0][PPTR_W-1:0] post_cand_ptr;
  logic [NUM_INDEX-1:0][PPTR_W-1:0] post_cand_prev;
  logic [NUM_INDEX-1:0][PPTR_W-1:0] post_cand_next;
  logic [NUM_INDEX-1:0] post_cand_head;
  logic [NUM_INDEX-1:0] post_cand_tail;
  logic [NUM_INDEX-1:0][SEQ_W-1:0] post_cand_seq;
  logic [NUM_INDEX-1:0][POST_COOKIE_W-1:0] post_cand_cookie;
  logic post_key_wr_en;
  logic [PPTR_W-1:0] post_key_wr_ptr;
  logic [CTX_W-1:0] post_key_wr_ctx;
  logic [RANK_W-1:0] post_key_wr_rank;
  logic [TAG_W-1:0] post_key_wr_tag;
  logic [TAG_W-1:0] post_key_wr_mask;
  logic [SEQ_W-1:0] post_key_wr_seq;
  logic [POST_COOKIE_W-1:0] post_key_wr_cookie;
  logic post_next_wr_en;
  logic [PPTR_W-1:0] post_next_wr_ptr;
  logic [PPTR_W-1:0] post_next_wr_data;
  logic [NUM_INDEX-1:0] post_place_valid;
  logic [NUM_INDEX-1:0][PPTR_W-1:0] post_place_ptr;
  logic post_alloc_en;
  logic [PPTR_W-1:0] post_alloc_ptr;
  logic post_free_en;
  logic [PPTR_W-1:0] post_free_ptr;
  logic [PFREE_W-1:0] post_free_count;

  // unexpected store
  logic unexp_init_done;
  logic unexp_bin_rd_en;
  logic [NUM_HASHED-1:0][BIN_IDX_W-1:0] unexp_bin_rd_bin;
  logic [CTX_IDX_W-1:0] unexp_bin_rd_ctx;
  logic [NUM_LIST-1:0][UPTR_W-1:0] unexp_bin_head;
  logic [NUM_LIST-1:0][UPTR_W-1:0] unexp_bin_tail;
  logic [NUM_LIST-1:0][ULEN_W-1:0] unexp_bin_len;
  logic [NUM_LIST-1:0] unexp_bin_wr_en;
  logic [NUM_HASHED-1:0][BIN_IDX_W-1:0] unexp_bin_wr_bin;
  logic [CTX_IDX_W-1:0] unexp_bin_wr_ctx;
  logic [NUM_LIST-1:0][UPTR_W-1:0] unexp_bin_wr_head;
  logic [NUM_LIST-1:0][UPTR_W-1:0] unexp_bin_wr_tail;
  logic [NUM_LIST-1:0][ULEN_W-1:0] unexp_bin_wr_len;
  logic unexp_walk_start;
  logic [1:0] unexp_walk_list;
  logic unexp_walk_window;
  logic [CTX_W-1:0] unexp_walk_ctx;
  logic [RANK_W-1:0] unexp_walk_rank;
  logic [TAG_W-1:0] unexp_walk_tag;
  logic unexp_walk_any_src;
  logic [TAG_W-1:0] unexp_walk_mask;
  logic unexp_walk_more;
  logic unexp_walk_over;
  logic unexp_cand_found;
  logic [UPTR_W-1:0] unexp_cand_ptr;
  logic [CTX_W-1:0] unexp_cand_ctx;
  logic [RANK_W-1:0] unexp_cand_rank;
  logic [TAG_W-1:0] unexp_cand_tag;
  logic [HANDLE_W-1:0] unexp_cand_stamp;
  logic [NUM_LIST-1:0][UPTR_W-1:0] unexp_cand_prev;
  logic [NUM_LIST-1:0][UPTR_W-1:0] unexp_cand_next;
  logic unexp_key_wr_en;
  logic [UPTR_W-1:0] unexp_key_wr_ptr;
  logic [CTX_W-1:0] unexp_key_wr_ctx;
  logic [RANK_W-1:0] unexp_key_wr_rank;
  logic [TAG_W-1:0] unexp_key_wr_tag;
  logic [HANDLE_W-1:0] unexp_key_wr_stamp;
  logic [NUM_LIST-1:0] unexp_prev_wr_en;
  logic [NUM_LIST-1:0][UPTR_W-1:0] unexp_prev_wr_ptr;
  logic [NUM_LIST-1:0][UPTR_W-1:0] unexp_prev_wr_data;
  logic [NUM_LIST-1:0] unexp_next_wr_en;
  logic [NUM_LIST-1:0][UPTR_W-1:0] unexp_next_wr_ptr;
  logic [NUM_LIST-1:0][UPTR_W-1:0] unexp_next_wr_data;
  logic unexp_alloc_valid;
  logic [UPTR_W-1:0] unexp_alloc_ptr;
  logic unexp_alloc_en;
  logic unexp_free_en;
  logic [UPTR_W-1:0] unexp_free_ptr;
  logic [ULEN_W-1:0] unexp_free_count;

  brg_mctl #(
      .NUM_PORTS     (NUM_PORTS),
      .NUM_CTX       (NUM_CTX),
      .POSTED_ENTRIES(POSTED_ENTRIES),
      .UNEXP_ENTRIES (UNEXP_ENTRIES),
      .MATCH_BINS    (MATCH_BINS),
      .CHAIN_LIMIT   (CHAIN_LIMIT)
  ) u_mctl (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_run                (i_run),
      .i_cfg                (i_cfg),
      .o_init_done          (o_init_done),
      .i_mreq_valid         (i_mreq_valid),
      .i_mreq               (i_mreq),
      .o_mreq_ready         (o_mreq_ready),
      .i_cmd_tvalid         (i_cmd_tvalid),
      .o_cmd_tready         (o_cmd_tready),
      .i_cmd_tdata          (i_cmd_tdata),
      .o_mres_valid         (o_mres_valid),
      .o_mres               (o_mres),
      .i_mdlv_valid         (i_mdlv_valid),
      .i_mdlv               (i_mdlv),
      .o_flow_resume_valid  (o_flow_resume_valid),
      .o_flow_resume_flow   (o_flow_resume_flow),
      .o_flow_resume_repin  (o_flow_resume_repin),
      .i_post_init_done     (post_init_done),
      .o_post_bin_rd_en     (post_bin_rd_en),
      .o_post_bin_rd_bin    (post_bin_rd_bin),
      .i_post_bin_head      (post_bin_head),
      .i_post_bin_tail      (post_bin_tail),
      .i_post_bin_len       (post_bin_len),
      .o_post_bin_wr_en     (post_bin_wr_en),
      .o_post_bin_wr_bin    (post_bin_wr_bin),
      .o_post_bin_wr_head   (post_bin_wr_head),
      .o_post_bin_wr_tail   (post_bin_wr_tail),
      .o_post_bin_wr_len    (post_bin_wr_len),
      .o_post_walk_start    (post_walk_start),
      .o_post_walk_mask     (post_walk_mask),
      .o_post_walk_window   (post_walk_window),
      .o_post_walk_ctx      (post_walk_ctx),
      .o_post_walk_rank     (post_walk_rank),
      .o_post_walk_tag      (post_walk_tag),
      .o_post_walk_tag_mask (post_walk_tag_mask),
      .o_post_walk_by_cookie(post_walk_by_cookie),
      .o_post_walk_cookie   (post_walk_cookie),
      .i_post_walk_more     (post_walk_more),
      .i_post_cand_found    (post_cand_found),
      .i_post_cand_ptr      (post_cand_ptr),
      .i_post_cand_prev     (post_cand_prev),
      .i_post_cand_next     (post_cand_next),
      .i_post_cand_head     (post_cand_head),
      .i_post_cand_tail     (post_cand_tail),
      .i_post_cand_seq      (post_cand_seq),
      .i_post_cand_cookie   (post_cand_cookie),
      .o_post_purge_rd_en   (post_purge_rd_en),
      .o_post_purge_rd_ptr  (post_purge_rd_ptr),
      .i_post_purge_ctx     (post_purge_ctx),
      .i_post_purge_next    (post_purge_next),
      .o_post_key_wr_en     (post_key_wr_en),
      .o_post_key_wr_ptr    (post_key_wr_ptr),
      .o_post_key_wr_ctx    (post_key_wr_ctx),
      .o_post_key_wr_rank   (post_key_wr_rank),
      .o_post_key_wr_tag    (post_key_wr_tag),
      .o_post_key_wr_mask   (post_key_wr_mask),
      .o_post_key_wr_seq    (post_key_wr_seq),
      .o_post_key_wr_cookie (post_key_wr_cookie),
      .o_post_next_wr_en    (post_next_wr_en),
      .o_post_next_wr_ptr   (post_next_wr_ptr),
      .o_post_next_wr_data  (post_next_wr_data),
      .i_post_place_valid   (post_place_valid),
      .i_post_place_ptr     (post_place_ptr),
      .o_post_alloc_en      (post_alloc_en),
      .o_post_alloc_ptr     (post_alloc_ptr),
      .o_post_free_en       (post_free_en),
      .o_post_free_ptr      (post_free_ptr),
      .i_post_free_count    (post_free_count),
      .i_unexp_init_done    (unexp_init_done),
      .o_unexp_bin_rd_en    (unexp_bin_rd_en),
      .o_unexp_bin_rd_bin   (unexp_bin_rd_bin),
      .o_unexp_bin_rd_ctx   (unexp_bin_rd_ctx),
      .i_unexp_bin_head     (unexp_bin_head),
      .i_unexp_bin_tail     (unexp_bin_tail),
      .i_unexp_bin_len      (unexp_bin_len),
      .o_unexp_bin_wr_en    (unexp_bin_wr_en),
      .o_unexp_bin_wr_bin   (unexp_bin_wr_bin),
      .o_unexp_bin_wr_ctx   (unexp_bin_wr_ctx),
      .o_unexp_bin_wr_head  (unexp_bin_wr_head),
      .o_unexp_bin_wr_tail  (unexp_bin_wr_tail),
      .o_unexp_bin_wr_len   (unexp_bin_wr_len),
      .o_unexp_walk_start   (unexp_walk_start),
      .o_unexp_walk_list    (unexp_walk_list),
      .o_unexp_walk_window  (unexp_walk_window),
      .o_unexp_walk_ctx     (unexp_walk_ctx),
      .o_unexp_walk_rank    (unexp_walk_rank),
      .o_unexp_walk_tag     (unexp_walk_tag),
      .o_unexp_walk_any_src (unexp_walk_any_src),
      .o_unexp_walk_mask    (unexp_walk_mask),
      .i_unexp_walk_more    (unexp_walk_more),
      .i_unexp_walk_over    (unexp_walk_over),
      .i_unexp_cand_found   (unexp_cand_found),
      .i_unexp_cand_ptr     (unexp_cand_ptr),
      .i_unexp_cand_ctx     (unexp_cand_ctx),
      .i_unexp_cand_rank    (unexp_cand_rank),
      .i_unexp_cand_tag     (unexp_cand_tag),
      .i_unexp_cand_stamp   (unexp_cand_stamp),
      .i_unexp_cand_prev    (unexp_cand_prev),
      .i_unexp_cand_next    (unexp_cand_next),
      .o_unexp_purge_rd_en  (unexp_purge_rd_en),
      .o_unexp_purge_rd_ptr (unexp_purge_rd_ptr),
      .i_unexp_purge_ctx    (unexp_purge_ctx),
      .i_unexp_purge_rank   (unexp_purge_rank),
      .i_unexp_purge_tag    (unexp_purge_tag),
      .i_unexp_purge_prev   (unexp_purge_prev),
      .i_unexp_purge_next   (unexp_purge_next),
      .o_unexp_key_wr_en    (unexp_key_wr_en),
      .o_unexp_key_wr_ptr   (unexp_key_wr_ptr),
      .o_unexp_key_wr_ctx   (unexp_key_wr_ctx),
      .o_unexp_key_wr_rank  (unexp_key_wr_rank),
      .o_unexp_key_wr_tag   (unexp_key_wr_tag),
      .o_unexp_key_wr_stamp (unexp_key_wr_stamp),
      .o_unexp_prev_wr_en   (unexp_prev_wr_en),
      .o_unexp_prev_wr_ptr  (unexp_prev_wr_ptr),
      .o_unexp_prev_wr_data (unexp_prev_wr_data),
      .o_unexp_next_wr_en   (unexp_next_wr_en),
      .o_unexp_next_wr_ptr  (unexp_next_wr_ptr),
      .o_unexp_next_wr_data (unexp_next_wr_data),
      .i_unexp_alloc_valid  (unexp_alloc_valid),
      .i_unexp_alloc_ptr    (unexp_alloc_ptr),
      .o_unexp_alloc_en     (unexp_alloc_en),
      .o_unexp_free_en      (unexp_free_en),
      .o_unexp_free_ptr     (unexp_free_ptr),
      .i_unexp_free_count   (unexp_free_count),
      .o_evt_valid          (o_evt_valid),
      .o_evt                (o_evt),
      .i_evt_ready          (i_evt_ready),
      .o_posted_free        (o_posted_free),
      .o_unexp_free         (o_unexp_free),
      .o_ctx_cnt_valid      (o_ctx_cnt_valid),
      .o_ctx_cnt            (o_ctx_cnt),
      .i_ctx_peek_valid     (i_ctx_peek_valid),
      .i_ctx_peek_ctx       (i_ctx_peek_ctx),
      .o_ctx_peek_done      (o_ctx_peek_done),
      .o_ctx_peek           (o_ctx_peek)
  );

  brg_mpost #(
      .POSTED_ENTRIES(POSTED_ENTRIES),
      .MATCH_BINS    (MATCH_BINS),
      .CHAIN_LIMIT   (CHAIN_LIMIT)
  ) u_mpost (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .o_init_done     (post_init_done),
      .i_bin_rd_en     (post_bin_rd_en),
      .i_bin_rd_bin    (post_bin_rd_bin),
      .o_bin_head      (post_bin_head),
      .o_bin_tail      (post_bin_tail),
      .o_bin_len       (post_bin_len),
      .i_bin_wr_en     (post_bin_wr_en),
      .i_bin_wr_bin    (post_bin_wr_bin),
      .i_bin_wr_head   (post_bin_wr_head),
      .i_bin_wr_tail   (post_bin_wr_tail),
      .i_bin_wr_len    (post_bin_wr_len),
      .i_walk_start    (post_walk_start),
      .i_walk_mask     (post_walk_mask),
      .i_walk_window   (post_walk_window),
      .i_walk_ctx      (post_walk_ctx),
      .i_walk_rank     (post_walk_rank),
      .i_walk_tag      (post_walk_tag),
      .i_walk_tag_mask (post_walk_tag_mask),
      .i_walk_by_cookie(post_walk_by_cookie),
      .i_walk_cookie   (post_walk_cookie),
      .o_walk_more     (post_walk_more),
      .o_cand_found    (post_cand_found),
      .o_cand_ptr      (post_cand_ptr),
      .o_cand_prev     (post_cand_prev),
      .o_cand_next     (post_cand_next),
      .o_cand_head     (post_cand_head),
      .o_cand_tail     (post_cand_tail),
      .o_cand_seq      (post_cand_seq),
      .o_cand_cookie   (post_cand_cookie),
      .i_purge_rd_en   (post_purge_rd_en),
      .i_purge_rd_ptr  (post_purge_rd_ptr),
      .o_purge_ctx     (post_purge_ctx),
      .o_purge_next    (post_purge_next),
      .i_key_wr_en     (post_key_wr_en),
      .i_key_wr_ptr    (post_key_wr_ptr),
      .i_key_wr_ctx    (post_key_wr_ctx),
      .i_key_wr_rank   (post_key_wr_rank),
      .i_key_wr_tag    (post_key_wr_tag),
      .i_key_wr_mask   (post_key_wr_mask),
      .i_key_wr_seq    (post_key_wr_seq),
      .i_key_wr_cookie (post_key_wr_cookie),
      .i_next_wr_en    (post_next_wr_en),
      .i_next_wr_ptr   (post_next_wr_ptr),
      .i_next_wr_data  (post_next_wr_data),
      .o_place_valid   (post_place_valid),
      .o_place_ptr     (post_place_ptr),
      .i_alloc_en      (post_alloc_en),
      .i_alloc_ptr     (post_alloc_ptr),
      .i_free_en       (post_free_en),
      .i_free_ptr      (post_free_ptr),
      .o_free_count    (post_free_count)
  );

  brg_munexp #(
      .NUM_CTX       (NUM_CTX),
      .UNEXP_ENTRIES (UNEXP_ENTRIES),
      .MATCH_BINS    (MATCH_BINS),
      .CHAIN_LIMIT   (CHAIN_LIMIT),
      .AGE_WALK_LIMIT(AGE_WALK_LIMIT)
  ) u_munexp (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .o_init_done   (unexp_init_done),
      .i_bin_rd_en   (unexp_bin_rd_en),
      .i_bin_rd_bin  (unexp_bin_rd_bin),
      .i_bin_rd_ctx  (unexp_bin_rd_ctx),
      .o_bin_head    (unexp_bin_head),
      .o_bin_tail    (unexp_bin_tail),
      .o_bin_len     (unexp_bin_len),
      .i_bin_wr_en   (unexp_bin_wr_en),
      .i_bin_wr_bin  (unexp_bin_wr_bin),
      .i_bin_wr_ctx  (unexp_bin_wr_ctx),
      .i_bin_wr_head (unexp_bin_wr_head),
      .i_bin_wr_tail (unexp_bin_wr_tail),
      .i_bin_wr_len  (unexp_bin_wr_len),
      .i_walk_start  (unexp_walk_start),
      .i_walk_list   (unexp_walk_list),
      .i_walk_window (unexp_walk_window),
      .i_walk_ctx    (unexp_walk_ctx),
      .i_walk_rank   (unexp_walk_rank),
      .i_walk_tag    (unexp_walk_tag),
      .i_walk_any_src(unexp_walk_any_src),
      .i_walk_mask   (unexp_walk_mask),
      .o_walk_more   (unexp_walk_more),
      .o_walk_over   (unexp_walk_over),
      .o_cand_found  (unexp_cand_found),
      .o_cand_ptr    (unexp_cand_ptr),
      .o_cand_ctx    (unexp_cand_ctx),
      .o_cand_rank   (unexp_cand_rank),
      .o_cand_tag    (unexp_cand_tag),
      .o_cand_stamp  (unexp_cand_stamp),
      .o_cand_prev   (unexp_cand_prev),
      .o_cand_next   (unexp_cand_next),
      .i_purge_rd_en (unexp_purge_rd_en),
      .i_purge_rd_ptr(unexp_purge_rd_ptr),
      .o_purge_ctx   (unexp_purge_ctx),
      .o_purge_rank  (unexp_purge_rank),
      .o_purge_tag   (unexp_purge_tag),
      .o_purge_prev  (unexp_purge_prev),
      .o_purge_next  (unexp_purge_next),
      .i_key_wr_en   (unexp_key_wr_en),
      .i_key_wr_ptr  (unexp_key_wr_ptr),
      .i_key_wr_ctx  (unexp_key_wr_ctx),
      .i_key_wr_rank (unexp_key_wr_rank),
      .i_key_wr_tag  (unexp_key_wr_tag),
      .i_key_wr_stamp(unexp_key_wr_stamp),
      .i_prev_wr_en  (unexp_prev_wr_en),
      .i_prev_wr_ptr (unexp_prev_wr_ptr),
      .i_prev_wr_data(unexp_prev_wr_data),
      .i_next_wr_en  (unexp_next_wr_en),
      .i_next_wr_ptr (unexp_next_wr_ptr),
      .i_next_wr_data(unexp_next_wr_data),
      .o_alloc_valid (unexp_alloc_valid),
      .o_alloc_ptr   (unexp_alloc_ptr),
      .i_alloc_en    (unexp_alloc_en),
      .i_free_en     (unexp_free_en),
      .i_free_ptr    (unexp_free_ptr),
      .o_free_count  (unexp_free_count)
  );

endmodule
