module brg_mctl_ctx
  import brg_pkg::*;
  import brg_match_pkg::*;
#(
    parameter  int NUM_CTX        = brg_pkg::NUM_CTX,
    parameter  int POSTED_ENTRIES = brg_pkg::POSTED_ENTRIES,
    parameter  int UNEXP_ENTRIES  = brg_pkg::UNEXP_ENTRIES,
    parameter  int PENDING_W      = 12,
    parameter  int NUM_BUSY       = 3,
    localparam int CTX_IDX_W      = (NUM_CTX > 1) ? $clog2(NUM_CTX) : 1,
    localparam int ENTRY_W        = $clog2(POSTED_ENTRIES + UNEXP_ENTRIES + 1),
    localparam int STEP_W         = $clog2(NUM_STREAMS + 1)
) (
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    output logic                                         o_init_done,
    // state of every context, for the issue lookups
    output ctx_state_e  [    NUM_CTX-1:0]                o_state,
    output purge_kind_e [    NUM_CTX-1:0]                o_kind,
    input  logic                                         i_state_wr_en,
    input  logic        [  CTX_IDX_W-1:0]                i_state_wr_ctx,
    input  ctx_state_e                                   i_state_wr_state,
    input  purge_kind_e                                  i_state_wr_kind,
    // entries held and results not yet delivered
    output logic        [    NUM_CTX-1:0]                o_has_entries,
    input  logic                                         i_entry_inc,
    input  logic                                         i_entry_dec,
    input  logic        [  CTX_IDX_W-1:0]                i_entry_ctx,
    input  logic                                         i_result_en,
    input  logic        [  CTX_IDX_W-1:0]                i_result_ctx,
    input  logic        [NUM_STREAMS-1:0]                i_mdlv_valid,
    input  mdlv_t       [NUM_STREAMS-1:0]                i_mdlv,
    // post sequence
    input  logic                                         i_seq_rd_en,
    input  logic        [  CTX_IDX_W-1:0]                i_seq_rd_ctx,
    output logic        [      SEQ_W-1:0]                o_seq,
    input  logic                                         i_seq_wr_en,
    input  logic        [  CTX_IDX_W-1:0]                i_seq_wr_ctx,
    input  logic        [      SEQ_W-1:0]                i_seq_wr_data,
    // end of a purge, counts read in the cycle before the check, one context
    // checked per allowed cycle
    input  logic                                         i_scan_read,
    input  logic                                         i_scan_allow,
    input  logic        [   NUM_BUSY-1:0]                i_busy_valid,
    input  logic        [   NUM_BUSY-1:0][CTX_IDX_W-1:0] i_busy_ctx,
    output logic                                         o_done_valid,
    output logic        [  CTX_IDX_W-1:0]                o_done_ctx,
    output purge_kind_e                                  o_done_kind,
    // context read, in a cycle allowed here and free of sequence writes
    input  logic                                         i_peek_valid,
    input  logic        [  CTX_IDX_W-1:0]                i_peek_ctx,
    input  logic                                         i_peek_allow,
    output logic                                         o_peek_done,
    output ctx_peek_t                                    o_peek
);

  ctx_state_e [NUM_CTX-1:0] state_r;
  purge_kind_e [NUM_CTX-1:0] kind_r;

  // delivery decode
  logic [NUM_STREAMS-1:0] mdlv_hit;
  logic [NUM_STREAMS-1:0][CTX_IDX_W-1:0] mdlv_ctx;

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_mdlv
    assign mdlv_hit[s] = i_mdlv_valid[s] && (32'(i_mdlv[s].ctx) < NUM_CTX);
    assign mdlv_ctx[s] = CTX_IDX_W'(i_mdlv[s].ctx);
  end

  // deliveries per context
  // Up to NUM_STREAMS deliveries of different contexts arrive in one cycle, so
  // this count stays in flops. The pending count is the result count of the
  // count table less this one, both wrapping at PENDING_W bits.
  logic [NUM_CTX-1:0][PENDING_W-1:0] delivered_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      delivered_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        logic [STEP_W-1:0] step;
        step = '0;
        for (int s = 0; s < NUM_STREAMS; s++) begin
          if (mdlv_hit[s] && (32'(mdlv_ctx[s]) == c)) begin
            step = step + 1'b1;
          end
        end
        delivered_r[c] <= delivered_r[c] + PENDING_W'(step);
      end
    end
  end

  // context looked at by the end-of-purge scanner
  logic [CTX_IDX_W-1:0] scan_ctx_r;

  // count table: entries held and results raised, one word per context
  typedef struct packed {
    logic [ENTRY_W-1:0]   entries;
    logic [PENDING_W-1:0] results;
  } count_t;

  // init sweep of the count and post sequence tables
  logic init_busy_r;
  logic [CTX_IDX_W-1:0] init_ctx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_busy_r <= 1'b1;
      init_ctx_r  <= '0;
    end else if (init_busy_r) begin
      init_ctx_r <= init_ctx_r + 1'b1;
      if (32'(init_ctx_r) == NUM_CTX - 1) begin
        init_busy_r <= 1'b0;
      end
    end
  end

  assign o_init_done = !init_busy_r;

  // count updates
  // A result is moved from slot 1 to slot 2, so that the scanner has the read
  // port alone in slot 1. The write comes two cycles after the read, so the
  // two words still on their way to the table are forwarded.
  logic result_r;
  logic [CTX_IDX_W-1:0] result_ctx_r;
  logic upd_req;
  logic [CTX_IDX_W-1:0] upd_req_ctx;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result_r <= 1'b0;
    end else begin
      result_r <= i_result_en;
    end
  end

  always_ff @(posedge i_clk) begin
    result_ctx_r <= i_result_ctx;
  end

  assign upd_req = i_entry_inc || i_entry_dec || result_r;
  assign upd_req_ctx = (i_entry_inc || i_entry_dec) ? i_entry_ctx : result_ctx_r;

  logic upd_r;
  logic upd_inc_r;
  logic upd_dec_r;
  logic upd_result_r;
  logic [CTX_IDX_W-1:0] upd_ctx_r;
  logic wr_r;
  logic [CTX_IDX_W-1:0] wr_ctx_r;
  count_t wr_count_r;
  logic last_r;
  logic [CTX_IDX_W-1:0] last_ctx_r;
  count_t last_count_r;
  count_t rd_count;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      upd_r  <= 1'b0;
      wr_r   <= 1'b0;
      last_r <= 1'b0;
    end else begin
      upd_r  <= upd_req;
      wr_r   <= upd_r || init_busy_r;
      last_r <= wr_r;
    end
  end

  always_ff @(posedge i_clk) begin
    upd_inc_r    <= i_entry_inc;
    upd_dec_r    <= i_entry_dec;
    upd_result_r <= result_r && !(i_entry_inc || i_entry_dec);
    upd_ctx_r    <= upd_req_ctx;
    last_ctx_r   <= wr_ctx_r;
    last_count_r <= wr_count_r;
  end

  function automatic count_t forward(input logic [CTX_IDX_W-1:0] ctx, input count_t stored,
                                     input logic wr_valid, input logic [CTX_IDX_W-1:0] wr_ctx,
                                     input count_t wr_count, input logic last_valid,
                                     input logic [CTX_IDX_W-1:0] last_ctx,
                                     input count_t last_count);
    if (wr_valid && (wr_ctx == ctx)) begin
      return wr_count;
    end
    if (last_valid && (last_ctx == ctx)) begin
      return last_count;
    end
    return stored;
  endfunction

  count_t upd_count;
  count_t upd_count_nxt;
  logic upd_nonzero;

  always_comb begin
    upd_count = forward(upd_ctx_r, rd_count, wr_r, wr_ctx_r, wr_count_r, last_r, last_ctx_r,
                        last_count_r);
    upd_count_nxt = upd_count;
    if (upd_inc_r) begin
      upd_count_nxt.entries = upd_count.entries + 1'b1;
    end
    if (upd_dec_r) begin
      upd_count_nxt.entries = upd_count.entries - 1'b1;
    end
    if (upd_result_r) begin
      upd_count_nxt.results = upd_count.results + 1'b1;
    end
    upd_nonzero = upd_inc_r || (upd_count.entries != ENTRY_W'(1));
  end

  always_ff @(posedge i_clk) begin
    if (init_busy_r) begin
      wr_ctx_r   <= init_ctx_r;
      wr_count_r <= '0;
    end else begin
      wr_ctx_r   <= upd_ctx_r;
      wr_count_r <= upd_count_nxt;
    end
  end

  // a context holds entries, exact in the cycle after its update
  logic [NUM_CTX-1:0] nonzero_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      nonzero_r <= '0;
    end else if (upd_r && (upd_inc_r || upd_dec_r)) begin
      nonzero_r[upd_ctx_r] <= upd_nonzero;
    end
  end

  always_comb begin
    o_has_entries = nonzero_r;
    if (upd_r && (upd_inc_r || upd_dec_r)) begin
      o_has_entries[upd_ctx_r] = upd_nonzero;
    end
  end

  brg_ram_2p #(
      .DEPTH(NUM_CTX),
      .WIDTH($bits(count_t))
  ) u_count (
      .i_clk    (i_clk),
      .i_wr_en  (wr_r),
      .i_wr_addr(wr_ctx_r),
      .i_wr_data(wr_count_r),
      .i_rd_en  (upd_req || i_scan_read),
      .i_rd_addr(upd_req ? upd_req_ctx : scan_ctx_r),
      .o_rd_data(rd_count)
  );

  // scanner for purges that have nothing left
  // A result raised in slot 1 is still on its way to the table at the check,
  // and its delivery cannot have come yet, so the context is not done.
  logic scan_busy;
  logic scan_hit;
  // the scanner takes only the result count, entries are tested on the flags
  /* verilator lint_off UNUSEDSIGNAL */
  count_t scan_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PENDING_W-1:0] scan_undelivered;
  logic scan_pending;

  always_comb begin
    scan_busy = 1'b0;
    for (int b = 0; b < NUM_BUSY; b++) begin
      if (i_busy_valid[b] && (i_busy_ctx[b] == scan_ctx_r)) begin
        scan_busy = 1'b1;
      end
    end
  end

  assign scan_count = forward(scan_ctx_r, rd_count, wr_r, wr_ctx_r, wr_count_r, last_r, last_ctx_r,
                              last_count_r);
  assign scan_undelivered = scan_count.results - delivered_r[scan_ctx_r];
  assign scan_pending = (scan_undelivered != '0) ||
      (result_r && (result_ctx_r == scan_ctx_r));

  // a hand-off keeps its entries until resume or disable, so it waits for deliveries only
  assign scan_hit = (state_r[scan_ctx_r] == CTX_PURGING) &&
      (!o_has_entries[scan_ctx_r] || (kind_r[scan_ctx_r] == PURGE_HANDOFF)) &&
      !scan_pending && !scan_busy;
  assign o_done_valid = scan_hit && i_scan_allow;
  assign o_done_ctx = scan_ctx_r;
  assign o_done_kind = kind_r[scan_ctx_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_ctx_r <= '0;
    end else if (i_scan_allow) begin
      scan_ctx_r <= (32'(scan_ctx_r) == NUM_CTX - 1) ? '0 : scan_ctx_r + 1'b1;
    end
  end

  // state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= '{default: CTX_DISABLED};
      kind_r  <= '{default: PURGE_DISABLE};
    end else begin
      if (o_done_valid) begin
        unique case (kind_r[scan_ctx_r])
          PURGE_DISABLE: state_r[scan_ctx_r] <= CTX_DISABLED;
          PURGE_HANDOFF: state_r[scan_ctx_r] <= CTX_SOFTWARE;
          default:       state_r[scan_ctx_r] <= CTX_ACTIVE;
        endcase
      end
      if (i_state_wr_en) begin
        state_r[i_state_wr_ctx] <= i_state_wr_state;
        kind_r[i_state_wr_ctx]  <= i_state_wr_kind;
      end
    end
  end

  assign o_state = state_r;
  assign o_kind  = kind_r;

  // context read
  // The state is taken in the cycle of the sequence read, so that an enable,
  // which writes both in one cycle, is seen whole or not at all.
  logic peek_pend_r;
  logic [CTX_IDX_W-1:0] peek_ctx_r;
  logic peek_read;
  logic peek_data_r;
  logic done_r;
  ctx_state_e peek_state_r;
  ctx_peek_t peek_r;

  assign peek_read = peek_pend_r && i_peek_allow && !i_seq_rd_en && !i_seq_wr_en;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      peek_pend_r <= 1'b0;
      peek_data_r <= 1'b0;
      done_r      <= 1'b0;
    end else begin
      if (i_peek_valid) begin
        peek_pend_r <= 1'b1;
      end else if (peek_read) begin
        peek_pend_r <= 1'b0;
      end
      peek_data_r <= peek_read;
      done_r      <= peek_data_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_peek_valid) begin
      peek_ctx_r <= i_peek_ctx;
    end
    if (peek_read) begin
      peek_state_r <= state_r[peek_ctx_r];
    end
    if (peek_data_r) begin
      peek_r.state    <= peek_state_r;
      peek_r.next_seq <= o_seq;
    end
  end

  assign o_peek_done = done_r;
  assign o_peek = peek_r;

  // post sequence table
  // The init sweep writes zero in the cycles of the count table sweep. No read,
  // write or context read reaches the table before the sweep has ended.
  logic [CTX_IDX_W-1:0] seq_addr;
  logic [SEQ_W-1:0] seq_wdata;

  always_comb begin
    if (i_seq_wr_en) begin
      seq_addr = i_seq_wr_ctx;
    end else if (i_seq_rd_en) begin
      seq_addr = i_seq_rd_ctx;
    end else if (init_busy_r) begin
      seq_addr = init_ctx_r;
    end else begin
      seq_addr = peek_ctx_r;
    end
  end

  assign seq_wdata = init_busy_r ? '0 : i_seq_wr_data;

  brg_ram_1p #(
      .DEPTH(NUM_CTX),
      .WIDTH(SEQ_W)
  ) u_seq (
      .i_clk  (i_clk),
      .i_en   (i_seq_rd_en || i_seq_wr_en || peek_read || init_busy_r),
      .i_we   (i_seq_wr_en || init_busy_r),
      .i_addr (seq_addr),
      .i_wdata(seq_wdata),
      .o_rdata(o_seq)
  );

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_seq_rd_en && i_seq_wr_en))
  else $error("brg_mctl_ctx: sequence read and write in one cycle");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_entry_inc && i_entry_dec))
  else $error("brg_mctl_ctx: entry count raised and lowered in one cycle");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !((i_entry_inc || i_entry_dec) && result_r) && !(upd_req && i_scan_read))
  else $error("brg_mctl_ctx: two reads of the count table in one cycle");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) init_busy_r |-> !upd_req && !i_result_en)
  else $error("brg_mctl_ctx: count update during the init sweep");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      init_busy_r |-> !i_seq_rd_en && !i_seq_wr_en && !i_peek_valid && !peek_pend_r)
  else $error("brg_mctl_ctx: post sequence access during the init sweep");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      upd_r && upd_dec_r |-> upd_count.entries != '0)
  else $error("brg_mctl_ctx: entry count of context %0d below zero", upd_ctx_r);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      upd_r && upd_inc_r |-> upd_count.entries != '1)
  else $error("brg_mctl_ctx: entry count of context %0d overflows", upd_ctx_r);

  // a delivery without its result wraps the pending count to the top of its range
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_scan_allow && !init_busy_r |->
      !scan_undelivered[PENDING_W-1])
  else $error("brg_mctl_ctx: more deliveries than results for context %0d", scan_ctx_r);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_peek_valid |-> !peek_pend_r)
  else $error("brg_mctl_ctx: context read requested while one is pending");

  // the read window needs its answer within 8 cycles
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_peek_valid |-> ##[1:8] o_peek_done)
  else $error("brg_mctl_ctx: context read not answered within 8 cycles");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_state_wr_en |-> !(o_done_valid && scan_ctx_r == i_state_wr_ctx))
  else $error("brg_mctl_ctx: purge end and state write on one context");

endmodule
