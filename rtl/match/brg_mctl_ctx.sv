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
    localparam int ENTRY_W        = $clog2(POSTED_ENTRIES + UNEXP_ENTRIES + 1)
) (
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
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
    // end of a purge, one context checked per allowed cycle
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
  logic [NUM_CTX-1:0][ENTRY_W-1:0] entries_r;
  logic [NUM_CTX-1:0][PENDING_W-1:0] pending_r;

  // delivery decode
  logic [NUM_STREAMS-1:0] mdlv_hit;
  logic [NUM_STREAMS-1:0][CTX_IDX_W-1:0] mdlv_ctx;

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_mdlv
    assign mdlv_hit[s] = i_mdlv_valid[s] && (32'(i_mdlv[s].ctx) < NUM_CTX);
    assign mdlv_ctx[s] = CTX_IDX_W'(i_mdlv[s].ctx);
  end

  // scanner for purges that have nothing left
  logic [CTX_IDX_W-1:0] scan_ctx_r;
  logic scan_busy;
  logic scan_hit;

  always_comb begin
    scan_busy = 1'b0;
    for (int b = 0; b < NUM_BUSY; b++) begin
      if (i_busy_valid[b] && (i_busy_ctx[b] == scan_ctx_r)) begin
        scan_busy = 1'b1;
      end
    end
  end

  // a hand-off keeps its entries until resume or disable, so it waits for deliveries only
  assign scan_hit = (state_r[scan_ctx_r] == CTX_PURGING) &&
      ((entries_r[scan_ctx_r] == '0) || (kind_r[scan_ctx_r] == PURGE_HANDOFF)) &&
      (pending_r[scan_ctx_r] == '0) && !scan_busy;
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

  // state, entry and pending counts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r   <= '{default: CTX_DISABLED};
      kind_r    <= '{default: PURGE_DISABLE};
      entries_r <= '0;
      pending_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        logic [PENDING_W-1:0] pending;
        pending = pending_r[c];
        if (i_result_en && (32'(i_result_ctx) == c)) begin
          pending = pending + 1'b1;
        end
        for (int s = 0; s < NUM_STREAMS; s++) begin
          if (mdlv_hit[s] && (32'(mdlv_ctx[s]) == c)) begin
            pending = pending - 1'b1;
          end
        end
        pending_r[c] <= pending;
      end
      if (i_entry_inc) begin
        entries_r[i_entry_ctx] <= entries_r[i_entry_ctx] + 1'b1;
      end else if (i_entry_dec) begin
        entries_r[i_entry_ctx] <= entries_r[i_entry_ctx] - 1'b1;
      end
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

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      o_has_entries[c] = (entries_r[c] != '0);
    end
  end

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
  logic [CTX_IDX_W-1:0] seq_addr;

  always_comb begin
    if (i_seq_wr_en) begin
      seq_addr = i_seq_wr_ctx;
    end else if (i_seq_rd_en) begin
      seq_addr = i_seq_rd_ctx;
    end else begin
      seq_addr = peek_ctx_r;
    end
  end

  brg_ram_1p #(
      .DEPTH(NUM_CTX),
      .WIDTH(SEQ_W)
  ) u_seq (
      .i_clk  (i_clk),
      .i_en   (i_seq_rd_en || i_seq_wr_en || peek_read),
      .i_we   (i_seq_wr_en),
      .i_addr (seq_addr),
      .i_wdata(i_seq_wr_data),
      .o_rdata(o_seq)
  );

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_seq_rd_en && i_seq_wr_en))
  else $error("brg_mctl_ctx: sequence read and write in one cycle");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_entry_inc && i_entry_dec))
  else $error("brg_mctl_ctx: entry count raised and lowered in one cycle");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_entry_dec |-> entries_r[i_entry_ctx] != '0)
  else $error("brg_mctl_ctx: entry count of context %0d below zero", i_entry_ctx);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_entry_inc |-> entries_r[i_entry_ctx] != '1)
  else $error("brg_mctl_ctx: entry count of context %0d overflows", i_entry_ctx);

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_mdlv_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        mdlv_hit[s] |-> pending_r[mdlv_ctx[s]] != '0 || (i_result_en && i_result_ctx == mdlv_ctx[s]))
    else $error("brg_mctl_ctx: delivery for context %0d without a result", mdlv_ctx[s]);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_peek_valid |-> !peek_pend_r)
  else $error("brg_mctl_ctx: context read requested while one is pending");

  // the read window needs its answer within 8 cycles
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_peek_valid |-> ##[1:8] o_peek_done)
  else $error("brg_mctl_ctx: context read not answered within 8 cycles");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_state_wr_en |-> !(o_done_valid && scan_ctx_r == i_state_wr_ctx))
  else $error("brg_mctl_ctx: purge end and state write on one context");

endmodule
