module brg_egress
  import brg_pkg::*;
#(
    parameter int BUF_FLITS   = brg_pkg::EGRESS_FLITS,
    parameter int RSP_RESERVE = brg_pkg::EGRESS_RSP_RESERVE
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_run,
    // only the local nid is used here
    // verilator lint_off UNUSEDSIGNAL
    input  cfg_t                             i_cfg,
    // verilator lint_on UNUSEDSIGNAL
    // link state of this cycle, and the registered copy of brg_csr
    input  logic                             i_link_now,
    input  logic                             i_link_up,
    // packets from brg_host_tx
    input  logic                             i_alloc_valid,
    input  logic     [        VC_W-1:0]      i_alloc_vc,
    input  logic     [             6:0]      i_alloc_flits,
    input  logic                             i_wr_valid,
    input  logic     [      FLIT_W-1:0]      i_wr_data,
    input  side_t                            i_wr_side,
    output logic     [NUM_DATA_VCS-1:0][7:0] o_room,
    output logic     [             7:0]      o_rsp_spare,
    // ack records from brg_e2e
    input  logic                             i_ackrec_valid,
    input  ack_rec_t                         i_ackrec,
    output logic                             o_ackrec_ready,
    // own ingress
    input  logic                             i_rx_ctrl_valid,
    input  ctrl_t                            i_rx_ctrl,
    input  logic                             i_cr_due,
    // hint and init ack fields of the returns are set here, not taken
    // verilator lint_off UNUSEDSIGNAL
    input  ctrl_t                            i_cr,
    // verilator lint_on UNUSEDSIGNAL
    output logic                             o_cr_sent,
    output logic                             o_peer_restart,
    // link
    output logic                             o_tx_valid,
    output logic     [      FLIT_W-1:0]      o_tx_data,
    output side_t                            o_tx_side,
    input  logic                             i_tx_ready,
    // status for brg_adapt and brg_csr
    output logic     [             7:0]      o_depth,
    output logic     [    CREDIT_W+1:0]      o_missing,
    output logic                             o_cr_ready,
    output logic     [      HINT_W-1:0]      o_hint,
    output logic                             o_ack_room,
    output egr_cnt_t                         o_cnt
);

  localparam int SIDE_W = $bits(side_t);
  localparam int OUT_W = FLIT_W + SIDE_W;
  localparam int OUT_DEPTH = 4;
  localparam int OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int ACKQ_CNT_W = $clog2(ACK_REC_QUEUE + 1);
  localparam int MISS_W = CREDIT_W + 2;
  localparam int DVC_W = $clog2(NUM_DATA_VCS);

  typedef enum logic [1:0] {
    KIND_CTRL = 2'd0,
    KIND_ACK  = 2'd1,
    KIND_DATA = 2'd2
  } kind_e;

  // link state
  logic link_r;
  logic run_r;
  logic link_ok;
  logic flush;

  // buffer
  logic [NUM_DATA_VCS-1:0] q_avail;
  logic [NUM_DATA_VCS-1:0] q_first;
  logic [NUM_DATA_VCS-1:0] q_last;
  logic pop_valid;
  logic [VC_W-1:0] pop_vc;
  logic pop_read;
  logic [FLIT_W-1:0] rd_data;

  // ack records
  logic ackq_rst_n;
  logic ackq_push_ready;
  logic ackq_valid;
  logic ackq_pop;
  ack_rec_t ackq_head;
  logic [ACKQ_CNT_W-1:0] ackq_count;

  // received control
  logic rx_valid_r;
  // the init ack fields belong to the own ingress
  // verilator lint_off UNUSEDSIGNAL
  ctrl_t rx_r;
  // verilator lint_on UNUSEDSIGNAL
  logic rx_init;
  logic rx_plain;
  logic init_apply;
  logic rx_return;

  // credits
  logic [NUM_VCS-1:0][CREDIT_W-1:0] rsv_r;
  logic [NUM_VCS-1:0][CREDIT_W-1:0] rsv_nxt;
  logic [CREDIT_W-1:0] shared_r;
  logic [CREDIT_W-1:0] shared_nxt;
  logic [NUM_VCS-1:0] has_credit;
  logic applied_r;
  logic [INIT_SEQ_W-1:0] applied_seq_r;
  logic cr_ready_r;
  logic [MISS_W-1:0] init_total_r;
  logic [MISS_W-1:0] cur_total_r;
  logic [MISS_W-1:0] missing_r;
  logic [HINT_W-1:0] hint_r;
  logic restart_r;

  // owed init ack
  logic ack_owed_r;
  logic [INIT_SEQ_W-1:0] ack_seq_r;

  // packet state per data vc
  logic [NUM_DATA_VCS-1:0] in_prog_r;
  logic [NUM_DATA_VCS-1:0] in_prog_nxt;
  logic [NUM_DATA_VCS-1:0] drop_r;
  logic [NUM_DATA_VCS-1:0] drop_nxt;

  // issue
  logic [OUT_CNT_W-1:0] out_count;
  logic out_room;
  logic data_ok;
  logic ctrl_req;
  logic ack_req;
  logic [NUM_DATA_VCS-1:0] data_req;
  // the index alone drives the pop
  // verilator lint_off UNUSEDSIGNAL
  logic [NUM_DATA_VCS-1:0] data_grant;
  // verilator lint_on UNUSEDSIGNAL
  logic [DVC_W-1:0] data_grant_idx;
  logic data_any;
  logic issue_ctrl;
  logic issue_ack;
  logic issue_data;
  logic [NUM_DATA_VCS-1:0] drop_req;
  logic drop_pop;
  logic [DVC_W-1:0] drop_idx;
  logic spend;
  logic [VC_W-1:0] spend_vc;
  logic spend_rsv;
  ctrl_t ctrl_flit;
  ack_t ack_flit;

  // read stage, then crc stage
  logic s2_valid_r;
  kind_e s2_kind_r;
  side_t s2_side_r;
  logic [HDR_FIELDS_W-1:0] s2_fields_r;
  logic [FLIT_W-1:0] s2_flit;
  logic s3_valid_r;
  logic s3_crc_r;
  side_t s3_side_r;
  logic [FLIT_W-1:0] s3_flit_r;
  logic [CRC_W-1:0] s3_crc;
  logic [FLIT_W-1:0] s3_flit;
  logic out_push_ready;
  logic out_valid;
  logic [OUT_W-1:0] out_data;
  logic out_rst_n;
  logic tx_pop;
  logic tx_take;
  egr_cnt_t cnt_r;

  // discarded packets, counted out one pulse a cycle
  logic [7:0] pkts_open_r;
  logic [7:0] pkts_open_nxt;
  logic [7:0] discard_r;
  logic [7:0] discard_nxt;
  logic abandon_tail;
  logic alloc_r;
  logic alloc_down_r;

  // The link state is registered here in the same edge as in brg_csr, so the
  // flush fans out from a flop of this block and agrees with i_link_up in
  // every cycle. It empties the port in the cycle after i_link_now falls.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_r <= 1'b0;
      run_r  <= 1'b0;
    end else begin
      link_r <= i_link_now;
      run_r  <= i_run;
    end
  end

  // the reset term keeps the buffer quiet in the first reset cycle, before
  // the registers have taken their reset values
  assign link_ok = link_r && i_rst_n;
  assign flush   = !link_ok;

  brg_egress_buf #(
      .BUF_FLITS  (BUF_FLITS),
      .RSP_RESERVE(RSP_RESERVE)
  ) u_buf (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (flush),
      .i_alloc_valid(i_alloc_valid),
      .i_alloc_vc   (i_alloc_vc),
      .i_alloc_flits(i_alloc_flits),
      .i_wr_valid   (i_wr_valid),
      .i_wr_data    (i_wr_data),
      .i_wr_side    (i_wr_side),
      .o_room       (o_room),
      .o_rsp_spare  (o_rsp_spare),
      .o_depth      (o_depth),
      .o_avail      (q_avail),
      .o_first      (q_first),
      .o_last       (q_last),
      .i_pop_valid  (pop_valid),
      .i_pop_vc     (pop_vc),
      .i_pop_read   (pop_read),
      .o_rd_data    (rd_data)
  );

  // ack record queue, emptied while the link is down
  assign ackq_rst_n = i_rst_n && !flush;

  brg_fifo #(
      .WIDTH($bits(ack_rec_t)),
      .DEPTH(ACK_REC_QUEUE)
  ) u_ackq (
      .i_clk       (i_clk),
      .i_rst_n     (ackq_rst_n),
      .i_push_valid(i_ackrec_valid && run_r),
      .o_push_ready(ackq_push_ready),
      .i_push_data (i_ackrec),
      .o_pop_valid (ackq_valid),
      .i_pop_ready (ackq_pop),
      .o_pop_data  (ackq_head),
      .o_count     (ackq_count)
  );

  // ready follows i_run a cycle late, when the registered link is valid, so a
  // record offered as i_run rises is kept rather than taken as a link down
  assign o_ackrec_ready = run_r && ackq_push_ready;
  assign o_ack_room = (ackq_count != ACKQ_CNT_W'(ACK_REC_QUEUE));

  // received control flits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rx_valid_r <= 1'b0;
    end else begin
      rx_valid_r <= i_rx_ctrl_valid && link_ok;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rx_ctrl_valid) begin
      rx_r <= i_rx_ctrl;
    end
  end

  // an init is applied unless it repeats the one applied and not yet
  // confirmed, under a number other than 0; the first control flit without
  // init after it confirms that the peer has the init ack
  assign rx_init = rx_valid_r && !flush && rx_r.init;
  assign rx_plain = rx_valid_r && !flush && !rx_r.init;
  assign init_apply = rx_init &&
      !(applied_r && !cr_ready_r && (rx_r.init_seq != '0) && (rx_r.init_seq == applied_seq_r));
  assign rx_return = rx_plain && applied_r;

  // issue select: control, then ack, then data vcs round-robin
  assign out_room = (32'(out_count) + 32'(s2_valid_r) + 32'(s3_valid_r)) < OUT_DEPTH;
  assign data_ok = link_ok && cr_ready_r && !ack_owed_r;

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_credit
    assign has_credit[v] = (rsv_r[v] != '0) || (shared_r != '0);
  end

  for (genvar v = 0; v < NUM_DATA_VCS; v++) begin : g_req
    assign data_req[v] = q_avail[v] && !drop_r[v] && data_ok && has_credit[v];
    assign drop_req[v] = q_avail[v] && drop_r[v] && link_ok;
  end

  assign ctrl_req = link_ok && (i_cr_due || ack_owed_r);
  assign ack_req  = ackq_valid && data_ok && has_credit[VC_ACK];

  brg_rr_arb #(
      .N(NUM_DATA_VCS)
  ) u_vc_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (data_req),
      .i_take     (issue_data),
      .o_grant    (data_grant),
      .o_grant_idx(data_grant_idx),
      .o_valid    (data_any)
  );

  assign issue_ctrl = out_room && ctrl_req;
  assign issue_ack  = out_room && !ctrl_req && ack_req;
  assign issue_data = out_room && !ctrl_req && !ack_req && data_any;
  assign ackq_pop   = issue_ack;

  // abandoned flits leave one per cycle when no flit is read
  always_comb begin
    drop_idx = '0;
    for (int v = NUM_DATA_VCS - 1; v >= 0; v--) begin
      if (drop_req[v]) begin
        drop_idx = DVC_W'(v);
      end
    end
  end

  assign drop_pop = !issue_data && (drop_req != '0);
  assign pop_valid = issue_data || drop_pop;
  assign pop_read = issue_data;
  assign pop_vc = issue_data ? VC_W'(data_grant_idx) : VC_W'(drop_idx);

  // credit spend, reserved first
  assign spend = issue_ack || issue_data;
  assign spend_vc = issue_ack ? VC_ACK : VC_W'(data_grant_idx);
  assign spend_rsv = (rsv_r[spend_vc] != '0);

  always_comb begin
    rsv_nxt = rsv_r;
    shared_nxt = shared_r;
    if (spend) begin
      if (spend_rsv) begin
        rsv_nxt[spend_vc] = rsv_r[spend_vc] - 1'b1;
      end else begin
        shared_nxt = shared_r - 1'b1;
      end
    end
    if (rx_return) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        rsv_nxt[v] = rsv_nxt[v] + rx_r.ret_rsv[v];
      end
      shared_nxt = shared_nxt + rx_r.ret_shared;
    end
    // an init sets the counters; a flit spent in the same cycle went out
    // under the old view and is dropped by the peer before the init ack
    if (init_apply) begin
      rsv_nxt = rx_r.ret_rsv;
      shared_nxt = rx_r.ret_shared;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      rsv_r         <= '0;
      shared_r      <= '0;
      applied_r     <= 1'b0;
      applied_seq_r <= '0;
      cr_ready_r    <= 1'b0;
      init_total_r  <= '0;
      cur_total_r   <= '0;
      missing_r     <= '0;
      hint_r        <= '0;
      ack_owed_r    <= 1'b0;
      ack_seq_r     <= '0;
      restart_r     <= 1'b0;
    end else begin
      rsv_r <= rsv_nxt;
      shared_r <= shared_nxt;
      cur_total_r <= MISS_W'(rsv_r[VC_REQ]) + MISS_W'(rsv_r[VC_RSP]) +
          MISS_W'(rsv_r[VC_ACK]) + MISS_W'(shared_r);
      missing_r <= (init_total_r > cur_total_r) ? init_total_r - cur_total_r : '0;
      // sequence 0 is a start-over of the peer; the own ingress decides
      // whether to answer it with a fresh init
      restart_r <= rx_init && (rx_r.init_seq == '0);
      if (rx_valid_r) begin
        hint_r <= rx_r.hint;
      end
      if (init_apply) begin
        applied_r <= 1'b1;
        applied_seq_r <= rx_r.init_seq;
        cr_ready_r <= 1'b0;
        init_total_r <= MISS_W'(rx_r.ret_rsv[VC_REQ]) + MISS_W'(rx_r.ret_rsv[VC_RSP]) +
            MISS_W'(rx_r.ret_rsv[VC_ACK]) + MISS_W'(rx_r.ret_shared);
      end else if (rx_plain && applied_r) begin
        cr_ready_r <= 1'b1;
      end
      if (rx_init) begin
        ack_owed_r <= 1'b1;
        ack_seq_r  <= rx_r.init_seq;
      end else if (issue_ctrl) begin
        ack_owed_r <= 1'b0;
      end
    end
  end

  assign o_cr_ready = cr_ready_r;
  assign o_missing = missing_r;
  assign o_hint = hint_r;
  assign o_peer_restart = restart_r;

  // packet state; an applied init abandons every packet started on the link
  always_comb begin
    in_prog_nxt = in_prog_r;
    drop_nxt = drop_r;
    if (issue_data) begin
      in_prog_nxt[data_grant_idx] = !q_last[data_grant_idx];
    end
    if (drop_pop && q_last[drop_idx]) begin
      drop_nxt[drop_idx] = 1'b0;
    end
    if (init_apply) begin
      drop_nxt = drop_nxt | in_prog_nxt;
      in_prog_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      in_prog_r <= '0;
      drop_r    <= '0;
    end else begin
      in_prog_r <= in_prog_nxt;
      drop_r    <= drop_nxt;
    end
  end

  // flit contents formed at issue
  always_comb begin
    ctrl_flit = '0;
    if (i_cr_due) begin
      ctrl_flit.init = i_cr.init;
      ctrl_flit.init_seq = i_cr.init_seq;
      ctrl_flit.ret_shared = i_cr.ret_shared;
      ctrl_flit.ret_rsv = i_cr.ret_rsv;
    end
    ctrl_flit.init_ack = ack_owed_r;
    ctrl_flit.init_ack_seq = ack_owed_r ? ack_seq_r : '0;
  end

  always_comb begin
    ack_flit = '0;
    ack_flit.dst_nid = ackq_head.dst_nid;
    ack_flit.src_nid = i_cfg.local_nid;
    ack_flit.count = ackq_head.count;
    ack_flit.pairs = ackq_head.pairs;
  end

  assign o_cr_sent = issue_ctrl && i_cr_due;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= issue_ctrl || issue_ack || issue_data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue_ctrl || issue_ack || issue_data) begin
      s2_side_r      <= '0;
      s2_side_r.pool <= spend_rsv ? POOL_RESERVED : POOL_SHARED;
      if (issue_ctrl) begin
        s2_kind_r      <= KIND_CTRL;
        s2_fields_r    <= HDR_FIELDS_W'(ctrl_flit);
        s2_side_r.ctrl <= 1'b1;
        s2_side_r.pool <= POOL_RESERVED;
      end else if (issue_ack) begin
        s2_kind_r      <= KIND_ACK;
        s2_fields_r    <= HDR_FIELDS_W'(ack_flit);
        s2_side_r.vc   <= VC_ACK;
        s2_side_r.head <= 1'b1;
        s2_side_r.tail <= 1'b1;
      end else begin
        s2_kind_r      <= KIND_DATA;
        s2_side_r.vc   <= VC_W'(data_grant_idx);
        s2_side_r.head <= q_first[data_grant_idx];
        s2_side_r.tail <= q_last[data_grant_idx];
      end
    end
  end

  // the read data is registered before the crc; header and ack flits carry
  // zero above the crc
  always_comb begin
    s2_flit = '0;
    if (s2_kind_r != KIND_DATA) begin
      s2_flit[HDR_FIELDS_W-1:0] = s2_fields_r;
    end else if (s2_side_r.head) begin
      s2_flit[HDR_FIELDS_W-1:0] = rd_data[HDR_FIELDS_W-1:0];
    end else begin
      s2_flit = rd_data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      s3_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_valid_r) begin
      s3_crc_r  <= (s2_kind_r == KIND_ACK) || (s2_kind_r == KIND_DATA && s2_side_r.head);
      s3_side_r <= s2_side_r;
      s3_flit_r <= s2_flit;
    end
  end

  // header crc
  assign s3_crc = hdr_crc(s3_flit_r[HDR_FIELDS_W-1:0]);

  always_comb begin
    s3_flit = s3_flit_r;
    if (s3_crc_r) begin
      s3_flit[CRC_LSB+:CRC_W] = s3_crc;
    end
  end

  // output queue; its depth covers the three-cycle issue loop at one flit per cycle
  assign out_rst_n = i_rst_n && !flush;

  brg_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .i_clk       (i_clk),
      .i_rst_n     (out_rst_n),
      .i_push_valid(s3_valid_r),
      .o_push_ready(out_push_ready),
      .i_push_data ({s3_side_r, s3_flit}),
      .o_pop_valid (out_valid),
      .i_pop_ready (tx_pop),
      .o_pop_data  (out_data),
      .o_count     (out_count)
  );

  // Nothing leaves from the cycle in which the link falls. The live state
  // covers that cycle, and the registered state covers the flush cycle, in
  // which the queue still holds flits from before a drop of a single cycle.
  assign o_tx_valid = out_valid && i_link_now && link_ok;
  assign o_tx_data = out_data[FLIT_W-1:0];
  assign o_tx_side = out_data[FLIT_W+:SIDE_W];
  assign tx_pop = i_tx_ready && i_link_now && link_ok;
  assign tx_take = o_tx_valid && i_tx_ready;

  // packets taken and not yet finished on the link; a link down discards
  // all of them at once and the counter pulses once for each afterwards
  assign abandon_tail = drop_pop && q_last[drop_idx];

  // an allocation is counted a cycle late, before its tail can be sent
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_r      <= 1'b0;
      alloc_down_r <= 1'b0;
    end else begin
      alloc_r      <= i_alloc_valid;
      alloc_down_r <= i_alloc_valid && flush;
    end
  end

  always_comb begin
    pkts_open_nxt = pkts_open_r;
    if (alloc_r && !alloc_down_r) begin
      pkts_open_nxt = pkts_open_nxt + 1'b1;
    end
    if ((issue_data && q_last[data_grant_idx]) || abandon_tail) begin
      pkts_open_nxt = pkts_open_nxt - 1'b1;
    end
    discard_nxt = discard_r - 8'(discard_r != '0) + 8'(abandon_tail);
    if (flush) begin
      discard_nxt = discard_nxt + pkts_open_r + 8'(alloc_r);
    end else if (alloc_down_r) begin
      discard_nxt = discard_nxt + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      pkts_open_r <= '0;
    end else begin
      pkts_open_r <= pkts_open_nxt;
    end
  end

  // counter pulses
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cnt_r     <= '0;
      discard_r <= '0;
    end else begin
      cnt_r.tx_pkt <= tx_take && !o_tx_side.ctrl && (o_tx_side.vc != VC_ACK) && o_tx_side.head;
      cnt_r.tx_ack <= tx_take && !o_tx_side.ctrl && (o_tx_side.vc == VC_ACK);
      cnt_r.tx_ctrl <= tx_take && o_tx_side.ctrl;
      cnt_r.discard <= (discard_r != '0);
      discard_r <= discard_nxt;
    end
  end

  assign o_cnt = cnt_r;

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      spend |-> has_credit[spend_vc] && link_ok && cr_ready_r)
  else $error("brg_egress: flit sent without a credit");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      spend && spend_rsv |-> rsv_r[spend_vc] != '0)
  else $error("brg_egress: reserved credit below zero");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) spend && !spend_rsv |-> shared_r != '0)
  else $error("brg_egress: shared credit below zero");

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_overflow
    assert property (@(posedge i_clk) disable iff (!i_rst_n || flush)
        rx_return |-> ({1'b0, rsv_r[v]} + {1'b0, rx_r.ret_rsv[v]}) <= {1'b0, {CREDIT_W{1'b1}}})
    else $error("brg_egress: reserved credit overflow on vc %0d", v);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n || flush)
      rx_return |-> ({1'b0, shared_r} + {1'b0, rx_r.ret_shared}) <= {1'b0, {CREDIT_W{1'b1}}})
  else $error("brg_egress: shared credit overflow");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_data |-> (q_first[data_grant_idx] != in_prog_r[data_grant_idx]))
  else $error("brg_egress: packets interleaved on one vc");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) s3_valid_r |-> out_push_ready)
  else $error("brg_egress: output queue overrun");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {issue_ctrl, issue_ack, issue_data}
  ))
  else $error("brg_egress: more than one flit issued");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cr_sent |-> i_cr_due)
  else $error("brg_egress: returns taken while not due");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!link_ok || !i_run) |-> !o_cr_sent && !spend)
  else $error("brg_egress: sent while the link is down");

  assert property (@(posedge i_clk) disable iff (!i_rst_n || flush)
      o_tx_valid && !i_tx_ready |=> !i_link_now || (o_tx_valid && $stable(
      o_tx_data
  ) && $stable(
      o_tx_side
  )))
  else $error("brg_egress: flit changed while stalled");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) link_r == i_link_up)
  else $error("brg_egress: link state differs from that of brg_csr");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_link_now || flush |-> !o_tx_valid)
  else $error("brg_egress: flit offered while the link is down");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) flush |=> !s2_valid_r && !s3_valid_r &&
                   (out_count == '0) && !ack_owed_r && !cr_ready_r && (drop_r == '0))
  else $error("brg_egress: state kept across a link down");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (discard_r != '1) && ((pkts_open_r != '1) || flush))
  else $error("brg_egress: packet count overflow");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ackrec_valid && o_ackrec_ready |-> i_ackrec.count <= 4'(ACK_PAIRS))
  else $error("brg_egress: ack record holds too many pairs");

endmodule
