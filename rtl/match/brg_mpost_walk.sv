module brg_mpost_walk
  import brg_pkg::*;
#(
    parameter int PTR_W = 13,
    parameter int LEN_W = 5,
    parameter bit COMPARE_RANK = 1'b1,
    parameter bit COMPARE_TAG = 1'b1,
    parameter bit MASKED_TAG = 1'b0
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    // chain start, in the cycle after the bin read
    input  logic                     i_start,
    input  logic                     i_enable,
    input  logic [        PTR_W-1:0] i_head,
    input  logic [        LEN_W-1:0] i_len,
    input  logic [        CTX_W-1:0] i_ctx,
    input  logic [       RANK_W-1:0] i_rank,
    input  logic [        TAG_W-1:0] i_tag,
    input  logic [        TAG_W-1:0] i_mask,
    // a cancel also compares the cookie
    input  logic                     i_by_cookie,
    input  logic [POST_COOKIE_W-1:0] i_cookie,
    // read slots of the frame
    input  logic                     i_window,
    // entry read
    output logic                     o_req,
    output logic [        PTR_W-1:0] o_req_ptr,
    input  logic                     i_grant,
    output logic [        PTR_W-1:0] o_pend_ptr,
    input  logic [        CTX_W-1:0] i_rd_ctx,
    input  logic [       RANK_W-1:0] i_rd_rank,
    input  logic [        TAG_W-1:0] i_rd_tag,
    input  logic [        TAG_W-1:0] i_rd_mask,
    input  logic [        SEQ_W-1:0] i_rd_seq,
    input  logic [POST_COOKIE_W-1:0] i_rd_cookie,
    input  logic [        PTR_W-1:0] i_rd_next,
    // another read is needed in the next cycle
    output logic                     o_more,
    // first match
    output logic                     o_found,
    output logic [        PTR_W-1:0] o_cand_ptr,
    output logic [        PTR_W-1:0] o_cand_prev,
    output logic [        PTR_W-1:0] o_cand_next,
    output logic                     o_cand_head,
    output logic                     o_cand_tail,
    output logic [        SEQ_W-1:0] o_cand_seq,
    output logic [POST_COOKIE_W-1:0] o_cand_cookie
);

  // walk state
  logic active_r;
  logic active_nxt;
  logic [LEN_W-1:0] remain_r;
  logic [LEN_W-1:0] remain_nxt;
  logic [LEN_W-1:0] len_r;
  logic [LEN_W-1:0] len_nxt;
  logic [LEN_W-1:0] pos_r;
  logic [LEN_W-1:0] pos_nxt;
  logic [PTR_W-1:0] addr_r;
  logic [PTR_W-1:0] addr_nxt;
  logic [PTR_W-1:0] last_ptr_r;
  logic [PTR_W-1:0] last_ptr_nxt;
  logic pend_r;
  logic pend_nxt;
  logic [PTR_W-1:0] pend_ptr_r;
  logic [PTR_W-1:0] pend_ptr_nxt;
  logic [PTR_W-1:0] pend_prev_r;
  logic [PTR_W-1:0] pend_prev_nxt;
  logic [LEN_W-1:0] pend_pos_r;
  logic [LEN_W-1:0] pend_pos_nxt;
  logic [CTX_W-1:0] ctx_r;
  logic [RANK_W-1:0] rank_r;
  logic [TAG_W-1:0] tag_r;
  logic [TAG_W-1:0] mask_r;
  logic by_cookie_r;
  logic [POST_COOKIE_W-1:0] cookie_r;

  // candidate
  logic found_r;
  logic found_nxt;
  logic [PTR_W-1:0] cand_ptr_r;
  logic [PTR_W-1:0] cand_prev_r;
  logic [PTR_W-1:0] cand_next_r;
  logic cand_head_r;
  logic cand_tail_r;
  logic [SEQ_W-1:0] cand_seq_r;
  logic [POST_COOKIE_W-1:0] cand_cookie_r;

  logic cur_active;
  logic [LEN_W-1:0] cur_remain;
  logic [LEN_W-1:0] cur_len;
  logic [LEN_W-1:0] cur_pos;
  logic [PTR_W-1:0] cur_addr;
  logic [CTX_W-1:0] cur_ctx;
  logic [RANK_W-1:0] cur_rank;
  logic [TAG_W-1:0] cur_tag;
  logic [TAG_W-1:0] cur_mask;
  logic cur_by_cookie;
  logic [POST_COOKIE_W-1:0] cur_cookie;
  logic key_hit;
  logic cur_found;
  logic hit;
  logic capture;
  logic issue;

  // state at a chain start comes from the bin read
  always_comb begin
    if (i_start) begin
      cur_active = i_enable && (i_len != '0);
      cur_remain = i_enable ? i_len : '0;
      cur_len    = i_len;
      cur_pos    = '0;
      cur_addr   = i_head;
      cur_ctx    = i_ctx;
      cur_rank   = i_rank;
      cur_tag    = i_tag;
      cur_mask   = i_mask;
      cur_by_cookie = i_by_cookie;
      cur_cookie = i_cookie;
      cur_found  = 1'b0;
    end else begin
      cur_active = active_r;
      cur_remain = remain_r;
      cur_len    = len_r;
      cur_pos    = pos_r;
      cur_addr   = addr_r;
      cur_ctx    = ctx_r;
      cur_rank   = rank_r;
      cur_tag    = tag_r;
      cur_mask   = mask_r;
      cur_by_cookie = by_cookie_r;
      cur_cookie = cookie_r;
      cur_found  = found_r;
    end
  end

  // compare of the entry read in the previous cycle
  // A masked chain compares the tag under the mask stored with the entry, and
  // a cancel also names that mask.
  always_comb begin
    key_hit = 1'b1;
    if (COMPARE_RANK) begin
      key_hit = key_hit && (i_rd_rank == rank_r);
    end
    if (COMPARE_TAG) begin
      key_hit = key_hit && (i_rd_tag == tag_r);
    end
    if (MASKED_TAG) begin
      key_hit = key_hit && (((i_rd_tag ^ tag_r) & ~i_rd_mask) == '0);
      key_hit = key_hit && (!by_cookie_r || (i_rd_mask == mask_r));
    end
    hit = pend_r && (i_rd_ctx == ctx_r) && key_hit && (!by_cookie_r || (i_rd_cookie == cookie_r));
  end

  assign capture   = hit && !found_r;
  assign found_nxt = cur_found || capture;

  // next read follows the pointer just returned
  // The request does not wait for the compare of the entry just returned, so
  // that the read data reaches the bank arbitration without it. The read issued
  // in the cycle of a match is not used.
  always_comb begin
    addr_nxt = pend_r ? i_rd_next : cur_addr;
    o_req = cur_active && i_window && (cur_remain != '0) && !cur_found;
    o_req_ptr = addr_nxt;
    issue = o_req && i_grant;
  end

  always_comb begin
    active_nxt    = cur_active && !found_nxt;
    remain_nxt    = cur_remain;
    pos_nxt       = cur_pos;
    last_ptr_nxt  = last_ptr_r;
    pend_nxt      = 1'b0;
    pend_ptr_nxt  = pend_ptr_r;
    pend_prev_nxt = pend_prev_r;
    pend_pos_nxt  = pend_pos_r;
    len_nxt       = cur_len;
    if (issue) begin
      remain_nxt    = cur_remain - 1'b1;
      pos_nxt       = cur_pos + 1'b1;
      last_ptr_nxt  = addr_nxt;
      pend_nxt      = 1'b1;
      pend_ptr_nxt  = addr_nxt;
      pend_prev_nxt = last_ptr_r;
      pend_pos_nxt  = cur_pos + 1'b1;
    end
  end

  // a read that lost arbitration or is still to come keeps the frame open
  assign o_more = active_nxt && (remain_nxt != '0);
  assign o_pend_ptr = pend_ptr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      remain_r <= '0;
      pend_r   <= 1'b0;
      found_r  <= 1'b0;
    end else begin
      active_r <= active_nxt;
      remain_r <= remain_nxt;
      pend_r   <= pend_nxt;
      found_r  <= found_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    len_r       <= len_nxt;
    pos_r       <= pos_nxt;
    addr_r      <= addr_nxt;
    last_ptr_r  <= last_ptr_nxt;
    pend_ptr_r  <= pend_ptr_nxt;
    pend_prev_r <= pend_prev_nxt;
    pend_pos_r  <= pend_pos_nxt;
    ctx_r       <= cur_ctx;
    rank_r      <= cur_rank;
    tag_r       <= cur_tag;
    mask_r      <= cur_mask;
    by_cookie_r <= cur_by_cookie;
    cookie_r    <= cur_cookie;
    if (capture) begin
      cand_ptr_r    <= pend_ptr_r;
      cand_prev_r   <= pend_prev_r;
      cand_next_r   <= i_rd_next;
      cand_head_r   <= (pend_pos_r == LEN_W'(1));
      cand_tail_r   <= (pend_pos_r == len_r);
      cand_seq_r    <= i_rd_seq;
      cand_cookie_r <= i_rd_cookie;
    end
  end

  assign o_found       = found_r;
  assign o_cand_ptr    = cand_ptr_r;
  assign o_cand_prev   = cand_prev_r;
  assign o_cand_next   = cand_next_r;
  assign o_cand_head   = cand_head_r;
  assign o_cand_tail   = cand_tail_r;
  assign o_cand_seq    = cand_seq_r;
  assign o_cand_cookie = cand_cookie_r;

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !pend_r)
  else $error("brg_mpost_walk: chain start with a read in flight");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant |-> o_req)
  else $error("brg_mpost_walk: grant without a request");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) active_r |-> pos_r <= len_r)
  else $error("brg_mpost_walk: walked past the chain length");

endmodule
