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
    // class queue, registered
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
  localparam int SLOT_CACHE = 3;
  localparam logic [1:0] CACHE_FULL = 2'(SLOT_CACHE);

  // register block copies
  logic [NID_W-1:0] local_nid_r;
  logic [NUM_CLASSES-1:0] class_rsp_r;

  // handshake side
  cmd_t hs_cmd;
  logic hs;
  logic hs_good;
  logic [FLITS_W-1:0] hs_flits;
  logic first_r;
  beat_t push_beat;
  logic push_ready;

  // skid buffer, the head and one entry behind it
  beat_t head_r;
  beat_t skid_r;
  logic head_valid_r;
  logic skid_valid_r;
  logic pop;

  // space accounting
  logic [NUM_CLASSES-1:0][TAKE_CLASS_W-1:0] class_used_r;
  logic [TAKE_POOL_W-1:0] pool_used_r;
  logic [CNT_W-1:0] shared_used_r;
  logic [CNT_W-1:0] pend_r;
  logic [NUM_CLASSES-1:0][TAKE_CLASS_W-1:0] class_used_nxt;
  logic [TAKE_POOL_W-1:0] pool_used_nxt;
  logic [CNT_W-1:0] shared_used_nxt;
  logic [CNT_W-1:0] pend_nxt;
  logic [NUM_CLASSES-1:0][CNT_W-1:0] class_free;
  logic [NUM_CLASSES-1:0][CNT_W-1:0] class_pool_free;
  logic [NUM_CLASSES-1:0][SUM_W-1:0] avail;
  logic [NUM_CLASSES-1:0][TAKE_CLASS_W-1:0] class_base;
  logic [CNT_W-1:0] pool_free;
  logic [TAKE_POOL_W-1:0] pool_base;
  logic [CNT_W-1:0] shared_base;
  logic [CNT_W-1:0] pend_base;
  logic [CNT_W-1:0] head_flits;
  logic [CNT_W-1:0] head_class_free;
  logic [CNT_W-1:0] head_class_pool_free;
  logic fits_class;
  logic fits_class_pool;
  logic [FLITS_W-1:0] over_class;
  logic [FLITS_W-1:0] over_class_pool;
  logic [TAKE_CLASS_W-1:0] take_class;
  logic [TAKE_POOL_W-1:0] take_pool;
  logic [FLITS_W-1:0] take_shared;
  logic [TAKE_CLASS_W-1:0] class_taken;
  logic [TAKE_POOL_W-1:0] pool_taken;
  logic [CNT_W-1:0] shared_taken;
  logic [CNT_W-1:0] pend_taken;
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
  logic wr;
  logic wr_link;
  logic last_flit;
  logic head_single;
  logic head_op_ok;
  hdr_t hdr;

  // free slots taken ahead, entry 0 the spare the next flit goes to
  logic [SLOT_CACHE-1:0][SLOT_W-1:0] slot_r;
  logic [SLOT_CACHE-1:0][SLOT_W-1:0] slot_nxt;
  logic [1:0] slot_count_r;
  logic [1:0] slot_count_nxt;
  logic [1:0] slot_kept;
  logic spare_valid;
  logic link_valid;

  // write stage
  logic wr_any;
  logic wr_valid_r;
  logic [SLOT_W-1:0] wr_slot_r;
  logic [WORD_W-1:0] wr_word_r;

  // enqueue register
  logic enq_valid_r;
  logic [CLASS_W-1:0] enq_cls_r;
  desc_t enq_desc_r;
  desc_t enq_desc;
  logic [AGE_W-1:0] age_r;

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

  // Copy the class map of dispatch and the node ID every cycle, in reset as well,
  // so that neither source reaches the admission. The copies need no reset.
  always_ff @(posedge i_clk) begin
    local_nid_r <= i_local_nid;
    class_rsp_r <= i_class_rsp;
  end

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

  // Two-entry skid buffer keeps tready a register output. It is written out here
  // with the head in its own register, so that the admission starts at a flop.
  assign push_ready = !skid_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r <= 1'b0;
      skid_valid_r <= 1'b0;
    end else if (pop) begin
      head_valid_r <= skid_valid_r || hs;
      skid_valid_r <= 1'b0;
    end else if (hs) begin
      head_valid_r <= 1'b1;
      skid_valid_r <= head_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pop) begin
      head_r <= skid_valid_r ? skid_r : push_beat;
    end else if (hs && !head_valid_r) begin
      head_r <= push_beat;
    end
    if (hs && head_valid_r && !pop) begin
      skid_r <= push_beat;
    end
  end

  // free space per class: its reserve, the response pool and shared space
  assign pool_free = CNT_W'(RSP_RESERVE) - CNT_W'(pool_used_r);

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      class_free[c] = CNT_W'(CLASS_RESERVE) - CNT_W'(class_used_r[c]);
      class_pool_free[c] = class_rsp_r[c] ? class_free[c] + pool_free : class_free[c];
      avail[c] = SUM_W'(class_pool_free[c]) + SUM_W'(SHARED) - SUM_W'(shared_used_r);
    end
  end

  // room for a maximum-size packet, less the first beats not yet admitted
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      o_room[c] = i_accept && (avail[c] >= SUM_W'(MAX_PKT_FLITS) + SUM_W'(pend_r));
    end
  end

  // A packet fits when its class has the flits free in all three pools, which
  // is the condition the split below meets. The split only updates the counters.
  assign admit_ok = (avail[head_r.cmd.cls] >= SUM_W'(head_r.flits));

  // Split: class reserve first, then the response pool, then shared space. The
  // differences to both limits are formed side by side and only selected here.
  assign head_rsp = class_rsp_r[head_r.cmd.cls];
  assign head_flits = CNT_W'(head_r.flits);
  assign head_class_free = class_free[head_r.cmd.cls];
  assign head_class_pool_free = class_pool_free[head_r.cmd.cls];
  assign fits_class = (head_flits <= head_class_free);
  assign fits_class_pool = (head_flits <= head_class_pool_free);
  assign over_class = FLITS_W'(head_flits - head_class_free);
  assign over_class_pool = FLITS_W'(head_flits - head_class_pool_free);

  always_comb begin
    take_class  = fits_class ? TAKE_CLASS_W'(head_flits) : TAKE_CLASS_W'(head_class_free);
    take_pool   = '0;
    take_shared = '0;
    if (!fits_class && !head_rsp) begin
      take_shared = over_class;
    end else if (!fits_class && fits_class_pool) begin
      take_pool = TAKE_POOL_W'(over_class);
    end else if (!fits_class) begin
      take_pool   = TAKE_POOL_W'(pool_free);
      take_shared = over_class_pool;
    end
  end

  // header flit
  always_comb begin
    hdr         = '0;
    hdr.dst_nid = head_r.cmd.dst_nid;
    hdr.src_nid = local_nid_r;
    hdr.cls     = head_r.cmd.cls;
    hdr.ordered = head_r.cmd.ordered;
    hdr.opcode  = head_r.cmd.opcode;
    hdr.ctx     = head_r.cmd.ctx;
    hdr.rank    = head_r.cmd.rank;
    hdr.tag     = head_r.cmd.tag;
    hdr.len     = head_r.cmd.len;
  end

  assign head_single = (head_r.flits == ONE_FLIT);
  assign head_op_ok = (head_r.cmd.opcode == OPC_DATA) || (head_r.cmd.opcode == OPC_MSG);
  assign last_flit = (pay_idx_r + ONE_FLIT == pay_total_r);
  assign evt_free = !evt_valid_r;
  assign spare_valid = (slot_count_r != '0);
  assign link_valid = slot_count_r[1];

  // writer
  always_comb begin
    pop           = 1'b0;
    wr            = 1'b0;
    wr_link       = 1'b0;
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
      if (head_valid_r) begin
        pop = 1'b1;
        if (head_r.last) begin
          disc_nxt = 1'b0;
        end
      end
    end else if (act_r) begin
      if (src_done_r) begin
        // zero padding after an early tlast
        if (last_flit || link_valid) begin
          wr = 1'b1;
        end
      end else if (head_valid_r && (last_flit || link_valid)) begin
        if (head_r.last && !last_flit) begin
          if (evt_free) begin
            wr = 1'b1;
            pop = 1'b1;
            src_done_nxt = 1'b1;
            evt_raise = 1'b1;
          end
        end else if (!head_r.last && last_flit) begin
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
      end
      if (wr) begin
        pay_idx_nxt   = pay_idx_r + ONE_FLIT;
        cur_count_nxt = cur_count_r + ONE_FLIT;
        if (last_flit) begin
          act_nxt = 1'b0;
        end else begin
          wr_link = 1'b1;
        end
      end
    end else if (head_valid_r) begin
      // the command is kept from every idle cycle, so the admission does not load it
      cookie_nxt = head_r.cmd.cookie;
      len_nxt    = head_r.cmd.len;
      opcode_nxt = head_r.cmd.opcode;
      evt_cookie = head_r.cmd.cookie;
      evt_len    = head_r.cmd.len;
      evt_opcode = head_r.cmd.opcode;
      if (!head_r.good) begin
        if (evt_free) begin
          pop       = 1'b1;
          evt_raise = 1'b1;
          evt_code  = head_op_ok ? ERR_BAD_LENGTH : ERR_BAD_OPCODE;
          disc_nxt  = !head_r.last;
        end
      end else if (spare_valid && admit_ok && (head_single || link_valid) &&
                   (!head_single || head_r.last || evt_free)) begin
        // header flit
        wr            = 1'b1;
        admit         = 1'b1;
        cur_hdr_nxt   = slot_r[0];
        cur_count_nxt = ONE_FLIT;
        if (head_single) begin
          pop = 1'b1;
          if (!head_r.last) begin
            evt_raise = 1'b1;
            disc_nxt  = 1'b1;
          end
        end else begin
          wr_link       = 1'b1;
          act_nxt       = 1'b1;
          pay_idx_nxt   = '0;
          pay_total_nxt = head_r.flits - ONE_FLIT;
          src_done_nxt  = 1'b0;
        end
      end
    end
  end

  // Take a slot whenever the cache has room, so that the take into the free list
  // depends on registers only. A write uses the spare and links to entry 1.
  assign o_slot_take = i_slot_valid && (slot_count_r != CACHE_FULL);
  assign slot_kept   = slot_count_r - 2'(wr);

  always_comb begin
    slot_nxt       = slot_r;
    slot_count_nxt = slot_kept + 2'(o_slot_take);
    if (wr) begin
      for (int i = 0; i < SLOT_CACHE - 1; i++) begin
        slot_nxt[i] = slot_r[i+1];
      end
    end
    for (int i = 0; i < SLOT_CACHE; i++) begin
      if (o_slot_take && slot_kept == 2'(i)) begin
        slot_nxt[i] = i_slot;
      end
    end
  end

  // Write the spare in every cycle the writer has a flit for it, so that the
  // write port does not wait for the admission. The spare is neither linked nor
  // read before a write counts, and the link of a last flit is not used.
  assign wr_any = spare_valid && (head_valid_r || act_r);

  // The buffer is written from a register a cycle later, so that every write
  // pin of its macros is driven by a flop. The engine reads from a register as
  // well, so a flit it finds counted is in the buffer when the read happens.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r <= 1'b0;
      wr_slot_r  <= '0;
    end else begin
      wr_valid_r <= wr_any;
      if (wr_any) begin
        wr_slot_r <= slot_r[0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (wr_any) begin
      wr_word_r <= {slot_r[1], act_r ? (src_done_r ? FLIT_W'(0) : head_r.data) : FLIT_W'(hdr)};
    end
  end

  assign o_wr_valid = wr_valid_r;
  assign o_wr_slot  = wr_slot_r;
  assign o_wr_word  = wr_word_r;

  // descriptor
  always_comb begin
    enq_desc             = '0;
    enq_desc.hdr         = slot_r[0];
    enq_desc.flits       = head_r.flits;
    enq_desc.rsp         = head_rsp;
    enq_desc.ordered     = head_r.cmd.ordered;
    enq_desc.seq         = head_r.seq;
    enq_desc.age         = age_r;
    enq_desc.flow        = flow_hash(head_r.cmd.dst_nid, head_r.cmd.cls);
    enq_desc.dst_nid     = head_r.cmd.dst_nid;
    enq_desc.cookie      = head_r.cmd.cookie;
    enq_desc.take_pool   = take_pool;
    enq_desc.take_shared = take_shared;
  end

  // the admission decision reaches the class queue a cycle later
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enq_valid_r <= 1'b0;
    end else begin
      enq_valid_r <= admit;
    end
  end

  // admission count, which orders the packets of the stream for dispatch
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      age_r <= '0;
    end else if (admit) begin
      age_r <= age_r + 1'b1;
    end
  end

  // the queue reads the descriptor only with the valid, so it is loaded every cycle
  always_ff @(posedge i_clk) begin
    enq_cls_r  <= head_r.cmd.cls;
    enq_desc_r <= enq_desc;
  end

  assign o_enq_valid = enq_valid_r;
  assign o_enq_cls   = enq_cls_r;
  assign o_enq_desc  = enq_desc_r;

  // Accounting update. Releases and accepted first beats are applied first, the
  // counters with the admission's take added are formed beside them, and the
  // admission only selects between the two.
  always_comb begin
    class_base  = class_used_r;
    pool_base   = pool_used_r;
    shared_base = shared_used_r;
    pend_base   = pend_r;
    if (i_rel_valid && i_rel.shared) begin
      shared_base = shared_used_r - CNT_W'(1);
    end else if (i_rel_valid && i_rel.pool) begin
      pool_base = pool_used_r - TAKE_POOL_W'(1);
    end else if (i_rel_valid) begin
      class_base[i_rel.cls] = class_used_r[i_rel.cls] - TAKE_CLASS_W'(1);
    end
    if (hs && first_r && hs_good) begin
      pend_base = pend_r + CNT_W'(hs_flits);
    end
  end

  assign class_taken  = class_base[head_r.cmd.cls] + take_class;
  assign pool_taken   = pool_base + take_pool;
  assign shared_taken = shared_base + CNT_W'(take_shared);
  assign pend_taken   = pend_base - head_flits;

  always_comb begin
    class_used_nxt  = class_base;
    pool_used_nxt   = pool_base;
    shared_used_nxt = shared_base;
    pend_nxt        = pend_base;
    if (admit) begin
      class_used_nxt[head_r.cmd.cls] = class_taken;
      pool_used_nxt                  = pool_taken;
      shared_used_nxt                = shared_taken;
      pend_nxt                       = pend_taken;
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
      slot_r        <= '0;
      slot_count_r  <= '0;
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
      slot_r        <= slot_nxt;
      slot_count_r  <= slot_count_nxt;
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
      act_r && !last_flit && (src_done_r || head_valid_r) |-> link_valid || i_slot_valid)
  else $error("brg_host_tx_front: no free slot for a reserved flit");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr |-> spare_valid && wr_any)
  else $error("brg_host_tx_front: write without a slot");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_link |-> link_valid)
  else $error("brg_host_tx_front: link without a slot");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) act_r |-> spare_valid)
  else $error("brg_host_tx_front: packet open without a spare slot");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(slot_count_r) <= SLOT_CACHE)
  else $error("brg_host_tx_front: slot cache overrun");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      admit |-> 32'(take_class) + 32'(take_pool) + 32'(take_shared) == 32'(head_r.flits))
  else $error("brg_host_tx_front: split does not add up to the packet");

  // the split of an admitted packet stays within the free space
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      admit |-> 32'(take_shared) + 32'(shared_used_r) <= SHARED)
  else $error("brg_host_tx_front: admitted past the shared space");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_valid_r && !act_r && !disc_r |-> head_r.first)
  else $error("brg_host_tx_front: packet does not start with a first beat");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> head_valid_r)
  else $error("brg_host_tx_front: pop of an empty skid buffer");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) evt_raise |-> !evt_valid_r)
  else $error("brg_host_tx_front: event raised over a pending one");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rel_valid |-> (i_rel.shared ? shared_used_r != '0 :
                       i_rel.pool ? pool_used_r != '0 : class_used_r[i_rel.cls] != '0))
  else $error("brg_host_tx_front: release of space never taken");

endmodule
