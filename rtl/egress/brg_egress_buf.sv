module brg_egress_buf
  import brg_pkg::*;
#(
    parameter int BUF_FLITS = brg_pkg::EGRESS_FLITS,
    parameter int RSP_RESERVE = brg_pkg::EGRESS_RSP_RESERVE,
    localparam int IDX_W = $clog2(BUF_FLITS),
    localparam int CNT_W = $clog2(BUF_FLITS + 1),
    localparam int PEND_W = 4
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_flush,
    // packets from the dispatch engines
    input  logic                          i_alloc_valid,
    input  logic  [        VC_W-1:0]      i_alloc_vc,
    input  logic  [             6:0]      i_alloc_flits,
    input  logic                          i_wr_valid,
    input  logic  [      FLIT_W-1:0]      i_wr_data,
    // the control and pool bits mean nothing on the engine side
    // verilator lint_off UNUSEDSIGNAL
    input  side_t                         i_wr_side,
    // verilator lint_on UNUSEDSIGNAL
    output logic  [NUM_DATA_VCS-1:0][7:0] o_room,
    output logic  [             7:0]      o_rsp_spare,
    output logic  [             7:0]      o_depth,
    // queue heads
    output logic  [NUM_DATA_VCS-1:0]      o_avail,
    output logic  [NUM_DATA_VCS-1:0]      o_first,
    output logic  [NUM_DATA_VCS-1:0]      o_last,
    // pop: with i_pop_read the flit is read and comes out the next cycle, without it is dropped
    input  logic                          i_pop_valid,
    input  logic  [        VC_W-1:0]      i_pop_vc,
    input  logic                          i_pop_read,
    output logic  [      FLIT_W-1:0]      o_rd_data
);

  localparam logic [CNT_W-1:0] BUF_COUNT = CNT_W'(BUF_FLITS);
  localparam logic [CNT_W-1:0] RSP_COUNT = CNT_W'(RSP_RESERVE);

  // linked flit store
  logic [BUF_FLITS-1:0][IDX_W-1:0] next_r;
  logic [BUF_FLITS-1:0] first_r;
  logic [BUF_FLITS-1:0] last_r;

  // per-vc queues
  logic [NUM_DATA_VCS-1:0][IDX_W-1:0] head_r;
  logic [NUM_DATA_VCS-1:0][IDX_W-1:0] head_nxt;
  logic [NUM_DATA_VCS-1:0][IDX_W-1:0] tail_r;
  logic [NUM_DATA_VCS-1:0][IDX_W-1:0] tail_nxt;
  logic [NUM_DATA_VCS-1:0][CNT_W-1:0] count_r;
  logic [NUM_DATA_VCS-1:0][CNT_W-1:0] count_nxt;
  logic [NUM_DATA_VCS-1:0][CNT_W-1:0] count_kept;

  // reserved room, counted from allocation until the flit leaves
  logic [NUM_DATA_VCS-1:0][CNT_W-1:0] occ_r;
  logic [NUM_DATA_VCS-1:0][CNT_W-1:0] occ_kept;
  logic [NUM_DATA_VCS-1:0][CNT_W-1:0] occ_alloc;
  logic [NUM_DATA_VCS-1:0][CNT_W-1:0] occ_nxt;
  logic [NUM_DATA_VCS-1:0][7:0] room_r;
  logic [NUM_DATA_VCS-1:0][7:0] room_kept;
  logic [NUM_DATA_VCS-1:0][7:0] room_alloc;
  logic [NUM_DATA_VCS-1:0][7:0] room_nxt;
  logic [7:0] req_cap_kept;
  logic [7:0] req_cap_alloc;
  logic [7:0] spare_r;
  logic [7:0] spare_kept;
  logic [7:0] spare_alloc;
  logic [7:0] spare_nxt;
  logic [7:0] depth_r;
  logic [7:0] depth_kept;
  logic [7:0] depth_alloc;
  logic [7:0] depth_nxt;

  // allocation of the previous cycle, not yet in the packet counts
  logic alloc_r;
  logic alloc_down_r;

  // Packets allocated and not yet complete. Up to eight one-flit packets can
  // wait in the host's port write merge behind those in the engines.
  logic [PEND_W-1:0] keep_pkts_r;
  logic [PEND_W-1:0] keep_pkts_nxt;
  logic [PEND_W-1:0] keep_eff;
  logic [PEND_W-1:0] drop_pkts_r;
  logic [PEND_W-1:0] drop_pkts_nxt;
  logic [PEND_W-1:0] drop_eff;

  // free slots
  logic free_rst_n;
  logic free_valid;
  logic [IDX_W-1:0] free_idx;
  logic [CNT_W-1:0] free_count;

  // write stage, and the read of a row in it
  logic wr_valid_r;
  logic [IDX_W-1:0] wr_idx_r;
  logic [FLIT_W-1:0] wr_data_r;
  logic [NUM_DATA_VCS-1:0] head_in_wr;
  logic rd_en;
  logic byp_r;
  logic [FLIT_W-1:0] byp_data_r;
  logic [FLIT_W-1:0] ram_rd_data;

  logic wr_drop;
  logic wr_keep;
  logic link_wr;
  logic [VC_W-1:0] wr_vc;
  logic [IDX_W-1:0] pop_idx;
  logic [NUM_DATA_VCS-1:0] pop_vc_hit;
  logic [NUM_DATA_VCS-1:0] wr_vc_hit;

  // The allocation is counted a cycle late. Its first flit comes a cycle
  // after it at the earliest, so the counts are exact for every write.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_r      <= 1'b0;
      alloc_down_r <= 1'b0;
    end else begin
      alloc_r      <= i_alloc_valid;
      alloc_down_r <= i_alloc_valid && i_flush;
    end
  end

  // write side: a packet allocated while the link is down, or still being
  // written when it drops, is taken from the engine and thrown away
  always_comb begin
    keep_eff = keep_pkts_r;
    drop_eff = drop_pkts_r;
    if (i_flush) begin
      drop_eff = drop_pkts_r + keep_pkts_r + PEND_W'(alloc_r);
      keep_eff = '0;
    end else begin
      keep_eff = keep_pkts_r + PEND_W'(alloc_r && !alloc_down_r);
      drop_eff = drop_pkts_r + PEND_W'(alloc_down_r);
    end
  end

  assign wr_drop = i_wr_valid && (i_flush || (drop_eff != '0));
  assign wr_keep = i_wr_valid && !wr_drop;
  assign wr_vc   = i_wr_side.vc;

  always_comb begin
    keep_pkts_nxt = keep_eff;
    drop_pkts_nxt = drop_eff;
    if (wr_drop && i_wr_side.tail && (drop_eff != '0)) begin
      drop_pkts_nxt = drop_eff - 1'b1;
    end
    if (wr_keep && i_wr_side.tail) begin
      keep_pkts_nxt = keep_eff - 1'b1;
    end
  end

  // free list, cleared with the buffer on a flush
  assign free_rst_n = i_rst_n && !i_flush;

  brg_free_list #(
      .DEPTH(BUF_FLITS)
  ) u_free (
      .i_clk        (i_clk),
      .i_rst_n      (free_rst_n),
      .o_alloc_valid(free_valid),
      .o_alloc_idx  (free_idx),
      .i_alloc      (wr_keep),
      .i_free       (i_pop_valid && !i_flush),
      .i_free_idx   (pop_idx),
      .o_free_count (free_count)
  );

  // The kept flit is written from a register a cycle later, so that every
  // write pin of the macros is driven by a flop. The queues take it at once,
  // so a read in the next cycle can meet it in the write stage, and then
  // takes its data from a copy of that stage. The reset term keeps the write
  // off in the first reset cycle, before the register has taken its reset.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r <= 1'b0;
      wr_idx_r   <= '0;
    end else begin
      wr_valid_r <= wr_keep;
      if (wr_keep) begin
        wr_idx_r <= free_idx;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (wr_keep) begin
      wr_data_r <= i_wr_data;
    end
  end

  assign rd_en = i_pop_valid && i_pop_read;

  brg_ram_2p #(
      .DEPTH(BUF_FLITS),
      .WIDTH(FLIT_W)
  ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (wr_valid_r && i_rst_n),
      .i_wr_addr(wr_idx_r),
      .i_wr_data(wr_data_r),
      .i_rd_en  (rd_en),
      .i_rd_addr(pop_idx),
      .o_rd_data(ram_rd_data)
  );

  // write stage bypass
  for (genvar v = 0; v < NUM_DATA_VCS; v++) begin : g_byp
    assign head_in_wr[v] = wr_valid_r && (wr_idx_r == head_r[v]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      byp_r <= 1'b0;
    end else if (rd_en) begin
      byp_r <= head_in_wr[i_pop_vc[0+:$clog2(NUM_DATA_VCS)]];
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_en) begin
      byp_data_r <= wr_data_r;
    end
  end

  assign o_rd_data = byp_r ? byp_data_r : ram_rd_data;

  // queue heads
  assign pop_idx   = head_r[i_pop_vc[0+:$clog2(NUM_DATA_VCS)]];

  for (genvar v = 0; v < NUM_DATA_VCS; v++) begin : g_head
    assign o_avail[v] = (count_r[v] != '0);
    assign o_first[v] = first_r[head_r[v]];
    assign o_last[v] = last_r[head_r[v]];
    assign pop_vc_hit[v] = i_pop_valid && (i_pop_vc == VC_W'(v));
    assign wr_vc_hit[v] = wr_keep && (wr_vc == VC_W'(v));
  end

  // queue pointers
  always_comb begin
    for (int v = 0; v < NUM_DATA_VCS; v++) begin
      head_nxt[v]   = head_r[v];
      tail_nxt[v]   = tail_r[v];
      count_kept[v] = count_r[v] - CNT_W'(pop_vc_hit[v]);
      count_nxt[v]  = count_kept[v] + CNT_W'(wr_vc_hit[v]);
      if (pop_vc_hit[v]) begin
        head_nxt[v] = next_r[head_r[v]];
      end
      if (wr_vc_hit[v]) begin
        tail_nxt[v] = free_idx;
        if (count_kept[v] == '0) begin
          head_nxt[v] = free_idx;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
    end else begin
      head_r  <= head_nxt;
      tail_r  <= tail_nxt;
      count_r <= count_nxt;
    end
  end

  // links and flit flags, not reset; the tail of an empty queue is stale
  // and may name a slot of the other queue, so only a live tail is linked
  assign link_wr = wr_keep && (count_kept[wr_vc[0+:$clog2(NUM_DATA_VCS)]] != '0);

  always_ff @(posedge i_clk) begin
    if (link_wr) begin
      next_r[tail_r[wr_vc[0+:$clog2(NUM_DATA_VCS)]]] <= free_idx;
    end
    if (wr_keep) begin
      first_r[free_idx] <= i_wr_side.head;
      last_r[free_idx]  <= i_wr_side.tail;
    end
  end

  // room: the last RSP_RESERVE flits are kept for responses, so the request
  // room is the smaller of the response room and the request cap
  always_comb begin
    for (int v = 0; v < NUM_DATA_VCS; v++) begin
      occ_kept[v]  = occ_r[v] - CNT_W'(pop_vc_hit[v]);
      occ_alloc[v] = occ_kept[v];
      if (i_alloc_vc == VC_W'(v)) begin
        occ_alloc[v] = occ_kept[v] + CNT_W'(i_alloc_flits);
      end
    end

    depth_kept = 8'(occ_kept[VC_REQ] + occ_kept[VC_RSP]);
    depth_alloc = depth_kept + 8'(i_alloc_flits);
    req_cap_kept = 8'(BUF_COUNT) - 8'(RSP_COUNT) - 8'(occ_kept[VC_REQ]);
    req_cap_alloc = req_cap_kept;
    if (i_alloc_vc == VC_REQ) begin
      req_cap_alloc = req_cap_kept - 8'(i_alloc_flits);
    end

    room_kept[VC_RSP]  = 8'(BUF_COUNT) - depth_kept;
    room_alloc[VC_RSP] = room_kept[VC_RSP] - 8'(i_alloc_flits);
    room_kept[VC_REQ]  = (room_kept[VC_RSP] < req_cap_kept) ? room_kept[VC_RSP] : req_cap_kept;
    room_alloc[VC_REQ] = (room_alloc[VC_RSP] < req_cap_alloc) ? room_alloc[VC_RSP] : req_cap_alloc;

    // unused part of the response reserve
    spare_kept = '0;
    if (occ_kept[VC_RSP] < RSP_COUNT) begin
      spare_kept = 8'(RSP_COUNT - occ_kept[VC_RSP]);
    end
    spare_alloc = spare_kept;
    if (i_alloc_vc == VC_RSP) begin
      spare_alloc = '0;
      if (occ_alloc[VC_RSP] < RSP_COUNT) begin
        spare_alloc = 8'(RSP_COUNT - occ_alloc[VC_RSP]);
      end
    end
  end

  // the allocation only selects among values formed without it
  assign occ_nxt   = i_alloc_valid ? occ_alloc : occ_kept;
  assign room_nxt  = i_alloc_valid ? room_alloc : room_kept;
  assign depth_nxt = i_alloc_valid ? depth_alloc : depth_kept;
  assign spare_nxt = i_alloc_valid ? spare_alloc : spare_kept;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      occ_r       <= '0;
      keep_pkts_r <= '0;
      depth_r     <= '0;
      spare_r     <= 8'(RSP_RESERVE);
      for (int v = 0; v < NUM_DATA_VCS; v++) begin
        room_r[v] <= (VC_W'(v) == VC_RSP) ? 8'(BUF_FLITS) : 8'(BUF_FLITS - RSP_RESERVE);
      end
    end else begin
      occ_r       <= occ_nxt;
      keep_pkts_r <= keep_pkts_nxt;
      depth_r     <= depth_nxt;
      spare_r     <= spare_nxt;
      room_r      <= room_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_pkts_r <= '0;
    end else begin
      drop_pkts_r <= drop_pkts_nxt;
    end
  end

  assign o_room  = room_r;
  assign o_rsp_spare = spare_r;
  assign o_depth = depth_r;

  // assertions
  initial begin
    assert (BUF_FLITS <= 255 && RSP_RESERVE < BUF_FLITS && NUM_DATA_VCS == 2)
    else $fatal(1, "brg_egress_buf: unsupported sizes");
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_alloc_valid |-> (i_alloc_vc < VC_W'(NUM_DATA_VCS)) &&
      (8'(i_alloc_flits) <= room_r[i_alloc_vc[0+:$clog2(
      NUM_DATA_VCS
  )]]) && (i_alloc_flits != '0))
  else $error("brg_egress_buf: allocation above room");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_valid |-> (keep_eff != '0) || (drop_eff != '0))
  else $error("brg_egress_buf: flit written without an allocation");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_keep |-> free_valid && (wr_vc < VC_W'(NUM_DATA_VCS)))
  else $error("brg_egress_buf: kept flit without a free slot");

  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_pop_valid |-> (i_pop_vc < VC_W'(NUM_DATA_VCS)) && o_avail[i_pop_vc[0+:$clog2(
      NUM_DATA_VCS
  )]])
  else $error("brg_egress_buf: pop of an empty queue");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) (keep_eff != '1) && (drop_eff != '1))
  else $error("brg_egress_buf: pending packet count overflow");

  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (occ_r[VC_REQ] + occ_r[VC_RSP] <= BUF_COUNT) &&
      (count_r[VC_REQ] <= occ_r[VC_REQ]) && (count_r[VC_RSP] <= occ_r[VC_RSP]))
  else $error("brg_egress_buf: occupancy out of range");

  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      free_count == BUF_COUNT - count_r[VC_REQ] - count_r[VC_RSP])
  else $error("brg_egress_buf: free slots do not match the queues");

  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      occ_r[VC_REQ] <= BUF_COUNT - RSP_COUNT)
  else $error("brg_egress_buf: requests hold the response reserve");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (32'(room_r[VC_RSP]) == 32'(BUF_COUNT) - 32'(occ_r[VC_REQ]) - 32'(occ_r[VC_RSP])) &&
      (32'(room_r[VC_REQ]) == 32'(BUF_COUNT) - 32'(occ_r[VC_REQ]) -
      ((occ_r[VC_RSP] > RSP_COUNT) ? 32'(occ_r[VC_RSP]) : 32'(RSP_COUNT))) &&
      (32'(depth_r) == 32'(occ_r[VC_REQ]) + 32'(occ_r[VC_RSP])) &&
      (32'(spare_r) == ((occ_r[VC_RSP] < RSP_COUNT) ? 32'(RSP_COUNT) - 32'(occ_r[VC_RSP]) : 0)))
  else $error("brg_egress_buf: room, depth or reserve spare does not match the occupancy");

endmodule
