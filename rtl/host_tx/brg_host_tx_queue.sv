module brg_host_tx_queue
  import brg_pkg::*;
  import brg_host_tx_pkg::*;
#(
    parameter int BUF_FLITS = brg_pkg::HOSTTX_FLITS
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    // new packet from the writer, registered, a cycle after its header write
    input  logic                    i_enq_valid,
    input  logic  [    CLASS_W-1:0] i_enq_cls,
    input  desc_t                   i_enq_desc,
    // oldest packet of each class not yet taken by dispatch
    output logic  [NUM_CLASSES-1:0] o_head_valid,
    output desc_t [NUM_CLASSES-1:0] o_head_desc,
    // head of the next cycle when it is not taken in this one
    output desc_t [NUM_CLASSES-1:0] o_next_desc,
    // dispatch
    input  logic                    i_pop_valid,
    input  logic  [    CLASS_W-1:0] i_pop_cls,
    input  logic                    i_commit_valid,
    input  logic  [    CLASS_W-1:0] i_commit_cls,
    input  logic                    i_rewind_valid,
    input  logic  [    CLASS_W-1:0] i_rewind_cls,
    input  logic  [     SLOT_W-1:0] i_rewind_hdr
);

  localparam int VIEW_DEPTH = 2;
  localparam int CNT_W = $clog2(BUF_FLITS + 1);
  localparam logic [CNT_W-1:0] CNT_ONE = CNT_W'(1);

  // prefetched descriptors, entry 0 oldest
  logic [NUM_CLASSES-1:0][VIEW_DEPTH-1:0] view_valid_r;
  desc_t [NUM_CLASSES-1:0][VIEW_DEPTH-1:0] view_r;
  logic [NUM_CLASSES-1:0][VIEW_DEPTH-1:0] view_valid_nxt;
  desc_t [NUM_CLASSES-1:0][VIEW_DEPTH-1:0] view_nxt;

  // per class queue state
  logic [NUM_CLASSES-1:0][CNT_W-1:0] qcount_r;
  logic [NUM_CLASSES-1:0][CNT_W-1:0] unfetched_r;
  logic [NUM_CLASSES-1:0][SLOT_W-1:0] next_hdr_r;
  logic [NUM_CLASSES-1:0][SLOT_W-1:0] tail_r;
  logic [NUM_CLASSES-1:0][CNT_W-1:0] qcount_nxt;
  logic [NUM_CLASSES-1:0][CNT_W-1:0] unfetched_nxt;
  logic [NUM_CLASSES-1:0][SLOT_W-1:0] next_hdr_nxt;
  logic [NUM_CLASSES-1:0][SLOT_W-1:0] tail_nxt;

  // packet links, by header slot
  logic [SLOT_W-1:0] link_r[BUF_FLITS];

  // descriptor fetch, dropped when its class rewinds before the data returns
  logic [NUM_CLASSES-1:0] fetch_req;
  // the arbiter index is used, its one-hot grant is not
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_CLASSES-1:0] fetch_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CLASS_W-1:0] fetch_cls;
  logic fetch;
  logic [SLOT_W-1:0] fetch_hdr;
  logic fetch_pend_r;
  logic [CLASS_W-1:0] fetch_cls_r;
  logic fetch_cancel_r;
  desc_t fetch_data;
  logic fetch_ret;

  logic [NUM_CLASSES-1:0][1:0] view_count;

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      view_count[c] = 2'(view_valid_r[c][0]) + 2'(view_valid_r[c][1]);
      fetch_req[c] = (unfetched_r[c] != '0) &&
          (view_count[c] + 2'(fetch_pend_r && fetch_cls_r == CLASS_W'(c)) < 2'(VIEW_DEPTH));
    end
  end

  brg_rr_arb #(
      .N(NUM_CLASSES)
  ) u_fetch_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (fetch_req),
      .i_take     (fetch),
      .o_grant    (fetch_grant),
      .o_grant_idx(fetch_cls),
      .o_valid    (fetch)
  );

  assign fetch_hdr = next_hdr_r[fetch_cls];

  brg_ram_2p #(
      .DEPTH(BUF_FLITS),
      .WIDTH($bits(desc_t))
  ) u_desc (
      .i_clk    (i_clk),
      .i_wr_en  (i_enq_valid),
      .i_wr_addr(i_enq_desc.hdr),
      .i_wr_data(i_enq_desc),
      .i_rd_en  (fetch),
      .i_rd_addr(fetch_hdr),
      .o_rd_data(fetch_data)
  );

  assign fetch_ret = fetch_pend_r && !fetch_cancel_r &&
      !(i_rewind_valid && i_rewind_cls == fetch_cls_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_pend_r   <= 1'b0;
      fetch_cls_r    <= '0;
      fetch_cancel_r <= 1'b0;
    end else begin
      fetch_pend_r   <= fetch;
      fetch_cls_r    <= fetch_cls;
      fetch_cancel_r <= fetch && i_rewind_valid && i_rewind_cls == fetch_cls;
    end
  end

  // links are written only behind a live tail, so a freed slot is never touched
  always_ff @(posedge i_clk) begin
    if (i_enq_valid && qcount_r[i_enq_cls] != '0) begin
      link_r[tail_r[i_enq_cls]] <= i_enq_desc.hdr;
    end
  end

  always_comb begin
    view_valid_nxt = view_valid_r;
    view_nxt       = view_r;
    qcount_nxt     = qcount_r;
    unfetched_nxt  = unfetched_r;
    next_hdr_nxt   = next_hdr_r;
    tail_nxt       = tail_r;

    for (int c = 0; c < NUM_CLASSES; c++) begin
      logic enq;
      logic pop;
      logic ret;
      logic rewind;
      logic bypass;
      logic [CNT_W-1:0] left;
      logic [VIEW_DEPTH-1:0] vv;
      desc_t [VIEW_DEPTH-1:0] vd;

      enq = i_enq_valid && i_enq_cls == CLASS_W'(c);
      pop = i_pop_valid && i_pop_cls == CLASS_W'(c);
      ret = fetch_ret && fetch_cls_r == CLASS_W'(c);
      rewind = i_rewind_valid && i_rewind_cls == CLASS_W'(c);

      // a new packet goes straight to the view when nothing older waits in the buffer
      bypass = enq && (unfetched_r[c] == '0) && !rewind &&
          (view_count[c] + 2'(fetch_pend_r && fetch_cls_r == CLASS_W'(c)) < 2'(VIEW_DEPTH));

      // view: pop the oldest, then append fetched data, then the bypassed packet
      vv = view_valid_r[c];
      vd = view_r[c];
      if (pop) begin
        vv[0] = vv[1];
        vd[0] = vd[1];
        vv[1] = 1'b0;
      end
      if (ret) begin
        if (!vv[0]) begin
          vv[0] = 1'b1;
          vd[0] = fetch_data;
        end else begin
          vv[1] = 1'b1;
          vd[1] = fetch_data;
        end
      end
      if (bypass) begin
        if (!vv[0]) begin
          vv[0] = 1'b1;
          vd[0] = i_enq_desc;
        end else begin
          vv[1] = 1'b1;
          vd[1] = i_enq_desc;
        end
      end

      // fetch issue
      left = unfetched_r[c];
      if (fetch && fetch_cls == CLASS_W'(c)) begin
        left = left - CNT_ONE;
        next_hdr_nxt[c] = link_r[next_hdr_r[c]];
      end
      if (enq && !bypass) begin
        if (left == '0) begin
          next_hdr_nxt[c] = i_enq_desc.hdr;
        end
        left = left + CNT_ONE;
      end
      unfetched_nxt[c] = left;

      if (enq) begin
        tail_nxt[c] = i_enq_desc.hdr;
      end
      qcount_nxt[c] = qcount_r[c] + CNT_W'(enq) - CNT_W'(i_commit_valid && i_commit_cls == CLASS_W'(c));

      // rewind: everything not committed is fetched again from the failed packet
      if (rewind) begin
        vv = '0;
        unfetched_nxt[c] = qcount_r[c] + CNT_W'(enq);
        next_hdr_nxt[c] = i_rewind_hdr;
      end

      view_valid_nxt[c] = vv;
      view_nxt[c] = vd;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      view_valid_r <= '0;
      qcount_r     <= '0;
      unfetched_r  <= '0;
      next_hdr_r   <= '0;
      tail_r       <= '0;
    end else begin
      view_valid_r <= view_valid_nxt;
      qcount_r     <= qcount_nxt;
      unfetched_r  <= unfetched_nxt;
      next_hdr_r   <= next_hdr_nxt;
      tail_r       <= tail_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    view_r <= view_nxt;
  end

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      o_head_valid[c] = view_valid_r[c][0];
      o_head_desc[c]  = view_r[c][0];
      if (view_valid_r[c][0]) begin
        o_next_desc[c] = view_r[c][0];
      end else if (fetch_pend_r && fetch_cls_r == CLASS_W'(c)) begin
        o_next_desc[c] = fetch_data;
      end else begin
        o_next_desc[c] = i_enq_desc;
      end
    end
  end

  // assertions
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        32'(view_count[c]) + 32'(unfetched_r[c]) +
        32'(fetch_pend_r && !fetch_cancel_r && fetch_cls_r == CLASS_W'(c)) <= 32'(qcount_r[c]))
    else $error("brg_host_tx_queue: class %0d holds more than it was given", c);

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !view_valid_r[c][0] |-> !view_valid_r[c][1])
    else $error("brg_host_tx_queue: class %0d view has a hole", c);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pop_valid && !(i_rewind_valid && i_rewind_cls == i_pop_cls) |-> o_head_valid[i_pop_cls])
  else $error("brg_host_tx_queue: pop of an empty class");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_commit_valid |-> qcount_r[i_commit_cls] != '0)
  else $error("brg_host_tx_queue: commit of an empty class");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rewind_valid |-> qcount_r[i_rewind_cls] != '0)
  else $error("brg_host_tx_queue: rewind of an empty class");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_commit_valid && i_rewind_valid && i_commit_cls == i_rewind_cls))
  else $error("brg_host_tx_queue: commit and rewind of one class together");

endmodule
