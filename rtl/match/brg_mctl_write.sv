module brg_mctl_write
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
    localparam int PBIN_W         = 2 * PPTR_W + LEN_W,
    localparam int UBIN_W         = 2 * UPTR_W + ULEN_W
) (
    // write slot and what the operation in stage 2 does in it
    input  logic                                    i_write,
    input  logic                                    i_post_append,
    input  logic                                    i_post_unlink,
    input  logic                                    i_unexp_append,
    input  logic                                    i_unexp_unlink,
    // operation, its bins as read in stage 1, post sequence and stamp
    // the writes take only the key and cookie of the operation
    /* verilator lint_off UNUSEDSIGNAL */
    input  op_t                                     i_op,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [    NUM_INDEX-1:0][    BIN_W-1:0] i_bin,
    input  logic [    NUM_INDEX-1:0][   PBIN_W-1:0] i_post_bin,
    input  logic [     NUM_LIST-1:0][   UBIN_W-1:0] i_unexp_bin,
    input  logic [        SEQ_W-1:0]                i_seq,
    input  logic [     HANDLE_W-1:0]                i_stamp,
    // oldest posted candidate
    input  logic [              1:0]                i_win_idx,
    input  logic [       PPTR_W-1:0]                i_win_ptr,
    input  logic [       PPTR_W-1:0]                i_win_prev,
    input  logic [       PPTR_W-1:0]                i_win_next,
    input  logic                                    i_win_head,
    input  logic                                    i_win_tail,
    // unexpected header taken by a post, with its lists' bins read late
    input  logic [       UPTR_W-1:0]                i_x_ptr,
    input  logic [     NUM_LIST-1:0][   UPTR_W-1:0] i_x_prev,
    input  logic [     NUM_LIST-1:0][   UPTR_W-1:0] i_x_next,
    input  logic [   NUM_HASHED-1:0][BIN_IDX_W-1:0] i_x_row,
    input  logic [    CTX_IDX_W-1:0]                i_x_ctx,
    input  logic [     NUM_LIST-1:0][   UBIN_W-1:0] i_x_bin,
    // free entries
    input  logic [       PPTR_W-1:0]                i_post_new,
    input  logic [       UPTR_W-1:0]                i_unexp_new,
    // posted store writes
    output logic [    NUM_INDEX-1:0]                o_post_bin_wr_en,
    output logic [    NUM_INDEX-1:0][BIN_IDX_W-1:0] o_post_bin_wr_bin,
    output logic [    NUM_INDEX-1:0][   PPTR_W-1:0] o_post_bin_wr_head,
    output logic [    NUM_INDEX-1:0][   PPTR_W-1:0] o_post_bin_wr_tail,
    output logic [    NUM_INDEX-1:0][    LEN_W-1:0] o_post_bin_wr_len,
    output logic                                    o_post_key_wr_en,
    output logic [       PPTR_W-1:0]                o_post_key_wr_ptr,
    output logic [        CTX_W-1:0]                o_post_key_wr_ctx,
    output logic [       RANK_W-1:0]                o_post_key_wr_rank,
    output logic [        TAG_W-1:0]                o_post_key_wr_tag,
    output logic [        TAG_W-1:0]                o_post_key_wr_mask,
    output logic [        SEQ_W-1:0]                o_post_key_wr_seq,
    output logic [POST_COOKIE_W-1:0]                o_post_key_wr_cookie,
    output logic                                    o_post_next_wr_en,
    output logic [       PPTR_W-1:0]                o_post_next_wr_ptr,
    output logic [       PPTR_W-1:0]                o_post_next_wr_data,
    output logic                                    o_post_alloc_en,
    output logic [       PPTR_W-1:0]                o_post_alloc_ptr,
    output logic                                    o_post_free_en,
    output logic [       PPTR_W-1:0]                o_post_free_ptr,
    // unexpected store writes
    output logic [     NUM_LIST-1:0]                o_unexp_bin_wr_en,
    output logic [   NUM_HASHED-1:0][BIN_IDX_W-1:0] o_unexp_bin_wr_bin,
    output logic [    CTX_IDX_W-1:0]                o_unexp_bin_wr_ctx,
    output logic [     NUM_LIST-1:0][   UPTR_W-1:0] o_unexp_bin_wr_head,
    output logic [     NUM_LIST-1:0][   UPTR_W-1:0] o_unexp_bin_wr_tail,
    output logic [     NUM_LIST-1:0][   ULEN_W-1:0] o_unexp_bin_wr_len,
    output logic                                    o_unexp_key_wr_en,
    output logic [       UPTR_W-1:0]                o_unexp_key_wr_ptr,
    output logic [        CTX_W-1:0]                o_unexp_key_wr_ctx,
    output logic [       RANK_W-1:0]                o_unexp_key_wr_rank,
    output logic [        TAG_W-1:0]                o_unexp_key_wr_tag,
    output logic [     HANDLE_W-1:0]                o_unexp_key_wr_stamp,
    output logic [     NUM_LIST-1:0]                o_unexp_prev_wr_en,
    output logic [     NUM_LIST-1:0][   UPTR_W-1:0] o_unexp_prev_wr_ptr,
    output logic [     NUM_LIST-1:0][   UPTR_W-1:0] o_unexp_prev_wr_data,
    output logic [     NUM_LIST-1:0]                o_unexp_next_wr_en,
    output logic [     NUM_LIST-1:0][   UPTR_W-1:0] o_unexp_next_wr_ptr,
    output logic [     NUM_LIST-1:0][   UPTR_W-1:0] o_unexp_next_wr_data,
    output logic                                    o_unexp_alloc_en,
    output logic                                    o_unexp_free_en,
    output logic [       UPTR_W-1:0]                o_unexp_free_ptr
);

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

  pbin_t post_bin;
  pbin_t win_bin;
  ubin_t [NUM_LIST-1:0] unexp_bin;
  ubin_t [NUM_LIST-1:0] x_bin;

  assign post_bin = pbin_t'(i_post_bin[i_op.index]);
  assign win_bin  = pbin_t'(i_post_bin[i_win_idx]);

  always_comb begin
    for (int l = 0; l < NUM_LIST; l++) begin
      unexp_bin[l] = ubin_t'(i_unexp_bin[l]);
      x_bin[l] = ubin_t'(i_x_bin[l]);
    end
  end

  // posted store: append at the tail, or unlink the oldest candidate
  always_comb begin
    o_post_key_wr_en     = i_write && i_post_append;
    o_post_key_wr_ptr    = i_post_new;
    o_post_key_wr_ctx    = i_op.ctx;
    o_post_key_wr_rank   = i_op.rank;
    o_post_key_wr_tag    = i_op.tag;
    o_post_key_wr_mask   = i_op.mask;
    o_post_key_wr_seq    = i_seq;
    o_post_key_wr_cookie = i_op.cookie;
    o_post_next_wr_en    = 1'b0;
    o_post_next_wr_ptr   = '0;
    o_post_next_wr_data  = '0;
    o_post_bin_wr_en     = '0;
    for (int i = 0; i < NUM_INDEX; i++) begin
      o_post_bin_wr_bin[i] = BIN_IDX_W'(i_bin[i]);
    end
    o_post_bin_wr_head = '0;
    o_post_bin_wr_tail = '0;
    o_post_bin_wr_len  = '0;
    o_post_alloc_en    = i_write && i_post_append;
    o_post_alloc_ptr   = i_post_new;
    o_post_free_en     = i_write && i_post_unlink;
    o_post_free_ptr    = i_win_ptr;
    if (i_write && i_post_append) begin
      o_post_next_wr_en = (post_bin.len != '0);
      o_post_next_wr_ptr = post_bin.tail;
      o_post_next_wr_data = i_post_new;
      o_post_bin_wr_en[i_op.index] = 1'b1;
      o_post_bin_wr_head[i_op.index] = (post_bin.len == '0) ? i_post_new : post_bin.head;
      o_post_bin_wr_tail[i_op.index] = i_post_new;
      o_post_bin_wr_len[i_op.index] = post_bin.len + 1'b1;
    end
    if (i_write && i_post_unlink) begin
      o_post_next_wr_en = !i_win_head;
      o_post_next_wr_ptr = i_win_prev;
      o_post_next_wr_data = i_win_next;
      o_post_bin_wr_en[i_win_idx] = 1'b1;
      o_post_bin_wr_head[i_win_idx] = i_win_head ? i_win_next : win_bin.head;
      o_post_bin_wr_tail[i_win_idx] = i_win_tail ? i_win_prev : win_bin.tail;
      o_post_bin_wr_len[i_win_idx] = win_bin.len - 1'b1;
    end
  end

  // position of the taken header on each of its lists
  logic [NUM_LIST-1:0] x_is_head;
  logic [NUM_LIST-1:0] x_is_tail;

  always_comb begin
    for (int l = 0; l < NUM_LIST; l++) begin
      x_is_head[l] = (x_bin[l].head == i_x_ptr);
      x_is_tail[l] = (x_bin[l].tail == i_x_ptr);
    end
  end

  // unexpected store: append to all four lists, or unlink from all four
  always_comb begin
    o_unexp_key_wr_en    = i_write && i_unexp_append;
    o_unexp_key_wr_ptr   = i_unexp_new;
    o_unexp_key_wr_ctx   = i_op.ctx;
    o_unexp_key_wr_rank  = i_op.rank;
    o_unexp_key_wr_tag   = i_op.tag;
    o_unexp_key_wr_stamp = i_stamp;
    o_unexp_prev_wr_en   = '0;
    o_unexp_prev_wr_ptr  = '0;
    o_unexp_prev_wr_data = '0;
    o_unexp_next_wr_en   = '0;
    o_unexp_next_wr_ptr  = '0;
    o_unexp_next_wr_data = '0;
    o_unexp_bin_wr_en    = '0;
    for (int l = 0; l < NUM_HASHED; l++) begin
      o_unexp_bin_wr_bin[l] = BIN_IDX_W'(i_bin[l]);
    end
    o_unexp_bin_wr_ctx  = CTX_IDX_W'(i_op.ctx);
    o_unexp_bin_wr_head = '0;
    o_unexp_bin_wr_tail = '0;
    o_unexp_bin_wr_len  = '0;
    o_unexp_alloc_en    = i_write && i_unexp_append;
    o_unexp_free_en     = i_write && i_unexp_unlink;
    o_unexp_free_ptr    = i_x_ptr;
    if (i_write && i_unexp_append) begin
      for (int l = 0; l < NUM_LIST; l++) begin
        o_unexp_prev_wr_en[l] = (unexp_bin[l].len != '0);
        o_unexp_prev_wr_ptr[l] = i_unexp_new;
        o_unexp_prev_wr_data[l] = unexp_bin[l].tail;
        o_unexp_next_wr_en[l] = (unexp_bin[l].len != '0);
        o_unexp_next_wr_ptr[l] = unexp_bin[l].tail;
        o_unexp_next_wr_data[l] = i_unexp_new;
        o_unexp_bin_wr_en[l] = 1'b1;
        o_unexp_bin_wr_head[l] = (unexp_bin[l].len == '0) ? i_unexp_new : unexp_bin[l].head;
        o_unexp_bin_wr_tail[l] = i_unexp_new;
        o_unexp_bin_wr_len[l] = unexp_bin[l].len + 1'b1;
      end
    end
    if (i_write && i_unexp_unlink) begin
      o_unexp_bin_wr_bin = i_x_row;
      o_unexp_bin_wr_ctx = i_x_ctx;
      for (int l = 0; l < NUM_LIST; l++) begin
        o_unexp_next_wr_en[l] = !x_is_head[l];
        o_unexp_next_wr_ptr[l] = i_x_prev[l];
        o_unexp_next_wr_data[l] = i_x_next[l];
        o_unexp_prev_wr_en[l] = !x_is_tail[l];
        o_unexp_prev_wr_ptr[l] = i_x_next[l];
        o_unexp_prev_wr_data[l] = i_x_prev[l];
        o_unexp_bin_wr_en[l] = 1'b1;
        o_unexp_bin_wr_head[l] = x_is_head[l] ? i_x_next[l] : x_bin[l].head;
        o_unexp_bin_wr_tail[l] = x_is_tail[l] ? i_x_prev[l] : x_bin[l].tail;
        o_unexp_bin_wr_len[l] = x_bin[l].len - 1'b1;
      end
    end
  end

endmodule
