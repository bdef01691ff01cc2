module brg_mctl_purge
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
    localparam int ULEN_W         = $clog2(UNEXP_ENTRIES + 1)
) (
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  logic                                        i_run,
    // frame slots; late_next is the cycle after the slot 2 reads
    input  logic                                        i_at_bins,
    input  logic                                        i_at_late,
    input  logic                                        i_late_next,
    // contexts to purge
    input  ctx_state_e  [   NUM_CTX-1:0]                i_state,
    input  purge_kind_e [   NUM_CTX-1:0]                i_kind,
    input  logic        [   NUM_CTX-1:0]                i_has_entries,
    // locks of the operations in flight
    input  logic                                        i_s1_valid,
    input  issue_t                                      i_s1,
    input  logic                                        i_s2_valid,
    input  issue_t                                      i_s2,
    input  logic                                        i_late_valid,
    input  logic        [NUM_HASHED-1:0][BIN_IDX_W-1:0] i_late_bin,
    // locks held here, and the context being purged
    output logic                                        o_lock_valid,
    output issue_t                                      o_lock,
    output logic                                        o_block_valid,
    output issue_t                                      o_block,
    output logic                                        o_block_posts,
    output logic                                        o_busy,
    output logic        [ CTX_IDX_W-1:0]                o_ctx,
    // unexpected store: entry read in slot 0, bin read in slot 2
    output logic                                        o_unexp_rd_en,
    output logic        [    UPTR_W-1:0]                o_unexp_rd_ptr,
    input  logic        [     CTX_W-1:0]                i_unexp_rd_ctx,
    input  logic        [    RANK_W-1:0]                i_unexp_rd_rank,
    input  logic        [     TAG_W-1:0]                i_unexp_rd_tag,
    input  logic        [  NUM_LIST-1:0][   UPTR_W-1:0] i_unexp_rd_prev,
    input  logic        [  NUM_LIST-1:0][   UPTR_W-1:0] i_unexp_rd_next,
    output logic                                        o_unexp_bin_rd_en,
    output logic        [NUM_HASHED-1:0][BIN_IDX_W-1:0] o_unexp_bin_rd_bin,
    input  logic        [  NUM_LIST-1:0][   UPTR_W-1:0] i_unexp_bin_head,
    input  logic        [  NUM_LIST-1:0][   UPTR_W-1:0] i_unexp_bin_tail,
    input  logic        [  NUM_LIST-1:0][   ULEN_W-1:0] i_unexp_bin_len,
    // unexpected store writes, slot 0
    output logic        [  NUM_LIST-1:0]                o_unexp_prev_wr_en,
    output logic        [  NUM_LIST-1:0][   UPTR_W-1:0] o_unexp_prev_wr_ptr,
    output logic        [  NUM_LIST-1:0][   UPTR_W-1:0] o_unexp_prev_wr_data,
    output logic        [  NUM_LIST-1:0]                o_unexp_next_wr_en,
    output logic        [  NUM_LIST-1:0][   UPTR_W-1:0] o_unexp_next_wr_ptr,
    output logic        [  NUM_LIST-1:0][   UPTR_W-1:0] o_unexp_next_wr_data,
    output logic        [  NUM_LIST-1:0]                o_unexp_bin_wr_en,
    output logic        [NUM_HASHED-1:0][BIN_IDX_W-1:0] o_unexp_bin_wr_bin,
    output logic        [  NUM_LIST-1:0][   UPTR_W-1:0] o_unexp_bin_wr_head,
    output logic        [  NUM_LIST-1:0][   UPTR_W-1:0] o_unexp_bin_wr_tail,
    output logic        [  NUM_LIST-1:0][   ULEN_W-1:0] o_unexp_bin_wr_len,
    output logic                                        o_unexp_free_en,
    output logic        [    UPTR_W-1:0]                o_unexp_free_ptr,
    // posted store: entry read in slot 0, bin reads outside slot 0
    output logic                                        o_post_rd_en,
    output logic        [    PPTR_W-1:0]                o_post_rd_ptr,
    input  logic        [     CTX_W-1:0]                i_post_rd_ctx,
    input  logic        [    PPTR_W-1:0]                i_post_rd_next,
    output logic                                        o_post_bin_rd_en,
    output logic        [ BIN_IDX_W-1:0]                o_post_bin_rd_bin,
    input  logic        [ NUM_INDEX-1:0][   PPTR_W-1:0] i_post_bin_head,
    input  logic        [ NUM_INDEX-1:0][   PPTR_W-1:0] i_post_bin_tail,
    input  logic        [ NUM_INDEX-1:0][    LEN_W-1:0] i_post_bin_len,
    // posted store writes, slot 0
    output logic                                        o_post_next_wr_en,
    output logic        [    PPTR_W-1:0]                o_post_next_wr_ptr,
    output logic        [    PPTR_W-1:0]                o_post_next_wr_data,
    output logic        [ NUM_INDEX-1:0]                o_post_bin_wr_en,
    output logic        [ BIN_IDX_W-1:0]                o_post_bin_wr_bin,
    output logic        [    PPTR_W-1:0]                o_post_bin_wr_head,
    output logic        [    PPTR_W-1:0]                o_post_bin_wr_tail,
    output logic        [     LEN_W-1:0]                o_post_bin_wr_len,
    output logic                                        o_post_free_en,
    output logic        [    PPTR_W-1:0]                o_post_free_ptr,
    // entry count of the purged context
    output logic                                        o_entry_dec
);

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_AGE,
    ST_AGE_DATA,
    ST_HDR_READ,
    ST_HDR_KEY,
    ST_HDR_LOCK,
    ST_HDR_WRITE,
    ST_SCAN,
    ST_ROW_LOCK,
    ST_ROW_DATA,
    ST_POST_READ,
    ST_POST_CMP,
    ST_POST_WRITE
  } state_e;

  state_e state_r;
  logic [CTX_IDX_W-1:0] ctx_r;
  logic [CTX_IDX_W-1:0] pick_ctx_r;
  logic pick;

  // context picker, one context looked at per cycle
  assign pick = (state_r == ST_IDLE) && i_run && (i_state[pick_ctx_r] == CTX_PURGING) &&
      (i_kind[pick_ctx_r] != PURGE_HANDOFF) && i_has_entries[pick_ctx_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_ctx_r <= '0;
    end else if (state_r == ST_IDLE) begin
      pick_ctx_r <= (32'(pick_ctx_r) == NUM_CTX - 1) ? '0 : pick_ctx_r + 1'b1;
    end
  end

  // header being unlinked and its lists
  logic [UPTR_W-1:0] hdr_ptr_r;
  logic [NUM_LIST-1:0][UPTR_W-1:0] hdr_prev_r;
  logic [NUM_LIST-1:0][UPTR_W-1:0] hdr_next_r;
  logic [NUM_HASHED-1:0][BIN_IDX_W-1:0] hdr_bin_r;
  logic [NUM_LIST-1:0][UPTR_W-1:0] ubin_head_r;
  logic [NUM_LIST-1:0][UPTR_W-1:0] ubin_tail_r;
  logic [NUM_LIST-1:0][ULEN_W-1:0] ubin_len_r;
  logic [NUM_HASHED-1:0][BIN_IDX_W-1:0] key_bin;

  assign key_bin[IDX_EXACT] = BIN_IDX_W'(bin_exact(
      i_unexp_rd_ctx, i_unexp_rd_rank, i_unexp_rd_tag
  ));
  assign key_bin[IDX_CTX_TAG] = BIN_IDX_W'(bin_ctx_tag(i_unexp_rd_ctx, i_unexp_rd_tag));
  assign key_bin[IDX_CTX_RANK] = BIN_IDX_W'(bin_ctx_rank(i_unexp_rd_ctx, i_unexp_rd_rank));

  // posted sweep: row, chain and walk position
  logic [BIN_IDX_W-1:0] row_r;
  logic [BIN_IDX_W-1:0] scan_row_r;
  logic scan_pend_r;
  logic [BIN_IDX_W-1:0] scan_pend_row_r;
  logic scan_hit;
  logic [1:0] chain_r;
  logic [NUM_INDEX-1:0][PPTR_W-1:0] pbin_head_r;
  logic [NUM_INDEX-1:0][PPTR_W-1:0] pbin_tail_r;
  logic [NUM_INDEX-1:0][LEN_W-1:0] pbin_len_r;
  logic [PPTR_W-1:0] cur_r;
  logic [PPTR_W-1:0] prev_r;
  logic has_prev_r;
  logic [LEN_W-1:0] remain_r;
  logic [PPTR_W-1:0] post_next_r;
  logic [NUM_INDEX-1:0] todo_r;
  localparam logic [BIN_IDX_W-1:0] LAST_ROW = BIN_IDX_W'(MATCH_BINS - 1);

  // next chain of the row still to walk
  logic [1:0] chain_next;

  always_comb begin
    chain_next = '0;
    for (int i = NUM_INDEX - 1; i >= 0; i--) begin
      if (todo_r[i]) begin
        chain_next = 2'(i);
      end
    end
  end

  // lock record presented to the issue logic
  issue_t lock_hdr;
  issue_t lock_row;

  always_comb begin
    lock_hdr = '0;
    lock_hdr.ulock = '1;
    for (int l = 0; l < NUM_HASHED; l++) begin
      lock_hdr.bin[l] = BIN_W'(hdr_bin_r[l]);
    end
    lock_row = '0;
    lock_row.plock = '1;
    for (int i = 0; i < NUM_INDEX; i++) begin
      lock_row.bin[i] = BIN_W'(row_r);
    end
  end

  // a lock is taken in slot 2 only if no operation in flight holds the bins,
  // including the late bins of a post that is unlinking a header
  logic   hdr_clash;
  logic   row_clash;
  issue_t lock_hdr_new;
  issue_t lock_row_new;

  always_comb begin
    lock_hdr_new = '0;
    lock_hdr_new.ulock = '1;
    for (int l = 0; l < NUM_HASHED; l++) begin
      lock_hdr_new.bin[l] = BIN_W'(hdr_bin_r[l]);
    end
    lock_row_new = lock_row;
    hdr_clash = (i_s1_valid && conflicts(lock_hdr_new, i_s1)) ||
        (i_s2_valid && conflicts(lock_hdr_new, i_s2));
    if (i_late_valid) begin
      for (int l = 0; l < NUM_HASHED; l++) begin
        if (i_late_bin[l] == hdr_bin_r[l]) begin
          hdr_clash = 1'b1;
        end
      end
    end
    row_clash = (i_s1_valid && conflicts(lock_row_new, i_s1)) ||
        (i_s2_valid && conflicts(lock_row_new, i_s2));
  end

  logic hdr_locked_r;
  logic row_locked_r;

  // a lock is shown to the issue logic from the slot in which it may be taken
  logic hdr_lock_shown;
  logic row_lock_shown;

  assign hdr_lock_shown = hdr_locked_r || (state_r == ST_HDR_LOCK);
  assign row_lock_shown = row_locked_r || (state_r == ST_ROW_LOCK);
  assign o_lock_valid = hdr_lock_shown || row_lock_shown;
  assign o_lock = hdr_lock_shown ? lock_hdr : lock_row;

  // header lock that keeps meeting operations
  // After HDR_WAIT_LIMIT failed attempts no operation that meets the header's bins
  // and no post is issued until the lock is taken. Posts are held because the late
  // bins of a post are known only in stage 2.
  localparam int HDR_WAIT_LIMIT = 2;
  localparam int WAIT_W = $clog2(HDR_WAIT_LIMIT + 1);
  logic [WAIT_W-1:0] hdr_wait_r;
  logic block_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hdr_wait_r <= '0;
      block_r    <= 1'b0;
    end else if (i_at_late && (state_r == ST_HDR_LOCK)) begin
      if (!hdr_clash) begin
        hdr_wait_r <= '0;
        block_r    <= 1'b0;
      end else if (32'(hdr_wait_r) < HDR_WAIT_LIMIT - 1) begin
        hdr_wait_r <= hdr_wait_r + 1'b1;
      end else begin
        block_r <= 1'b1;
      end
    end
  end

  assign o_block_valid = block_r;
  assign o_block = lock_hdr;
  assign o_block_posts = block_r;
  assign o_busy = (state_r != ST_IDLE);
  assign o_ctx = ctx_r;

  // scan of the posted bin rows outside slot 0
  // A row read empty can be passed without its lock, because no entry of a
  // purging context is ever added.
  logic scan_read;

  assign scan_read = (state_r == ST_SCAN) && !i_at_bins && !scan_hit;
  always_comb begin
    scan_hit = 1'b0;
    if (scan_pend_r) begin
      for (int i = 0; i < NUM_INDEX; i++) begin
        if (i_post_bin_len[i] != '0) begin
          scan_hit = 1'b1;
        end
      end
    end
  end

  // store accesses
  always_comb begin
    o_unexp_rd_en = i_at_bins && (state_r == ST_HDR_READ);
    o_unexp_rd_ptr = hdr_ptr_r;
    o_unexp_bin_rd_en = i_at_late && ((state_r == ST_AGE) || ((state_r == ST_HDR_LOCK) && !hdr_clash));
    o_unexp_bin_rd_bin = hdr_bin_r;

    o_post_rd_en = i_at_bins && (state_r == ST_POST_READ);
    o_post_rd_ptr = cur_r;
    o_post_bin_rd_en = scan_read || (i_at_late && (state_r == ST_ROW_LOCK) && !row_clash);
    o_post_bin_rd_bin = (state_r == ST_SCAN) ? scan_row_r : row_r;
  end

  // header unlink from all four lists
  logic [NUM_LIST-1:0] hdr_is_head;
  logic [NUM_LIST-1:0] hdr_is_tail;
  logic hdr_write;

  assign hdr_write = i_at_bins && (state_r == ST_HDR_WRITE);

  always_comb begin
    for (int l = 0; l < NUM_LIST; l++) begin
      hdr_is_head[l] = (ubin_head_r[l] == hdr_ptr_r);
      hdr_is_tail[l] = (ubin_tail_r[l] == hdr_ptr_r);
      o_unexp_next_wr_en[l] = hdr_write && !hdr_is_head[l];
      o_unexp_next_wr_ptr[l] = hdr_prev_r[l];
      o_unexp_next_wr_data[l] = hdr_next_r[l];
      o_unexp_prev_wr_en[l] = hdr_write && !hdr_is_tail[l];
      o_unexp_prev_wr_ptr[l] = hdr_next_r[l];
      o_unexp_prev_wr_data[l] = hdr_prev_r[l];
      o_unexp_bin_wr_en[l] = hdr_write;
      o_unexp_bin_wr_head[l] = hdr_is_head[l] ? hdr_next_r[l] : ubin_head_r[l];
      o_unexp_bin_wr_tail[l] = hdr_is_tail[l] ? hdr_prev_r[l] : ubin_tail_r[l];
      o_unexp_bin_wr_len[l] = ubin_len_r[l] - 1'b1;
    end
    o_unexp_bin_wr_bin = hdr_bin_r;
    o_unexp_free_en = hdr_write;
    o_unexp_free_ptr = hdr_ptr_r;
  end

  // posted unlink of the walked entry
  logic post_write;
  logic post_is_tail;

  assign post_write   = i_at_bins && (state_r == ST_POST_WRITE);
  assign post_is_tail = (remain_r == LEN_W'(1));

  always_comb begin
    o_post_next_wr_en = post_write && has_prev_r;
    o_post_next_wr_ptr = prev_r;
    o_post_next_wr_data = post_next_r;
    o_post_bin_wr_en = '0;
    o_post_bin_wr_en[chain_r] = post_write;
    o_post_bin_wr_bin = row_r;
    o_post_bin_wr_head = has_prev_r ? pbin_head_r[chain_r] : post_next_r;
    o_post_bin_wr_tail = post_is_tail ? prev_r : pbin_tail_r[chain_r];
    o_post_bin_wr_len = pbin_len_r[chain_r] - 1'b1;
    o_post_free_en = post_write;
    o_post_free_ptr = cur_r;
  end

  assign o_entry_dec = hdr_write || post_write;

  // sequence
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= ST_IDLE;
      hdr_locked_r <= 1'b0;
      row_locked_r <= 1'b0;
      scan_pend_r  <= 1'b0;
    end else begin
      scan_pend_r <= scan_read;
      unique case (state_r)
        ST_IDLE: begin
          if (pick) begin
            state_r <= ST_AGE;
          end
        end

        // age list head of the context
        ST_AGE: begin
          if (i_at_late) begin
            state_r <= ST_AGE_DATA;
          end
        end
        ST_AGE_DATA: begin
          if (i_unexp_bin_len[LIST_AGE] != '0) begin
            state_r <= ST_HDR_READ;
          end else begin
            state_r <= ST_SCAN;
          end
        end

        // one header: read, lock its bins, unlink
        ST_HDR_READ: begin
          if (i_at_bins) begin
            state_r <= ST_HDR_KEY;
          end
        end
        ST_HDR_KEY: begin
          state_r <= ST_HDR_LOCK;
        end
        ST_HDR_LOCK: begin
          if (i_at_late) begin
            if (hdr_clash) begin
              state_r <= ST_HDR_READ;
            end else begin
              hdr_locked_r <= 1'b1;
            end
          end
          if (i_late_next && hdr_locked_r) begin
            state_r <= ST_HDR_WRITE;
          end
        end
        ST_HDR_WRITE: begin
          if (i_at_bins) begin
            hdr_locked_r <= 1'b0;
            state_r <= ST_AGE;
          end
        end

        // posted rows: scan for a row with entries, lock it, walk its chains
        ST_SCAN: begin
          if (!i_has_entries[ctx_r]) begin
            state_r <= ST_IDLE;
          end else if (scan_hit) begin
            state_r <= ST_ROW_LOCK;
          end else if (scan_pend_r && (scan_pend_row_r == LAST_ROW)) begin
            state_r <= ST_IDLE;
          end
        end
        ST_ROW_LOCK: begin
          if (i_at_late && !row_clash) begin
            row_locked_r <= 1'b1;
          end
          if (i_late_next && row_locked_r) begin
            state_r <= ST_ROW_DATA;
          end
        end
        ST_ROW_DATA: begin
          if ((todo_r != '0) && i_has_entries[ctx_r]) begin
            state_r <= ST_POST_READ;
          end else begin
            row_locked_r <= 1'b0;
            state_r <= (!i_has_entries[ctx_r] || (row_r == LAST_ROW)) ? ST_IDLE : ST_SCAN;
          end
        end
        ST_POST_READ: begin
          if (i_at_bins) begin
            state_r <= ST_POST_CMP;
          end
        end
        ST_POST_CMP: begin
          if (i_post_rd_ctx == CTX_W'(ctx_r)) begin
            state_r <= ST_POST_WRITE;
          end else begin
            state_r <= (remain_r == LEN_W'(1)) ? ST_ROW_DATA : ST_POST_READ;
          end
        end
        ST_POST_WRITE: begin
          if (i_at_bins) begin
            state_r <= (remain_r == LEN_W'(1)) ? ST_ROW_DATA : ST_POST_READ;
          end
        end
        default: state_r <= ST_IDLE;
      endcase
    end
  end

  // data of the sequence
  always_ff @(posedge i_clk) begin
    if (pick) begin
      ctx_r <= pick_ctx_r;
    end
    if ((state_r == ST_AGE_DATA) && (i_unexp_bin_len[LIST_AGE] != '0)) begin
      hdr_ptr_r <= i_unexp_bin_head[LIST_AGE];
    end
    if (state_r == ST_HDR_KEY) begin
      hdr_prev_r <= i_unexp_rd_prev;
      hdr_next_r <= i_unexp_rd_next;
      hdr_bin_r  <= key_bin;
    end
    if ((state_r == ST_HDR_LOCK) && i_late_next && hdr_locked_r) begin
      ubin_head_r <= i_unexp_bin_head;
      ubin_tail_r <= i_unexp_bin_tail;
      ubin_len_r  <= i_unexp_bin_len;
    end

    // scan rows
    if (state_r == ST_AGE_DATA) begin
      scan_row_r <= '0;
    end else if (scan_read) begin
      scan_row_r <= scan_row_r + 1'b1;
    end
    if (scan_read) begin
      scan_pend_row_r <= scan_row_r;
    end
    if ((state_r == ST_SCAN) && scan_hit) begin
      row_r <= scan_pend_row_r;
      scan_row_r <= scan_pend_row_r + 1'b1;
    end

    // chains of the locked row
    if ((state_r == ST_ROW_LOCK) && i_late_next && row_locked_r) begin
      pbin_head_r <= i_post_bin_head;
      pbin_tail_r <= i_post_bin_tail;
      pbin_len_r  <= i_post_bin_len;
      for (int i = 0; i < NUM_INDEX; i++) begin
        todo_r[i] <= (i_post_bin_len[i] != '0);
      end
    end
    if ((state_r == ST_ROW_DATA) && (todo_r != '0)) begin
      chain_r    <= chain_next;
      cur_r      <= pbin_head_r[chain_next];
      has_prev_r <= 1'b0;
      remain_r   <= pbin_len_r[chain_next];
    end
    if (state_r == ST_POST_CMP) begin
      post_next_r <= i_post_rd_next;
      if (i_post_rd_ctx != CTX_W'(ctx_r)) begin
        prev_r     <= cur_r;
        has_prev_r <= 1'b1;
        cur_r      <= i_post_rd_next;
        remain_r   <= remain_r - 1'b1;
        if (remain_r == LEN_W'(1)) begin
          todo_r[chain_r] <= 1'b0;
        end
      end
    end
    if (post_write) begin
      pbin_head_r[chain_r] <= has_prev_r ? pbin_head_r[chain_r] : post_next_r;
      pbin_tail_r[chain_r] <= post_is_tail ? prev_r : pbin_tail_r[chain_r];
      pbin_len_r[chain_r]  <= pbin_len_r[chain_r] - 1'b1;
      cur_r                <= post_next_r;
      remain_r             <= remain_r - 1'b1;
      if (remain_r == LEN_W'(1)) begin
        todo_r[chain_r] <= 1'b0;
      end
    end
  end

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == ST_SCAN) && scan_pend_r && !scan_hit && (scan_pend_row_r == LAST_ROW) |->
      !i_has_entries[ctx_r])
  else $error("brg_mctl_purge: posted sweep ended with entries of context %0d left", ctx_r);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      block_r |-> (state_r inside {ST_HDR_READ, ST_HDR_KEY, ST_HDR_LOCK}))
  else $error("brg_mctl_purge: issue block held outside a header lock wait");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(hdr_locked_r && row_locked_r))
  else $error("brg_mctl_purge: header and row locks held together");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r != ST_IDLE) |-> (i_state[ctx_r] == CTX_PURGING))
  else $error("brg_mctl_purge: context %0d left PURGING during its purge", ctx_r);

endmodule
