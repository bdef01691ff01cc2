module brg_eject_engine
  import brg_pkg::*;
  import brg_rx_pkg::*;
#(
    parameter  int NUM_PORTS  = brg_pkg::NUM_PORTS,
    parameter  int PF_DEPTH   = 3,
    parameter  int REQ_WAIT   = 4,
    parameter  int ARRIVE_WAIT = 4,
    localparam int PORT_IDX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1
) (
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    // queue heads of the own stream, whether the other stream has flits queued,
    // whether its response queue holds fewer flits than the VC reserve, and
    // whether the own response queue holds at least the reserve
    input  logic     [NUM_PORTS-1:0][NUM_DATA_VCS-1:0] i_q_valid,
    input  logic     [NUM_PORTS-1:0][NUM_DATA_VCS-1:0] i_q_done,
    input  rx_meta_t [NUM_PORTS-1:0][NUM_DATA_VCS-1:0] i_q_meta,
    input  logic     [NUM_PORTS-1:0][NUM_DATA_VCS-1:0] i_q_other,
    input  logic     [NUM_PORTS-1:0]                   i_other_below_reserve,
    input  logic     [NUM_PORTS-1:0]                   i_own_at_reserve,
    // result of each request queue head, from registers
    input  logic     [NUM_PORTS-1:0]                   i_res_present,
    // reads from the ingress ports; a grant is known before the request
    output logic     [NUM_PORTS-1:0]                   o_rd_req,
    output logic     [NUM_PORTS-1:0][       DVC_W-1:0] o_rd_vc,
    input  logic     [NUM_PORTS-1:0]                   i_rd_grant,
    input  logic     [NUM_PORTS-1:0]                   i_fill_valid,
    input  rx_meta_t [NUM_PORTS-1:0]                   i_fill_meta,
    input  logic     [NUM_PORTS-1:0][      FLIT_W-1:0] i_fill_data,
    // host stream
    output logic                                       o_tvalid,
    input  logic                                       i_tready,
    output logic     [   FLIT_W-1:0]                   o_tdata,
    output logic     [   KEEP_W-1:0]                   o_tkeep,
    output logic                                       o_tlast,
    output logic                                       o_tuser,
    // deliveries
    output logic                                       o_mdlv_valid,
    output mdlv_t                                      o_mdlv,
    output logic                                       o_dlv_valid,
    output dlv_ack_t                                   o_dlv,
    input  logic                                       i_dlv_ready
);

  localparam int PF_COUNT_W = $clog2(PF_DEPTH + 1);
  localparam int ORDER_DEPTH = NUM_PORTS * PF_DEPTH + 2;
  localparam int ORDER_COUNT_W = $clog2(ORDER_DEPTH + 1);
  localparam int DLV_DEPTH = 2;
  localparam int DLV_COUNT_W = $clog2(DLV_DEPTH + 1);
  localparam int REQ_WAIT_W = $clog2(REQ_WAIT + 1);
  localparam int ARRIVE_WAIT_W = $clog2(ARRIVE_WAIT + 1);

  // lowest request at or above the pointer, else the lowest overall
  function automatic logic [NUM_PORTS-1:0] rr_first(input logic [NUM_PORTS-1:0] req,
                                                    input logic [NUM_PORTS-1:0] mask);
    logic [NUM_PORTS-1:0] above;
    above = req & mask;
    if (above != '0) begin
      return above & (~above + 1'b1);
    end
    return req & (~req + 1'b1);
  endfunction

  typedef struct packed {
    logic              head;
    logic              tail;
    logic              err;
    logic              msg;
    logic [FLIT_W-1:0] data;
  } pf_entry_t;

  // prefetch buffers
  logic [NUM_PORTS-1:0] pf_push_ready;
  logic [NUM_PORTS-1:0] pf_valid;
  logic [NUM_PORTS-1:0] pf_pop;
  pf_entry_t [NUM_PORTS-1:0] pf_head;
  logic [NUM_PORTS-1:0][PF_COUNT_W-1:0] pf_count;
  logic [NUM_PORTS-1:0] inflight_r;
  logic [NUM_PORTS-1:0] inflight_err_r;
  logic [NUM_PORTS-1:0] room;
  logic [NUM_PORTS-1:0] rsp_room;
  logic [NUM_PORTS-1:0] req_room;
  logic [NUM_PORTS-1:0] rsp_open;
  logic req_open;

  // packet choice
  logic [NUM_PORTS-1:0][NUM_DATA_VCS-1:0] early;
  logic [NUM_PORTS-1:0][NUM_DATA_VCS-1:0] ready;
  logic [NUM_PORTS-1:0][NUM_DATA_VCS-1:0] cand;
  logic [NUM_PORTS-1:0][NUM_DATA_VCS-1:0] complete;
  logic [NUM_PORTS-1:0] rsp_req;
  logic [NUM_PORTS-1:0] req_req;
  logic rsp_complete;
  logic req_complete;
  // the response arbiter index is used, its one-hot grant is not
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_PORTS-1:0] rsp_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_PORTS-1:0] req_mask_r;
  logic [NUM_PORTS-1:0] req_mask_nxt;
  logic [NUM_PORTS-1:0] req_grant;
  logic [PORT_IDX_W-1:0] rsp_idx;
  logic [PORT_IDX_W-1:0] req_idx;
  logic rsp_any;
  logic req_any;
  logic pick_rsp;
  logic pick_valid;
  logic [PORT_IDX_W-1:0] pick_port;
  logic [DVC_W-1:0] pick_vc;
  logic pick_start;
  logic req_waiting;
  logic [REQ_WAIT_W-1:0] req_wait_count_r;
  logic req_first_r;
  logic [NUM_PORTS-1:0] stuck;
  logic [NUM_PORTS-1:0] stuck_r;
  logic arrive_start;
  logic [ARRIVE_WAIT_W-1:0] arrive_wait_count_r;
  logic arrive_first_r;

  // fetch
  logic busy_r;
  logic [PORT_IDX_W-1:0] fetch_port_r;
  logic [DVC_W-1:0] fetch_vc_r;
  logic [PORT_IDX_W-1:0] req_port;
  logic [DVC_W-1:0] req_vc;
  logic req_valid;
  logic fetch_fire;
  // match fields of the descriptor are read by brg_eject, not here
  /* verilator lint_off UNUSEDSIGNAL */
  rx_meta_t fetch_meta;
  /* verilator lint_on UNUSEDSIGNAL */
  logic order_push_ready;
  // occupancy is not needed, the queue holds an entry for every prefetched packet
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ORDER_COUNT_W-1:0] order_count;
  logic [DLV_COUNT_W-1:0] dlv_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic order_valid;
  logic order_pop;
  logic [PORT_IDX_W-1:0] order_port;

  // output stage
  logic out_valid_r;
  logic [FLIT_W-1:0] out_data_r;
  logic [KEEP_W-1:0] out_keep_r;
  logic out_last_r;
  logic [PORT_IDX_W-1:0] out_port_r;
  dlv_ack_t out_dlv_r;
  logic out_msg_r;
  mdlv_t out_mdlv_r;
  logic [KEEP_W-1:0] pkt_keep_r;
  dlv_ack_t pkt_dlv_r;
  logic pkt_msg_r;
  mdlv_t pkt_mdlv_r;
  logic succ_in_buffer;
  logic succ_in_flight;
  logic merge;
  logic beat_ready;
  logic accept;
  logic load;
  pf_entry_t load_entry;
  /* verilator lint_off UNUSEDSIGNAL */
  eject_hdr_t load_hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [KEEP_W-1:0] load_keep;
  logic dlv_push;
  logic dlv_push_ready;
  logic mdlv_valid_r;
  mdlv_t mdlv_r;

  // prefetch buffers, one per port
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_pf
    pf_entry_t fill_entry;

    assign fill_entry = '{
            head: i_fill_meta[p].head,
            tail: i_fill_meta[p].tail,
            err: i_fill_meta[p].err,
            msg: i_fill_meta[p].msg,
            data: i_fill_data[p]
        };

    brg_fifo #(
        .WIDTH($bits(pf_entry_t)),
        .DEPTH(PF_DEPTH)
    ) u_pf (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_push_valid(i_fill_valid[p]),
        .o_push_ready(pf_push_ready[p]),
        .i_push_data (fill_entry),
        .o_pop_valid (pf_valid[p]),
        .i_pop_ready (pf_pop[p]),
        .o_pop_data  (pf_head[p]),
        .o_count     (pf_count[p])
    );

    assign room[p] = (32'(pf_count[p]) + 32'(inflight_r[p])) < PF_DEPTH;
    assign rsp_room[p] = room[p] && rsp_open[p];
    assign req_room[p] = room[p] && req_open;
  end

  // wait bounds, from registers only
  // When both bounds are reached, requests go first. Starting one clears the
  // request bound, so the stuck response starts next.
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_open
    assign rsp_open[p] = !req_first_r && (!arrive_first_r || stuck_r[p]);
  end
  assign req_open = !arrive_first_r || req_first_r;

  // packet choice: complete responses, complete requests, then responses and
  // requests still arriving, each round-robin over ports. After REQ_WAIT
  // responses started past a complete request, responses wait for a request.
  // After ARRIVE_WAIT packets started past a response that can only complete
  // by being read, only such responses compete.
  // A response may start before its tail while the other stream's response
  // queue on the port is below the VC reserve. No other packet arrives on the
  // VC until its tail, so it keeps a reserved credit that only it uses.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_DATA_VCS; v++) begin
        early[p][v] = !i_q_other[p][v] || ((DVC_W'(v) == DVC_RSP) && i_other_below_reserve[p]);
        ready[p][v] = i_q_valid[p][v] && i_q_meta[p][v].head && i_rd_grant[p] &&
            ((DVC_W'(v) == DVC_REQ) ? req_room[p] : rsp_room[p]) &&
            (i_q_done[p][v] || early[p][v]);
        cand[p][v] = ready[p][v] &&
            ((DVC_W'(v) != DVC_REQ) || !i_q_meta[p][v].msg || i_res_present[p]);
        complete[p][v] = cand[p][v] && i_q_done[p][v];
      end
    end
    rsp_complete = 1'b0;
    req_complete = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      rsp_complete = rsp_complete || complete[p][DVC_RSP];
      req_complete = req_complete || complete[p][DVC_REQ];
    end
    // a packet still arriving is read at link pace, so a complete one goes first
    for (int p = 0; p < NUM_PORTS; p++) begin
      rsp_req[p] = rsp_complete ? complete[p][DVC_RSP] : cand[p][DVC_RSP];
      req_req[p] = req_complete ? complete[p][DVC_REQ] : cand[p][DVC_REQ];
    end
  end

  brg_rr_arb #(
      .N(NUM_PORTS)
  ) u_rsp_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (rsp_req),
      .i_take     (pick_start && pick_rsp),
      .o_grant    (rsp_grant),
      .o_grant_idx(rsp_idx),
      .o_valid    (rsp_any)
  );

  assign req_grant = rr_first(req_req, req_mask_r);
  assign req_any = (req_grant != '0);
  assign pick_rsp = rsp_complete || (rsp_any && !req_complete);

  always_comb begin
    req_idx = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (req_grant[p]) begin
        req_idx = req_idx | PORT_IDX_W'(p);
      end
    end
  end

  // request pointer moves past the port taken
  assign req_mask_nxt = ~(req_grant | (req_grant - 1'b1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_mask_r <= '1;
    end else if (pick_start && !pick_rsp) begin
      req_mask_r <= (req_mask_nxt == '0) ? '1 : req_mask_nxt;
    end
  end

  assign pick_valid = rsp_any || req_any;
  assign pick_port = pick_rsp ? rsp_idx : req_idx;
  assign pick_vc = pick_rsp ? DVC_RSP : DVC_REQ;
  assign pick_start = fetch_fire && !busy_r;

  // request wait bound, counted with or without the request's grant and room
  always_comb begin
    req_waiting = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (i_q_valid[p][DVC_REQ] && i_q_meta[p][DVC_REQ].head && i_q_done[p][DVC_REQ] &&
          (!i_q_meta[p][DVC_REQ].msg || i_res_present[p])) begin
        req_waiting = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_wait_count_r <= '0;
      req_first_r <= 1'b0;
    end else if (!req_waiting || (pick_start && !pick_rsp)) begin
      req_wait_count_r <= '0;
      req_first_r <= 1'b0;
    end else if (pick_start) begin
      req_wait_count_r <= req_wait_count_r + 1'b1;
      req_first_r <= (32'(req_wait_count_r) == REQ_WAIT - 1);
    end
  end

  // arrival wait bound
  // A response still arriving whose own queue holds the reserve can only reach
  // its tail by being read, because the other stream may hold every shared
  // credit. Grant and room are not required, as for the request bound.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      stuck[p] = i_q_valid[p][DVC_RSP] && i_q_meta[p][DVC_RSP].head &&
          !i_q_done[p][DVC_RSP] && i_own_at_reserve[p] && early[p][DVC_RSP];
    end
  end

  assign arrive_start = pick_start && pick_rsp && stuck[rsp_idx];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stuck_r <= '0;
      arrive_wait_count_r <= '0;
      arrive_first_r <= 1'b0;
    end else begin
      stuck_r <= stuck;
      if (stuck == '0 || arrive_start) begin
        arrive_wait_count_r <= '0;
        arrive_first_r <= 1'b0;
      end else if (pick_start && !arrive_first_r) begin
        arrive_wait_count_r <= arrive_wait_count_r + 1'b1;
        arrive_first_r <= (32'(arrive_wait_count_r) == ARRIVE_WAIT - 1);
      end
    end
  end

  // fetch: one packet at a time, one flit per granted cycle
  assign req_port = busy_r ? fetch_port_r : pick_port;
  assign req_vc = busy_r ? fetch_vc_r : pick_vc;
  assign req_valid = busy_r ? (i_q_valid[fetch_port_r][fetch_vc_r] && room[fetch_port_r] &&
      i_rd_grant[fetch_port_r]) : pick_valid;

  always_comb begin
    o_rd_req = '0;
    o_rd_vc  = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      o_rd_vc[p]  = req_vc;
      o_rd_req[p] = req_valid && (32'(req_port) == p);
    end
  end

  assign fetch_fire = (o_rd_req & i_rd_grant) != '0;
  assign fetch_meta = i_q_meta[req_port][req_vc];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      fetch_port_r <= '0;
      fetch_vc_r <= '0;
      inflight_r <= '0;
      inflight_err_r <= '0;
    end else begin
      if (fetch_fire) begin
        busy_r <= !fetch_meta.tail;
        fetch_port_r <= req_port;
        fetch_vc_r <= req_vc;
      end
      inflight_r <= o_rd_req & i_rd_grant;
      inflight_err_r <= (o_rd_req & i_rd_grant) & {NUM_PORTS{fetch_meta.err}};
    end
  end

  // packet order across the prefetch buffers
  brg_fifo #(
      .WIDTH(PORT_IDX_W),
      .DEPTH(ORDER_DEPTH)
  ) u_order (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(pick_start),
      .o_push_ready(order_push_ready),
      .i_push_data (pick_port),
      .o_pop_valid (order_valid),
      .i_pop_ready (order_pop),
      .o_pop_data  (order_port),
      .o_count     (order_count)
  );

  // output stage
  // A beat is offered only once its successor in the packet is known, so that a
  // synthetic tail can still turn the last received flit into the tlast beat.
  assign succ_in_buffer = pf_valid[out_port_r];
  assign succ_in_flight = inflight_r[out_port_r] && !inflight_err_r[out_port_r];
  assign merge = !out_last_r && succ_in_buffer && pf_head[out_port_r].err;
  assign beat_ready = out_valid_r && (out_last_r || succ_in_buffer || succ_in_flight);
  assign o_tvalid = beat_ready && !(out_last_r && !dlv_push_ready);
  assign o_tdata = out_data_r;
  assign o_tkeep = out_keep_r;
  assign o_tlast = out_last_r || merge;
  assign o_tuser = merge;
  assign accept = o_tvalid && i_tready;

  assign load_entry = pf_head[order_port];
  assign load_hdr = eject_hdr_t'(load_entry.data);
  assign load = order_valid && pf_valid[order_port] && (!out_valid_r || (accept && !merge));

  always_comb begin
    load_keep = '1;
    if (load_hdr.hdr.len[5:0] != '0) begin
      load_keep = (KEEP_W'(1) << load_hdr.hdr.len[5:0]) - KEEP_W'(1);
    end
  end

  always_comb begin
    pf_pop = '0;
    if (load) begin
      pf_pop[order_port] = 1'b1;
    end
    if (accept && merge) begin
      pf_pop[out_port_r] = 1'b1;
    end
  end

  assign order_pop = (load && load_entry.tail) || (accept && merge);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      out_last_r  <= 1'b0;
      out_port_r  <= '0;
      out_msg_r   <= 1'b0;
    end else begin
      if (load) begin
        out_valid_r <= 1'b1;
        out_last_r  <= load_entry.tail;
        out_port_r  <= order_port;
        out_msg_r   <= load_entry.head ? load_entry.msg : pkt_msg_r;
      end else if (accept) begin
        out_valid_r <= 1'b0;
        out_last_r  <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      out_data_r <= load_entry.data;
      if (load_entry.head) begin
        out_keep_r <= '1;
        out_dlv_r <= '{
            src_nid: load_hdr.hdr.src_nid,
            pkt_id: load_hdr.hdr.pkt_id,
            gen: load_hdr.hdr.gen
        };
        out_mdlv_r <= '{ctx: load_hdr.hdr.ctx, status: load_hdr.status};
        pkt_keep_r <= load_keep;
        pkt_dlv_r <= '{
            src_nid: load_hdr.hdr.src_nid,
            pkt_id: load_hdr.hdr.pkt_id,
            gen: load_hdr.hdr.gen
        };
        pkt_mdlv_r <= '{ctx: load_hdr.hdr.ctx, status: load_hdr.status};
        pkt_msg_r <= load_entry.msg;
      end else begin
        out_keep_r <= load_entry.tail ? pkt_keep_r : '1;
        out_dlv_r  <= pkt_dlv_r;
        out_mdlv_r <= pkt_mdlv_r;
      end
    end
  end

  // deliveries when the last beat is taken; a framing error is not acked
  assign dlv_push = accept && out_last_r;

  brg_fifo #(
      .WIDTH($bits(dlv_ack_t)),
      .DEPTH(DLV_DEPTH)
  ) u_dlv (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(dlv_push),
      .o_push_ready(dlv_push_ready),
      .i_push_data (out_dlv_r),
      .o_pop_valid (o_dlv_valid),
      .i_pop_ready (i_dlv_ready),
      .o_pop_data  (o_dlv),
      .o_count     (dlv_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mdlv_valid_r <= 1'b0;
    end else begin
      mdlv_valid_r <= accept && o_tlast && out_msg_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept && o_tlast) begin
      mdlv_r <= out_mdlv_r;
    end
  end

  assign o_mdlv_valid = mdlv_valid_r;
  assign o_mdlv = mdlv_r;

  // assertions
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_pf_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fill_valid[p] |-> pf_push_ready[p])
    else $error("brg_eject_engine: prefetch buffer %0d overrun", p);

    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fill_valid[p] == inflight_r[p])
    else $error("brg_eject_engine: fill on port %0d without a granted read", p);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick_start |-> order_push_ready)
  else $error("brg_eject_engine: packet order queue overrun");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_first_r && pick_start |-> !pick_rsp)
  else $error("brg_eject_engine: response started past a request at its wait bound");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(req_wait_count_r) <= REQ_WAIT && (req_first_r == (32'(req_wait_count_r) == REQ_WAIT)))
  else $error("brg_eject_engine: request wait count out of step");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      arrive_first_r && !req_first_r && pick_start |-> pick_rsp && stuck_r[pick_port])
  else $error("brg_eject_engine: packet started past a response at its arrival wait bound");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(arrive_wait_count_r) <= ARRIVE_WAIT &&
      (arrive_first_r == (32'(arrive_wait_count_r) == ARRIVE_WAIT)))
  else $error("brg_eject_engine: arrival wait count out of step");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_rd_req & i_rd_grant))
  else $error("brg_eject_engine: more than one read granted");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) load |-> !load_entry.err)
  else $error("brg_eject_engine: synthetic tail reached the output without a beat to close");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick_start |-> fetch_meta.head)
  else $error("brg_eject_engine: packet started at a flit that is not a head");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) fetch_fire && busy_r |-> !fetch_meta.head)
  else $error("brg_eject_engine: head flit fetched inside a packet");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tvalid && !i_tready |=> o_tvalid && $stable(
      o_tdata
  ) && $stable(
      o_tkeep
  ) && $stable(
      o_tlast
  ) && $stable(
      o_tuser
  ))
  else $error("brg_eject_engine: host beat changed while stalled");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) dlv_push |-> dlv_push_ready)
  else $error("brg_eject_engine: delivery queue overrun");

