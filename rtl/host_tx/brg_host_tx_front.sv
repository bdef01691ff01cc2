module brg_host_tx_front
  import brg_pkg::*;
  import brg_host_tx_pkg::*;
#(
    parameter int         BUF_FLITS     = brg_pkg::HOSTTX_FLITS,
    parameter int         CLASS_RESERVE = brg_pkg::HOSTTX_CLASS_RESERVE,
    parameter logic [3:0] SOURCE        = 4'd0
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_accept,
    input  logic     [      NID_W-1:0] i_local_nid,
    input  logic     [NUM_CLASSES-1:0] i_class_rsp,
    // host stream
    input  logic                       i_tvalid,
    output logic                       o_tready,
    input  logic     [     FLIT_W-1:0] i_tdata,
    input  logic                       i_tlast,
    input  logic     [      CMD_W-1:0] i_tuser,
    output logic     [NUM_CLASSES-1:0] o_room,
    // order tag of an ordered first beat, same cycle
    output logic                       o_ord_valid,
    output logic     [    CLASS_W-1:0] o_ord_cls,
    input  logic     [  ORD_SEQ_W-1:0] i_ord_seq,
    // slot allocation
    input  logic                       i_slot_valid,
    input  logic     [     SLOT_W-1:0] i_slot,
    output logic                       o_slot_take,
    // buffer write
    output logic                       o_wr_valid,
    output logic     [     SLOT_W-1:0] o_wr_slot,
    output logic     [     WORD_W-1:0] o_wr_word,
    // packet being written, for cut-through
    output logic                       o_cur_busy,
    output logic     [     SLOT_W-1:0] o_cur_hdr,
    output logic     [    FLITS_W-1:0] o_cur_count,
    // class queue
    output logic                       o_enq_valid,
    output logic     [    CLASS_W-1:0] o_enq_cls,
    output desc_t                      o_enq_desc,
    // space returned by the engine, a flit per read
    input  logic                       i_rel_valid,
    input  release_t                   i_rel,
    // events
    output logic                       o_evt_valid,
    output evt_t                       o_evt,
    input  logic                       i_evt_ready
);

  localparam int CAP = BUF_FLITS - 1;
  localparam int SHARED = CAP - NUM_CLASSES * CLASS_RESERVE - RSP_RESERVE;
  localparam int CNT_W = $clog2(BUF_FLITS + 1);
  localparam int SUM_W = CNT_W + 2;
  localparam logic [FLITS_W-1:0] ONE_FLIT = FLITS_W'(1);

  // handshake side
  cmd_t hs_cmd;
  logic hs;
  logic hs_good;
  logic [FLITS_W-1:0] hs_flits;
  logic first_r;
  beat_t push_beat;
  logic push_ready;

  // skid buffer
  beat_t head;
  logic head_valid;
  logic pop;
  // occupancy is not needed, tready comes from the push side
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] skid_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // space accounting
  logic [NUM_CLASSES-1:0][TAKE_CLASS_W-1:0] class_used_r;
  logic [TAKE_POOL_W-1:0] pool_used_r;
  logic [CNT_W-1:0] shared_used_r;
  logic [CNT_W-1:0] pend_r;
  logic [NUM_CLASSES-1:0][TAKE_CLASS_W-1:0] class_used_nxt;
  logic [TAKE_POOL_W-1:0] pool_used_nxt;
  logic [CNT_W-1:0] shared_used_nxt;
  logic [CNT_W-1:0] pend_nxt;
  logic [TAKE_CLASS_W-1:0] class_free;
  logic [TAKE_CLASS_W-1:0] take_class;
  logic [FLITS_W-1:0] after_class;
  logic [TAKE_POOL_W-1:0] pool_free;
  logic [TAKE_POOL_W-1:0] take_pool;
  logic [FLITS_W-1:0] take_shared;
  logic head_rsp;
  logic admit_ok;
  logic admit;

  // writer
  logic act_r;
  logic [FLITS_W-1:0] pay_idx_r;
  logic [FLITS_W-1:0] pay_total_r;
  logic src_done_r;
  logic disc_r;
  logic [SLOT_W-1:0] cur_hdr_r;
  logic [FLITS_W-1:0] cur_count_r;
  logic [COOKIE_W-1:0] cookie_r;
  logic [LEN_W-1:0] len_r;
  logic [OPCODE_W-1:0] opcode_r;
  logic [SLOT_W-1:0] spare_r;
  logic spare_valid_r;
  logic act_nxt;
  logic [FLITS_W-1:0] pay_idx_nxt;
  logic [FLITS_W-1:0] pay_total_nxt;
  logic src_done_nxt;
  logic disc_nxt;
  logic [SLOT_W-1:0] cur_hdr_nxt;
  logic [FLITS_W-1:0] cur_count_nxt;
  logic [COOKIE_W-1:0] cookie_nxt;
  logic [LEN_W-1:0] len_nxt;
  logic [OPCODE_W-1:0] opcode_nxt;
  logic [SLOT_W-1:0] spare_nxt;
  logic spare_valid_nxt;
  logic wr;
  logic wr_last;
  logic wr_link;
  logic [FLIT_W-1:0] wr_flit;
  logic last_flit;
  logic head_single;
  logic head_op_ok;
  hdr_t hdr;

  // events
  logic evt_valid_r;
  evt_t evt_r;
  logic evt_free;
  logic evt_raise;
  err_code_e evt_code;
  logic [COOKIE_W-1:0] evt_cookie;
  logic [LEN_W-1:0] evt_len;
  logic [OPCODE_W-1:0] evt_opcode;
  evt_error_t evt_body;

  // handshake and order tag
  assign hs_cmd = cmd_t'(i_tuser);
  assign o_tready = push_ready && i_accept && i_rst_n;
  assign hs = i_tvalid && o_tready;
  assign hs_good = (hs_cmd.opcode == OPC_DATA || hs_cmd.opcode == OPC_MSG) &&
      (hs_cmd.len <= LEN_W'(MAX_PAYLOAD_BYTES));
  assign hs_flits = payload_flits(hs_cmd.len) + ONE_FLIT;
  assign o_ord_valid = hs && first_r && hs_good && hs_cmd.ordered;
  assign o_ord_cls = hs_cmd.cls;

  always_comb begin
    push_beat       = '0;
    push_beat.data  = i_tdata;
    push_beat.last  = i_tlast;
    push_beat.first = first_r;
    push_beat.good  = hs_good;
    push_beat.flits = hs_flits;
    push_beat.seq   = i_ord_seq;
    push_beat.cmd   = hs_cmd;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_r <= 1'b1;
    end else if (hs) begin
      first_r <= i_tlast;
    end
  end

  // two-entry skid buffer keeps tready a register output
  brg_fifo #(
      .WIDTH($bits(beat_t)),
      .DEPTH(2)
  ) u_skid (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(hs),
      .o_push_ready(push_ready),
      .i_push_data (push_beat),
      .o_pop_valid (head_valid),
      .i_pop_ready (pop),
      .o_pop_data  (head),
      .o_count     (skid_count)
  );

  // admission: class reserve first, then the response pool, then shared space
  assign head_rsp = i_class_rsp[head.cmd.cls];
  assign class_free = TAKE_CLASS_W'(CLASS_RESERVE) - class_used_r[head.cmd.cls];
  assign take_class = (head.flits < FLITS_W'(class_free)) ? TAKE_CLASS_W'(head.flits) : class_free;
  assign after_class = head.flits - FLITS_W'(take_class);
  assign pool_free = TAKE_POOL_W'(RSP_RESERVE) - pool_used_r;
  assign take_pool = !head_rsp ? '0 : (after_class < pool_free) ? after_class : pool_free;
  assign take_shared = after_class - take_pool;
  assign admit_ok = CNT_W'(take_shared) + shared_used_r <= CNT_W'(SHARED);

  // room for a maximum-size packet, less the first beats not yet admitted
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      logic [SUM_W-1:0] avail;
      avail = SUM_W'(CLASS_RESERVE) - SUM_W'(class_used_r[c]) + SUM_W'(SHARED) -
          SUM_W'(shared_used_r);
      if (i_class_rsp[c]) begin
        avail = avail + SUM_W'(RSP_RESERVE) - SUM_W'(pool_used_r);
      end
      o_room[c] = i_accept && (avail >= SUM_W'(MAX_PKT_FLITS) + SUM_W'(pend_r));
    end
  end

  // header flit
  always_comb begin
    hdr         = '0;
    hdr.dst_nid = head.cmd.dst_nid;
    hdr.src_nid = i_local_nid;
    hdr.cls     = head.cmd.cls;
    hdr.ordered = head.cmd.ordered;
    hdr.opcode  = head.cmd.opcode;
    hdr.ctx     = head.cmd.ctx;
    hdr.rank    = head.cmd.rank;
    hdr.tag     = head.cmd.tag;
    hdr.len     = head.cmd.len;
  end

  assign head_single = (head.flits == ONE_FLIT);
  assign head_op_ok = (head.cmd.opcode == OPC_DATA) || (head.cmd.opcode == OPC_MSG);
  assign last_flit = (pay_idx_r + ONE_FLIT == pay_total_r);
  assign evt_free = !evt_valid_r;

  // writer
  always_comb begin
    pop           = 1'b0;
    wr            = 1'b0;
    wr_last       = 1'b0;
    wr_link       = 1'b0;
    wr_flit       = '0;
    admit         = 1'b0;
    evt_raise     = 1'b0;
    evt_code      = ERR_LEN_MISMATCH;
    evt_cookie    = cookie_r;
    evt_len       = len_r;
    evt_opcode    = opcode_r;
    act_nxt       = act_r;
    pay_idx_nxt   = pay_idx_r;
    pay_total_nxt = pay_total_r;
    src_done_nxt  = src_done_r;
    disc_nxt      = disc_r;
    cur_hdr_nxt   = cur_hdr_r;
    cur_count_nxt = cur_count_r;
    cookie_nxt    = cookie_r;
    len_nxt       = len_r;
    opcode_nxt    = opcode_r;

    if (disc_r) begin
      // extra beats after the declared length, or a dropped packet
      if (head_valid) begin
        pop = 1'b1;
        if (head.last) begin
          disc_nxt = 1'b0;
        end
      end
    end else if (act_r) begin
      if (src_done_r) begin
        // zero padding after an early tlast
        if (last_flit || i_slot_valid) begin
          wr = 1'b1;
        end
      end else if (head_valid && (last_flit || i_slot_valid)) begin
        if (head.last && !last_flit) begin
          if (evt_free) begin
            wr = 1'b1;
            pop = 1'b1;
            src_done_nxt = 1'b1;
            evt_raise = 1'b1;
          end
        end else if (!head.last && last_flit) begin
          if (evt_free) begin
            wr = 1'b1;
            pop = 1'b1;
            disc_nxt = 1'b1;
            evt_raise = 1'b1;
          end
        end else begin
          wr  = 1'b1;
          pop = 1'b1;
        end
        wr_flit = head.data;
      end
      if (wr) begin
        pay_idx_nxt   = pay_idx_r + ONE_FLIT;
        cur_count_nxt = cur_count_r + ONE_FLIT;
        if (last_flit) begin
          wr_last = 1'b1;
          act_nxt = 1'b0;
        end else begin
          wr_link = 1'b1;
        end
      end
    end else if (head_valid) begin
      evt_cookie = head.cmd.cookie;
      evt_len    = head.cmd.len;
      evt_opcode = head.cmd.opcode;
      if (!head.good) begin
        if (evt_free) begin
          pop       = 1'b1;
          evt_raise = 1'b1;
          evt_code  = head_op_ok ? ERR_BAD_LENGTH : ERR_BAD_OPCODE;
          disc_nxt  = !head.last;
        end
      end else if (spare_valid_r && admit_ok && (head_single || i_slot_valid) &&
                   (!head_single || head.last || evt_free)) begin
        // header flit
        wr            = 1'b1;
        admit         = 1'b1;
        wr_flit       = FLIT_W'(hdr);
        cur_hdr_nxt   = spare_r;
        cur_count_nxt = ONE_FLIT;
        cookie_nxt    = head.cmd.cookie;
        len_nxt       = head.cmd.len;
        opcode_nxt    = head.cmd.opcode;
        if (head_single) begin
          pop     = 1'b1;
          wr_last = 1'b1;
          if (!head.last) begin
            evt_raise = 1'b1;
            disc_nxt  = 1'b1;
          end
        end else begin
          wr_link       = 1'b1;
          act_nxt       = 1'b1;
          pay_idx_nxt   = '0;
          pay_total_nxt = head.flits - ONE_FLIT;
          src_done_nxt  = 1'b0;
        end
      end
    end
  end

  // spare slot: every write but a packet's last takes the slot of the next flit
  always_comb begin
    o_slot_take     = 1'b0;
    spare_nxt       = spare_r;
    spare_valid_nxt = spare_valid_r;
    if (wr_link) begin
      o_slot_take = 1'b1;
      spare_nxt   = i_slot;
    end else if (wr_last || !spare_valid_r) begin
      o_slot_take     = i_slot_valid;
      spare_nxt       = i_slot;
      spare_valid_nxt = i_slot_valid;
    end
  end

  assign o_wr_valid = wr;
  assign o_wr_slot  = spare_r;
  assign o_wr_word  = {wr_link ? i_slot : SLOT_W'(0), wr_flit};

  // descriptor
  always_comb begin
    o_enq_desc             = '0;
    o_enq_desc.hdr         = spare_r;
    o_enq_desc.flits       = head.flits;
    o_enq_desc.rsp         = head_rsp;
    o_enq_desc.ordered     = head.cmd.ordered;
    o_enq_desc.seq         = head.seq;
    o_enq_desc.flow        = flow_hash(head.cmd.dst_nid, head.cmd.cls);
    o_enq_desc.dst_nid     = head.cmd.dst_nid;
    o_enq_desc.cookie      = head.cmd.cookie;
    o_enq_desc.take_pool   = take_pool;
    o_enq_desc.take_shared = take_shared;
  end

  assign o_enq_valid = admit;
  assign o_enq_cls   = head.cmd.cls;

  // accounting update
  always_comb begin
    class_used_nxt  = class_used_r;
    pool_used_nxt   = pool_used_r;
    shared_used_nxt = shared_used_r;
    pend_nxt        = pend_r;
    if (admit) begin
      class_used_nxt[head.cmd.cls] = class_used_nxt[head.cmd.cls] + take_class;
      pool_used_nxt                = pool_used_nxt + take_pool;
      shared_used_nxt              = shared_used_nxt + CNT_W'(take_shared);
      pend_nxt                     = pend_nxt - CNT_W'(head.flits);
    end
    if (i_rel_valid && i_rel.shared) begin
      shared_used_nxt = shared_used_nxt - CNT_W'(1);
    end else if (i_rel_valid && i_rel.pool) begin
      pool_used_nxt = pool_used_nxt - TAKE_POOL_W'(1);
    end else if (i_rel_valid) begin
      class_used_nxt[i_rel.cls] = class_used_nxt[i_rel.cls] - TAKE_CLASS_W'(1);
    end
    if (hs && first_r && hs_good) begin
      pend_nxt = pend_nxt + CNT_W'(hs_flits);
    end
  end

  // event record
  always_comb begin
    evt_body        = '0;
    evt_body.detail = {16'b0, evt_opcode, evt_len};
    evt_body.cookie = evt_cookie;
    evt_body.source = SOURCE;
    evt_body.code   = evt_code;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_valid_r <= 1'b0;
    end else if (evt_raise) begin
      evt_valid_r <= 1'b1;
    end else if (i_evt_ready) begin
      evt_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (evt_raise) begin
      evt_r.kind <= EVT_ERROR;
      evt_r.body <= evt_body;
    end
  end

  assign o_evt_valid = evt_valid_r;
  assign o_evt = evt_r;

  // state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      act_r         <= 1'b0;
      pay_idx_r     <= '0;
      pay_total_r   <= '0;
      src_done_r    <= 1'b0;
      disc_r        <= 1'b0;
      cur_hdr_r     <= '0;
      cur_count_r   <= '0;
      cookie_r      <= '0;
      len_r         <= '0;
      opcode_r      <= '0;
      spare_r       <= '0;
      spare_valid_r <= 1'b0;
      class_used_r  <= '0;
      pool_used_r   <= '0;
      shared_used_r <= '0;
      pend_r        <= '0;
    end else begin
      act_r         <= act_nxt;
      pay_idx_r     <= pay_idx_nxt;
      pay_total_r   <= pay_total_nxt;
      src_done_r    <= src_done_nxt;
      disc_r        <= disc_nxt;
      cur_hdr_r     <= cur_hdr_nxt;
      cur_count_r   <= cur_count_nxt;
      cookie_r      <= cookie_nxt;
      len_r         <= len_nxt;
      opcode_r      <= opcode_nxt;
      spare_r       <= spare_nxt;
      spare_valid_r <= spare_valid_nxt;
      class_used_r  <= class_used_nxt;
      pool_used_r   <= pool_used_nxt;
      shared_used_r <= shared_used_nxt;
      pend_r        <= pend_nxt;
    end
  end

  assign o_cur_busy  = act_r;
  assign o_cur_hdr   = cur_hdr_r;
  assign o_cur_count = cur_count_r;

  // assertions
  initial begin
    assert (SHARED >= 0)
    else $error("brg_host_tx_front: buffer too small for the reserves");
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_accept |-> !o_tready)
  else $error("brg_host_tx_front: tready while not accepting");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(shared_used_r) <= SHARED)
  else $error("brg_host_tx_front: shared space overrun");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(pool_used_r) <= RSP_RESERVE)
  else $error("brg_host_tx_front: response pool overrun");

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(class_used_r[c]) <= CLASS_RESERVE)
    else $error("brg_host_tx_front: class %0d reserve overrun", c);
  end

  // reserved space always has a free slot behind it
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      act_r && !last_flit && (src_done_r || head_valid) |-> i_slot_valid)
  else $error("brg_host_tx_front: no free slot for a reserved flit");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr |-> spare_valid_r)
  else $error("brg_host_tx_front: write without a slot");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_valid && !act_r && !disc_r |-> head.first)
  else $error("brg_host_tx_front: packet does not start with a first beat");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> head_valid)
  else $error("brg_host_tx_front: pop of an empty skid buffer");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) evt_raise |-> !evt_valid_r)
  else $error("brg_host_tx_front: event raised over a pending one");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rel_valid |-> (i_rel.shared ? shared_used_r != '0 :
                       i_rel.pool ? pool_used_r != '0 : class_used_r[i_rel.cls] != '0))
  else $error("brg_host_tx_front: release of space never taken");

endmodule
