module brg_host_tx_engine
  import brg_pkg::*;
  import brg_host_tx_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    // packet from dispatch
    input  logic                   i_start_valid,
    input  start_t                 i_start,
    // state seen by dispatch
    output logic     [FLITS_W-1:0] o_rem,
    output logic                   o_go,
    output logic                   o_drop,
    output logic     [ PORT_W-1:0] o_port,
    // packet being written, for cut-through
    input  logic                   i_cur_busy,
    input  logic     [ SLOT_W-1:0] i_cur_hdr,
    input  logic     [FLITS_W-1:0] i_cur_count,
    // buffer read, and the link of the slot being read
    output logic                   o_rd_en,
    output logic     [ SLOT_W-1:0] o_rd_slot,
    input  logic     [ FLIT_W-1:0] i_rd_data,
    input  logic     [ SLOT_W-1:0] i_rd_link,
    // slot free
    output logic                   o_free_valid,
    output logic     [ SLOT_W-1:0] o_free_slot,
    // space release at the last flit
    output logic                   o_rel_valid,
    output release_t               o_rel,
    // egress write
    output logic                   o_out_valid,
    output logic     [ FLIT_W-1:0] o_out_data,
    output side_t                  o_out_side,
    output logic                   o_out_behind,
    output logic     [ PORT_W-1:0] o_out_port
);

  localparam logic [FLITS_W-1:0] ONE_FLIT = FLITS_W'(1);

  // packet being copied
  logic [FLITS_W-1:0] rem_r;
  logic [FLITS_W-1:0] idx_r;
  logic hdr_pend_r;
  logic cut_r;
  start_t pkt_r;
  logic [TAKE_POOL_W-1:0] left_pool_r;
  logic [TAKE_POOL_W-1:0] left_shared_r;
  logic [FLITS_W-1:0] rem_nxt;
  logic [FLITS_W-1:0] idx_nxt;
  logic hdr_pend_nxt;
  logic cut_nxt;
  start_t pkt_nxt;
  logic [TAKE_POOL_W-1:0] left_pool_nxt;
  logic [TAKE_POOL_W-1:0] left_shared_nxt;

  // read issue
  logic idle_start;
  logic busy_start;
  logic written;
  logic go;
  logic rd_en;
  logic [SLOT_W-1:0] rd_slot;
  logic rd_en_r;
  logic [SLOT_W-1:0] rd_slot_r;
  // the delay and behind bits act at the header only
  /* verilator lint_off UNUSEDSIGNAL */
  start_t rd_pkt;
  /* verilator lint_on UNUSEDSIGNAL */
  logic rd_head;
  logic rd_tail;
  logic [TAKE_POOL_W-1:0] rd_left_pool;
  logic [TAKE_POOL_W-1:0] rd_left_shared;
  logic rel_pool;
  logic rel_shared;
  release_t rel;

  // slot free and space return
  logic free_valid_r;
  logic [SLOT_W-1:0] free_slot_r;
  release_t rel_r;

  // read stage, the cycle of the buffer read
  logic rd_valid_r;
  logic rd_head_r;
  logic rd_tail_r;
  logic [PORT_W-1:0] rd_port_r;
  logic rd_rsp_r;
  logic rd_ordered_r;
  logic rd_behind_r;
  logic [PKT_ID_W-1:0] rd_pkt_id_r;
  logic [GEN_W-1:0] rd_gen_r;

  // output stage, the cycle of the read data
  logic out_valid_r;
  side_t out_side_r;
  logic [PORT_W-1:0] out_port_r;
  logic out_ordered_r;
  logic out_behind_r;
  logic [PKT_ID_W-1:0] out_pkt_id_r;
  logic [GEN_W-1:0] out_gen_r;
  logic [FLIT_W-1:0] stamped;
  hdr_t stamp_hdr;

  // a delayed start waits a cycle like a start behind the last flit
  assign idle_start = i_start_valid && (rem_r == '0) && !i_start.delay;
  assign busy_start = i_start_valid && ((rem_r != '0) || i_start.delay);

  // a flit of the packet still being written is read only once it is in
  assign written = hdr_pend_r || !(cut_r && i_cur_busy) || (idx_r < i_cur_count);
  assign go = (rem_r != '0) && written;

  assign rd_pkt = idle_start ? i_start : pkt_r;
  assign rd_head = idle_start || hdr_pend_r;
  assign rd_tail = idle_start ? (i_start.desc.flits == ONE_FLIT) : (rem_r == ONE_FLIT);

  assign rd_en = go || idle_start;
  always_comb begin
    if (idle_start) begin
      rd_slot = i_start.desc.hdr;
    end else if (hdr_pend_r) begin
      rd_slot = pkt_r.desc.hdr;
    end else begin
      rd_slot = i_rd_link;
    end
  end

  // The read is issued from a register in the next cycle, so that the macros
  // see flops at their read pins. The slot register holds between reads, so
  // the link of the last flit read stays valid while the engine waits.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_en_r   <= 1'b0;
      rd_slot_r <= '0;
    end else begin
      rd_en_r <= rd_en;
      if (rd_en) begin
        rd_slot_r <= rd_slot;
      end
    end
  end

  assign o_rd_en   = rd_en_r;
  assign o_rd_slot = rd_slot_r;

  // every flit read is freed from a register in the next cycle, with its
  // space, which keeps the start decision off the free list and the space
  // counters
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_valid_r <= 1'b0;
    end else begin
      free_valid_r <= rd_en;
    end
  end

  always_ff @(posedge i_clk) begin
    free_slot_r <= rd_slot;
    rel_r       <= rel;
  end

  assign o_free_valid = free_valid_r;
  assign o_free_slot = free_slot_r;
  assign o_rel_valid = free_valid_r;
  assign o_rel = rel_r;

  // space goes back a flit per read, shared space first and the class reserve last
  assign rd_left_pool = idle_start ? i_start.desc.take_pool : left_pool_r;
  assign rd_left_shared = idle_start ? i_start.desc.take_shared : left_shared_r;
  assign rel_shared = (rd_left_shared != '0);
  assign rel_pool = !rel_shared && (rd_left_pool != '0);

  always_comb begin
    rel        = '0;
    rel.cls    = rd_pkt.cls;
    rel.pool   = rel_pool;
    rel.shared = rel_shared;
  end

  // packet state
  always_comb begin
    rem_nxt         = rem_r;
    idx_nxt         = idx_r;
    hdr_pend_nxt    = hdr_pend_r;
    cut_nxt         = cut_r && i_cur_busy;
    pkt_nxt         = pkt_r;
    left_pool_nxt   = left_pool_r;
    left_shared_nxt = left_shared_r;
    if (rd_en) begin
      left_pool_nxt   = rd_left_pool - TAKE_POOL_W'(rel_pool);
      left_shared_nxt = rd_left_shared - TAKE_POOL_W'(rel_shared);
    end
    if (go) begin
      rem_nxt      = rem_r - ONE_FLIT;
      idx_nxt      = idx_r + ONE_FLIT;
      hdr_pend_nxt = 1'b0;
    end
    if (idle_start) begin
      rem_nxt      = i_start.desc.flits - ONE_FLIT;
      idx_nxt      = ONE_FLIT;
      hdr_pend_nxt = 1'b0;
      pkt_nxt      = i_start;
    end else if (busy_start) begin
      rem_nxt         = i_start.desc.flits;
      idx_nxt         = '0;
      hdr_pend_nxt    = 1'b1;
      pkt_nxt         = i_start;
      left_pool_nxt   = i_start.desc.take_pool;
      left_shared_nxt = i_start.desc.take_shared;
    end
    if (i_start_valid) begin
      cut_nxt = i_cur_busy && (i_cur_hdr == i_start.desc.hdr);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rem_r         <= '0;
      idx_r         <= '0;
      hdr_pend_r    <= 1'b0;
      cut_r         <= 1'b0;
      pkt_r         <= '0;
      left_pool_r   <= '0;
      left_shared_r <= '0;
      rd_valid_r    <= 1'b0;
      rd_head_r     <= 1'b0;
      rd_tail_r     <= 1'b0;
    end else begin
      rem_r         <= rem_nxt;
      idx_r         <= idx_nxt;
      hdr_pend_r    <= hdr_pend_nxt;
      cut_r         <= cut_nxt;
      pkt_r         <= pkt_nxt;
      left_pool_r   <= left_pool_nxt;
      left_shared_r <= left_shared_nxt;
      rd_valid_r    <= rd_en && !rd_pkt.drop;
      rd_head_r     <= rd_head;
      rd_tail_r     <= rd_tail;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_en) begin
      rd_port_r    <= rd_pkt.port;
      rd_rsp_r     <= rd_pkt.desc.rsp;
      rd_ordered_r <= rd_pkt.desc.ordered;
      rd_behind_r  <= rd_pkt.behind;
      rd_pkt_id_r  <= rd_pkt.pkt_id;
      rd_gen_r     <= rd_pkt.gen;
    end
  end

  // header stamp on the read data, which goes to the port write merge unregistered
  always_comb begin
    stamp_hdr         = hdr_t'(i_rd_data[HDR_FIELDS_W-1:0]);
    stamp_hdr.pkt_id  = out_pkt_id_r;
    stamp_hdr.gen     = out_gen_r;
    stamp_hdr.ordered = out_ordered_r;
    stamped           = i_rd_data;
    if (out_side_r.head) begin
      stamped[HDR_FIELDS_W-1:0] = stamp_hdr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      out_port_r  <= '0;
      out_side_r  <= '0;
    end else begin
      out_valid_r     <= rd_valid_r;
      out_port_r      <= rd_port_r;
      out_side_r.ctrl <= 1'b0;
      out_side_r.vc   <= rd_rsp_r ? VC_RSP : VC_REQ;
      out_side_r.head <= rd_head_r;
      out_side_r.tail <= rd_tail_r;
      out_side_r.pool <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_valid_r) begin
      out_ordered_r <= rd_ordered_r;
      out_behind_r  <= rd_behind_r;
      out_pkt_id_r  <= rd_pkt_id_r;
      out_gen_r     <= rd_gen_r;
    end
  end

  assign o_out_valid = out_valid_r;
  assign o_out_data = stamped;
  assign o_out_side = out_side_r;
  assign o_out_behind = out_behind_r;
  assign o_out_port = out_port_r;

  assign o_rem = rem_r;
  assign o_go = go;
  assign o_drop = pkt_r.drop;
  assign o_port = pkt_r.port;

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      busy_start |-> (rem_r == ONE_FLIT && go) || (rem_r == '0 && i_start.delay))
  else $error("brg_host_tx_engine: start while the engine is busy");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start_valid |-> i_start.desc.flits != '0 && 32'(i_start.desc.flits) <= MAX_PKT_FLITS)
  else $error("brg_host_tx_engine: start with a bad flit count");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rem_r != '0 |-> 32'(idx_r) + 32'(rem_r) == 32'(pkt_r.desc.flits))
  else $error("brg_host_tx_engine: flit index lost");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_en && rd_tail |-> 32'(rd_left_pool) + 32'(rd_left_shared) <= 1)
  else $error("brg_host_tx_engine: space of a packet left over at its last flit");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out_valid_r |-> !rd_valid_r || rd_head_r || rd_port_r == out_port_r)
  else $error("brg_host_tx_engine: port changed inside a packet");

endmodule