`ifndef SYNTHESIS
  // idle check
  // Three cycles, the header read latency, after a complete packet waits, the
  // stream offers a beat whenever tready is high. Link pace on the port at the
  // head of the packet order, a synthetic tail and a full delivery queue are
  // exempt.
  localparam int LATENCY = 3;
  logic waiting;
  logic [LATENCY-1:0] waited_r;
  logic [LATENCY-1:0] fetch_stall_r;
  logic [LATENCY-1:0][PORT_IDX_W-1:0] stall_port_r;
  logic paced;
  logic merged_r;
  logic starved;

  always_comb begin
    waiting = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_DATA_VCS; v++) begin
        if (i_q_valid[p][v] && i_q_meta[p][v].head && i_q_done[p][v] && i_rd_grant[p] &&
            ((DVC_W'(v) != DVC_REQ) || !i_q_meta[p][v].msg || i_res_present[p]) &&
            ((DVC_W'(v) == DVC_REQ) ? req_open : rsp_open[p])) begin
          waiting = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      waited_r <= '0;
      fetch_stall_r <= '0;
      stall_port_r <= '0;
      merged_r <= 1'b0;
    end else begin
      waited_r <= {waited_r[LATENCY-2:0], waiting};
      fetch_stall_r <= {
        fetch_stall_r[LATENCY-2:0],
        busy_r && !(i_q_valid[fetch_port_r][fetch_vc_r] && i_rd_grant[fetch_port_r])
      };
      stall_port_r <= {stall_port_r[LATENCY-2:0], fetch_port_r};
      merged_r <= accept && merge;
    end
  end

  always_comb begin
    paced = 1'b0;
    for (int k = 0; k < LATENCY; k++) begin
      if (fetch_stall_r[k] && order_valid && (stall_port_r[k] == order_port)) begin
        paced = 1'b1;
      end
    end
  end

  assign starved = i_tready && !o_tvalid && waited_r[LATENCY-1] &&
      !paced &&
      !(out_valid_r && !beat_ready && inflight_err_r[out_port_r]) &&
      !(beat_ready && out_last_r && !dlv_push_ready) && !merged_r;

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !starved)
  else $error("brg_eject_engine: stream idle while a complete packet waits");
`endif

endmodule
