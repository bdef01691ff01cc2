module brg_cover_match
  import brg_pkg::*;
#(
    parameter int NUM_POST_LISTS  = 4,
    parameter int NUM_UNEXP_LISTS = 3,
    parameter int POST_LEN_W      = 5,
    parameter int UNEXP_LEN_W     = 14
) (
    input logic                                        i_clk,
    input logic                                        i_rst_n,
    input logic                                        post_bin_rd_en,
    input logic [ NUM_POST_LISTS-1:0][ POST_LEN_W-1:0] post_bin_len,
    input logic                                        unexp_bin_rd_en,
    input logic [NUM_UNEXP_LISTS-1:0][UNEXP_LEN_W-1:0] unexp_bin_len,
    input logic                                        o_evt_valid,
    input logic                                        i_evt_ready,
    input evt_t                                        o_evt
);

  // chain lengths seen by the bin reads
  covergroup cg_chain with function sample (int length);
    cp_length: coverpoint length {bins length[] = {[0 : CHAIN_LIMIT]};}
  endgroup

  cg_chain cover_post_chain = new;
  cg_chain cover_unexp_chain = new;

  logic post_read_r;
  logic unexp_read_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      post_read_r  <= 1'b0;
      unexp_read_r <= 1'b0;
    end else begin
      post_read_r  <= post_bin_rd_en;
      unexp_read_r <= unexp_bin_rd_en;
      if (post_read_r) begin
        for (int i = 0; i < NUM_POST_LISTS; i++) begin
          cover_post_chain.sample(int'(post_bin_len[i]));
        end
      end
      if (unexp_read_r) begin
        for (int l = 0; l < NUM_UNEXP_LISTS; l++) begin
          cover_unexp_chain.sample(int'(unexp_bin_len[l]));
        end
      end
    end
  end

  // hand-off causes
  evt_handoff_t evt_handoff;

  assign evt_handoff = evt_handoff_t'(o_evt.body);

  covergroup cg_handoff with function sample (handoff_reason_e reason);
    cp_reason: coverpoint reason {
      bins chain = {HOFF_CHAIN};
      bins posted_full = {HOFF_POSTED};
      bins unexp_full = {HOFF_UNEXP};
      bins age_walk = {HOFF_AGE};
    }
  endgroup

  cg_handoff cover_handoff = new;

  always_ff @(posedge i_clk) begin
    if (i_rst_n && o_evt_valid && i_evt_ready && (o_evt.kind == EVT_HANDOFF)) begin
      cover_handoff.sample(evt_handoff.reason);
    end
  end

endmodule

module brg_cover_mask
  import brg_pkg::*;
  import brg_match_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic walk_start,
    input op_t  walk_op,
    input logic append,
    input logic cancel,
    input op_t  s2_op,
    input logic decide,
    input logic post_found,
    input logic walk_over
);

  typedef enum logic [1:0] {
    MASK_ZERO  = 2'd0,
    MASK_ONES  = 2'd1,
    MASK_OTHER = 2'd2
  } mask_kind_e;

  function automatic mask_kind_e kind_of(input logic [TAG_W-1:0] mask);
    if (mask == '0) return MASK_ZERO;
    if (mask == '1) return MASK_ONES;
    return MASK_OTHER;
  endfunction

  // list walked by a post, by index and mask kind
  covergroup cg_post_walk with function sample (logic [1:0] index, mask_kind_e kind);
    cp_form: coverpoint {
      index, kind
    } {
      bins exact = {{2'd0, MASK_ZERO}};
      bins any_source = {{2'd1, MASK_ZERO}};
      bins any_tag = {{2'd2, MASK_ONES}};
      bins masked = {{2'd2, MASK_OTHER}};
      bins both_wildcards = {{2'd3, MASK_ONES}};
      bins masked_any_source = {{2'd3, MASK_OTHER}};
    }
  endgroup

  // placement of a stored post
  covergroup cg_post_place with function sample (logic [1:0] index, mask_kind_e kind);
    cp_form: coverpoint {
      index, kind
    } {
      bins exact = {{2'd0, MASK_ZERO}};
      bins any_source = {{2'd1, MASK_ZERO}};
      bins any_tag = {{2'd2, MASK_ONES}};
      bins masked = {{2'd2, MASK_OTHER}};
      bins both_wildcards = {{2'd3, MASK_ONES}};
      bins masked_any_source = {{2'd3, MASK_OTHER}};
    }
  endgroup

  // chain walked by a cancel
  covergroup cg_cancel with function sample (logic [1:0] index, mask_kind_e kind);
    cp_form: coverpoint {
      index, kind
    } {
      bins exact = {{2'd0, MASK_ZERO}};
      bins any_source = {{2'd1, MASK_ZERO}};
      bins any_tag = {{2'd2, MASK_ONES}};
      bins masked = {{2'd2, MASK_OTHER}};
      bins both_wildcards = {{2'd3, MASK_ONES}};
      bins masked_any_source = {{2'd3, MASK_OTHER}};
    }
  endgroup

  cg_post_walk cover_post_walk = new;
  cg_post_place cover_post_place = new;
  cg_cancel cover_cancel = new;

  // outcome of a masked age list walk
  covergroup cg_age_walk with function sample (logic [1:0] outcome);
    cp_outcome: coverpoint outcome {bins found = {2'd0}; bins stored = {2'd1}; bins over = {2'd2};}
  endgroup

  cg_age_walk cover_age_walk = new;

  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      if (walk_start && (walk_op.kind == OP_POST)) begin
        cover_post_walk.sample(walk_op.index, kind_of(walk_op.mask));
      end
      if (append) begin
        cover_post_place.sample(s2_op.index, kind_of(s2_op.mask));
      end
      if (cancel) begin
        cover_cancel.sample(s2_op.index, kind_of(s2_op.mask));
      end
      if (decide && (s2_op.index == 2'd3) && (kind_of(s2_op.mask) == MASK_OTHER)) begin
        cover_age_walk.sample(post_found ? 2'd0 : walk_over ? 2'd2 : 2'd1);
      end
    end
  end

endmodule

module brg_cover_purge (
    input logic i_clk,
    input logic i_rst_n,
    input logic hdr_wait,
    input logic row_wait
);

  // purge waiting on a lock held by an operation
  covergroup cg_purge_wait with function sample (logic [1:0] lock);
    cp_lock: coverpoint lock {bins header = {2'b01}; bins row = {2'b10};}
  endgroup

  cg_purge_wait cover_purge_wait = new;

  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      if (hdr_wait) begin
        cover_purge_wait.sample(2'b01);
      end
      if (row_wait) begin
        cover_purge_wait.sample(2'b10);
      end
    end
  end

endmodule

bind brg_match brg_cover_match #(
    .NUM_POST_LISTS (NUM_INDEX),
    .NUM_UNEXP_LISTS(NUM_HASHED),
    .POST_LEN_W     (LEN_W),
    .UNEXP_LEN_W    (ULEN_W)
) u_cover_match (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .post_bin_rd_en (post_bin_rd_en),
    .post_bin_len   (post_bin_len),
    .unexp_bin_rd_en(unexp_bin_rd_en),
    .unexp_bin_len  (unexp_bin_len[NUM_HASHED-1:0]),
    .o_evt_valid    (o_evt_valid),
    .i_evt_ready    (i_evt_ready),
    .o_evt          (o_evt)
);

bind brg_mctl_purge brg_cover_purge u_cover_purge (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .hdr_wait(i_at_late && (state_r == ST_HDR_LOCK) && hdr_clash),
    .row_wait(i_at_late && (state_r == ST_ROW_LOCK) && row_clash)
);

bind brg_mctl brg_cover_mask u_cover_mask (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .walk_start(o_unexp_walk_start),
    .walk_op   (s1_r.op),
    .append    (at_write && do_post_append_r),
    .cancel    (at_bins && s2_valid_r && s2_r.probe && (s2_r.op.kind == OP_CANCEL)),
    .s2_op     (s2_r.op),
    .decide    (at_bins && s2_valid_r && s2_r.probe && (s2_r.op.kind == OP_POST)),
    .post_found(i_unexp_cand_found),
    .walk_over (i_unexp_walk_over)
);

module brg_cover_ctx (
    input logic i_clk,
    input logic i_rst_n,
    input logic upd,
    input logic upd_wr,
    input logic upd_last,
    input logic scan,
    input logic scan_wr,
    input logic scan_last
);

  // where a count word is taken from, the table or a write still on its way
  covergroup cg_count_source with function sample (logic [1:0] source);
    cp_source: coverpoint source {
      bins stored = {2'd0};
      bins write = {2'd1};
      bins last_write = {2'd2};
    }
  endgroup

  cg_count_source cover_count_source = new;

  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      if (upd) begin
        cover_count_source.sample(upd_wr ? 2'd1 : upd_last ? 2'd2 : 2'd0);
      end
      if (scan) begin
        cover_count_source.sample(scan_wr ? 2'd1 : scan_last ? 2'd2 : 2'd0);
      end
    end
  end

endmodule

bind brg_mctl_ctx brg_cover_ctx u_cover_ctx (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .upd      (upd_r),
    .upd_wr   (wr_r && (wr_ctx_r == upd_ctx_r)),
    .upd_last (last_r && (last_ctx_r == upd_ctx_r)),
    .scan     (i_scan_allow && !init_busy_r),
    .scan_wr  (wr_r && (wr_ctx_r == scan_ctx_r)),
    .scan_last(last_r && (last_ctx_r == scan_ctx_r))
);

module brg_cover_ctx_range
  import brg_pkg::*;
(
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic  [NUM_PORTS-1:0]      mreq_take,
    input mreq_t [NUM_PORTS-1:0]      mreq,
    input logic                       cmd_take,
    input logic  [   RCMD_W-1:0]      cmd_data
);

  rcmd_t cmd;

  assign cmd = rcmd_t'(cmd_data);

  // operations on a context past the last one
  covergroup cg_ctx_range with function sample (logic [1:0] kind);
    cp_kind: coverpoint kind {
      bins message = {2'd0};
      bins post = {2'd1};
      bins cancel = {2'd2};
      bins state_command = {2'd3};
    }
  endgroup

  cg_ctx_range cover_ctx_range = new;

  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (mreq_take[p] && (32'(mreq[p].ctx) >= NUM_CTX)) begin
          cover_ctx_range.sample(2'd0);
        end
      end
      if (cmd_take && (32'(cmd.ctx) >= NUM_CTX)) begin
        case (cmd.op)
          RCMD_POST: cover_ctx_range.sample(2'd1);
          RCMD_CANCEL: cover_ctx_range.sample(2'd2);
          RCMD_CTX_ENABLE, RCMD_CTX_DISABLE, RCMD_RESUME_CTX: cover_ctx_range.sample(2'd3);
          default: ;
        endcase
      end
    end
  end

endmodule

bind brg_match brg_cover_ctx_range u_cover_ctx_range (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .mreq_take(i_mreq_valid & o_mreq_ready),
    .mreq     (i_mreq),
    .cmd_take (i_cmd_tvalid && o_cmd_tready),
    .cmd_data (i_cmd_tdata)
);
