module brg_host_tx_dispatch
  import brg_pkg::*;
  import brg_host_tx_pkg::*;
#(
    parameter int NUM_PORTS = brg_pkg::NUM_PORTS,
    parameter int FLOW_W    = brg_pkg::FLOW_W
) (
    input  logic                                              i_clk,
    input  logic                                              i_rst_n,
    input  logic                                              i_run,
    // order tags of ordered first beats
    input  logic     [NUM_STREAMS-1:0]                        i_ord_valid,
    input  logic     [NUM_STREAMS-1:0][     CLASS_W-1:0]      i_ord_cls,
    output logic     [NUM_STREAMS-1:0][   ORD_SEQ_W-1:0]      o_ord_seq,
    // class queues
    input  logic     [NUM_STREAMS-1:0][ NUM_CLASSES-1:0]      i_head_valid,
    input  desc_t    [NUM_STREAMS-1:0][ NUM_CLASSES-1:0]      i_head_desc,
    output logic     [NUM_STREAMS-1:0]                        o_pop_valid,
    output logic     [    CLASS_W-1:0]                        o_pop_cls,
    output logic     [NUM_STREAMS-1:0]                        o_commit_valid,
    output logic     [    CLASS_W-1:0]                        o_commit_cls,
    output logic     [NUM_STREAMS-1:0]                        o_rewind_valid,
    output logic     [    CLASS_W-1:0]                        o_rewind_cls,
    output logic     [NUM_STREAMS-1:0][      SLOT_W-1:0]      o_rewind_hdr,
    // engines
    input  logic     [NUM_STREAMS-1:0][     FLITS_W-1:0]      i_eng_rem,
    input  logic     [NUM_STREAMS-1:0]                        i_eng_go,
    input  logic     [NUM_STREAMS-1:0]                        i_eng_drop,
    input  logic     [NUM_STREAMS-1:0][      PORT_W-1:0]      i_eng_port,
    output logic     [NUM_STREAMS-1:0]                        o_start_valid,
    output start_t                                            o_start,
    // packet ids
    input  logic                                              i_id_valid,
    input  logic     [   PKT_ID_W-1:0]                        i_id,
    input  logic     [      GEN_W-1:0]                        i_id_gen,
    output logic                                              o_id_take,
    output trk_rec_t                                          o_id_rec,
    // flow table
    output logic                                              o_flow_lk_valid,
    output logic     [     FLOW_W-1:0]                        o_flow_lk_flow,
    input  logic                                              i_flow_lk_valid,
    input  logic     [     PORT_W-1:0]                        i_flow_lk_port,
    input  logic                                              i_flow_lk_busy,
    input  logic                                              i_flow_lk_frozen,
    output logic                                              o_flow_upd_valid,
    output logic     [     FLOW_W-1:0]                        o_flow_upd_flow,
    output logic     [     PORT_W-1:0]                        o_flow_upd_port,
    output logic                                              o_flow_upd_send,
    output logic                                              o_flow_upd_freeze,
    // port choice
    output logic                                              o_adapt_req_valid,
    output logic     [       VC_W-1:0]                        o_adapt_req_vc,
    output logic     [            6:0]                        o_adapt_req_flits,
    input  logic                                              i_adapt_valid,
    input  logic     [     PORT_W-1:0]                        i_adapt_port,
    input  logic     [  NUM_PORTS-1:0]                        i_port_down,
    // egress
    input  logic     [  NUM_PORTS-1:0][NUM_DATA_VCS-1:0][7:0] i_egr_room,
    output logic     [  NUM_PORTS-1:0]                        o_egr_alloc_valid,
    output logic     [  NUM_PORTS-1:0][        VC_W-1:0]      o_egr_alloc_vc,
    output logic     [  NUM_PORTS-1:0][             6:0]      o_egr_alloc_flits,
    // drop events
    output logic                                              o_evt_valid,
    output logic     [   STREAM_W-1:0]                        o_evt_stream,
    output evt_t                                              o_evt,
    input  logic                                              i_evt_ready
);

  localparam int NUM_HEADS = NUM_STREAMS * NUM_CLASSES;
  localparam int HEAD_W = $clog2(NUM_HEADS);
  localparam logic [ORD_SEQ_W-1:0] SEQ_ONE = ORD_SEQ_W'(1);
  localparam int PORT_IDX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;

  // order tags
  logic [NUM_CLASSES-1:0][ORD_SEQ_W-1:0] seq_alloc_r;
  logic [NUM_CLASSES-1:0][ORD_SEQ_W-1:0] seq_spec_r;
  logic [NUM_CLASSES-1:0][ORD_SEQ_W-1:0] seq_commit_r;
  logic [NUM_CLASSES-1:0][ORD_SEQ_W-1:0] seq_alloc_nxt;
  logic [NUM_CLASSES-1:0][ORD_SEQ_W-1:0] seq_spec_nxt;
  logic [NUM_CLASSES-1:0][ORD_SEQ_W-1:0] seq_commit_nxt;

  // selection
  logic [NUM_STREAMS-1:0] engine_ok_pred;
  logic [NUM_HEADS-1:0] sel_req;
  // the arbiter index is used, its one-hot grant is not
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_HEADS-1:0] sel_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [HEAD_W-1:0] sel_idx;
  logic sel_valid;
  cand_t s0;
  cand_t s1_r;
  cand_t s2_r;
  cand_t s3_r;
  logic [NUM_DATA_VCS-1:0][7:0] room_hint_r;
  logic [NUM_DATA_VCS-1:0][7:0] room_hint_nxt;
  logic id_hint_r;

  // stage 2: port check against the state that stage 3 leaves behind
  logic [STREAM_W-1:0] other;
  logic [7:0] pair_flits_r;
  logic [NUM_PORTS-1:0][7:0] need;
  logic y_blocks;
  logic [NUM_PORTS-1:0] other_busy;
  logic [NUM_PORTS-1:0] usable;
  logic pick_valid;
  logic [PORT_W-1:0] pick_port;
  logic [NUM_PORTS-1:0] usable_r;
  logic pick_valid_r;
  logic [PORT_W-1:0] pick_port_r;

  // own updates that the flow lookup leaves out
  logic same_flow_1_r;
  logic same_flow_2_r;
  logic fwd_1_send;
  logic fwd_1_freeze;
  logic fwd_2_send_r;
  logic fwd_2_freeze_r;
  logic [PORT_W-1:0] fwd_2_port_r;
  logic fwd_send;
  logic [PORT_W-1:0] fwd_port;
  logic flow_busy;
  logic flow_frozen;
  logic [PORT_W-1:0] flow_port;

  // stage 3: decision
  cand_t y;
  logic [STREAM_W-1:0] y_other;
  logic [VC_W-1:0] y_vc;
  logic y_live;
  logic engine_free;
  logic pinned;
  logic pin_down;
  logic other_holds;
  logic [NUM_PORTS-1:0] port_free;
  logic port_ok;
  logic [PORT_W-1:0] send_port;
  logic port_held;
  logic port_last;
  logic delay;
  logic send;
  logic drop;
  logic commit;
  logic fail;

  // a failure rewinds its class in the next cycle
  logic fail_r;
  logic [CLASS_W-1:0] fail_cls_r;
  logic [STREAM_W-1:0] fail_stream_r;
  logic [SLOT_W-1:0] fail_hdr_r;
  logic kill_s1;
  logic kill_s2;
  logic kill_s3;

  // flow table update, from flops
  logic upd_valid_r;
  logic [FLOW_W-1:0] upd_flow_r;
  logic [PORT_W-1:0] upd_port_r;
  logic upd_send_r;
  logic upd_freeze_r;

  // drop event
  logic evt_valid_r;
  logic [STREAM_W-1:0] evt_stream_r;
  evt_t evt_r;
  evt_error_t evt_body;

  // order tag assignment, stream 0 first in a tie
  always_comb begin
    seq_alloc_nxt = seq_alloc_r;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      o_ord_seq[s] = seq_alloc_nxt[i_ord_cls[s]];
      if (i_ord_valid[s]) begin
        seq_alloc_nxt[i_ord_cls[s]] = seq_alloc_nxt[i_ord_cls[s]] + SEQ_ONE;
      end
    end
  end

  // engine free three cycles on, assuming every older choice of its stream is sent
  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (s2_r.valid && s2_r.stream == STREAM_W'(s)) begin
        engine_ok_pred[s] = s2_r.desc.flits <= FLITS_W'(2);
      end else if (s3_r.valid && s3_r.stream == STREAM_W'(s)) begin
        engine_ok_pred[s] = (s3_r.desc.flits <= FLITS_W'(3)) && (i_eng_rem[s] <= FLITS_W'(4));
      end else begin
        engine_ok_pred[s] = i_eng_rem[s] <= FLITS_W'(4);
      end
    end
  end

  // heads whose path can proceed; the class of a failed choice waits for its rewind
  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        logic path_ok;
        if (i_head_desc[s][c].ordered) begin
          path_ok = (i_head_desc[s][c].seq == seq_spec_r[c]);
        end else begin
          path_ok = id_hint_r &&
              (room_hint_r[i_head_desc[s][c].rsp] >= 8'(i_head_desc[s][c].flits));
        end
        sel_req[s*NUM_CLASSES+c] = i_run && i_head_valid[s][c] && path_ok &&
            engine_ok_pred[s] && !(s1_r.valid && s1_r.stream == STREAM_W'(s)) &&
            !(fail_r && fail_cls_r == CLASS_W'(c));
      end
    end
  end

  brg_rr_arb #(
      .N(NUM_HEADS)
  ) u_sel_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (sel_req),
      .i_take     (sel_valid),
      .o_grant    (sel_grant),
      .o_grant_idx(sel_idx),
      .o_valid    (sel_valid)
  );

  always_comb begin
    s0        = '0;
    s0.valid  = sel_valid;
    s0.stream = sel_idx[HEAD_W-1-:STREAM_W];
    s0.cls    = sel_idx[CLASS_W-1:0];
    s0.desc   = i_head_desc[s0.stream][s0.cls];
  end

  always_comb begin
    o_pop_valid = '0;
    o_pop_valid[s0.stream] = s0.valid;
    o_pop_cls = s0.cls;
  end

  // stage 1: flow lookup and port choice requests
  assign o_flow_lk_valid = s1_r.valid && s1_r.desc.ordered;
  assign o_flow_lk_flow = s1_r.desc.flow[FLOW_W-1:0];
  assign o_adapt_req_valid = s1_r.valid;
  assign o_adapt_req_vc = s1_r.desc.rsp ? VC_RSP : VC_REQ;
  assign o_adapt_req_flits = 7'(s1_r.desc.flits);

  // stage 2: the ports that can take the packet in the next cycle, after the
  // decision of stage 3 in this cycle
  assign other = ~s2_r.stream;

  // the allocation of stage 3 is not yet in the egress room
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      need[p] = 8'(s2_r.desc.flits);
      if (send && send_port == PORT_W'(p)) begin
        need[p] = pair_flits_r;
      end
    end
  end

  // a port can be taken behind the other engine when that one has at most
  // one flit of it left to read in the next cycle; the engine then reads the
  // header a cycle late
  assign y_blocks = send && y.stream == other &&
      !((y.desc.flits == FLITS_W'(1)) ||
      (y.desc.flits == FLITS_W'(2) && i_eng_rem[other] == '0 && !delay));

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic held;
      held = ((i_eng_rem[other] > FLITS_W'(2)) ||
          (i_eng_rem[other] == FLITS_W'(2) && !i_eng_go[other])) &&
          !i_eng_drop[other] && (i_eng_port[other] == PORT_W'(p));
      other_busy[p] = held || (y_blocks && send_port == PORT_W'(p));
      usable[p] = !i_port_down[p] && !other_busy[p] &&
          (i_egr_room[p][s2_r.desc.rsp] >= need[p]);
    end
  end

  // the chosen port, or the next usable one when the other engine holds it or its room went
  always_comb begin
    pick_valid = 1'b0;
    pick_port  = '0;
    for (int k = NUM_PORTS - 1; k >= 0; k--) begin
      int q;
      q = 32'(i_adapt_port) + k;
      if (q >= NUM_PORTS) begin
        q = q - NUM_PORTS;
      end
      if (i_adapt_valid && 32'(i_adapt_port) < NUM_PORTS && usable[q]) begin
        pick_valid = 1'b1;
        pick_port  = PORT_W'(q);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      usable_r     <= '0;
      pick_valid_r <= 1'b0;
      pick_port_r  <= '0;
      pair_flits_r <= '0;
    end else begin
      usable_r     <= usable;
      pick_valid_r <= pick_valid;
      pick_port_r  <= pick_port;
      pair_flits_r <= 8'(s1_r.desc.flits) + 8'(s2_r.desc.flits);
    end
  end

  // The flow lookup leaves out the updates of the two choices ahead. Their
  // flows are compared with this choice's while it is in stages 1 and 2, and the
  // registered match is combined with the update.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      same_flow_1_r  <= 1'b0;
      same_flow_2_r  <= 1'b0;
      fwd_2_send_r   <= 1'b0;
      fwd_2_freeze_r <= 1'b0;
      fwd_2_port_r   <= '0;
    end else begin
      same_flow_1_r  <= s3_r.desc.flow[FLOW_W-1:0] == s2_r.desc.flow[FLOW_W-1:0];
      same_flow_2_r  <= s3_r.desc.flow[FLOW_W-1:0] == s1_r.desc.flow[FLOW_W-1:0];
      fwd_2_send_r   <= same_flow_2_r && upd_valid_r && upd_send_r;
      fwd_2_freeze_r <= same_flow_2_r && upd_valid_r && upd_freeze_r;
      fwd_2_port_r   <= upd_port_r;
    end
  end

  assign fwd_1_send = same_flow_1_r && upd_valid_r && upd_send_r;
  assign fwd_1_freeze = same_flow_1_r && upd_valid_r && upd_freeze_r;
  assign fwd_send = fwd_1_send || fwd_2_send_r;
  assign fwd_port = fwd_1_send ? upd_port_r : fwd_2_port_r;
  assign flow_busy = i_flow_lk_busy || fwd_send;
  assign flow_port = fwd_send ? fwd_port : i_flow_lk_port;
  assign flow_frozen = i_flow_lk_frozen || fwd_1_freeze || fwd_2_freeze_r;

  // stage 3: decision on the flow lookup result, the id and the engines
  assign y = s3_r;
  assign y_other = ~y.stream;
  assign y_vc = y.desc.rsp ? VC_RSP : VC_REQ;
  assign y_live = y.valid && !kill_s3;
  assign engine_free = (i_eng_rem[y.stream] == '0) ||
      (i_eng_rem[y.stream] == FLITS_W'(1) && i_eng_go[y.stream]);

  // the pinned port of a busy flow, otherwise the port checked in stage 2
  assign pinned = y.desc.ordered && flow_busy;
  assign send_port = pinned ? flow_port : pick_port_r;
  assign pin_down = pinned && i_port_down[PORT_IDX_W'(flow_port)];

  // the other engine still on the port reads its last flit in this cycle
  assign port_held = (i_eng_rem[y_other] != '0) && !i_eng_drop[y_other] &&
      (i_eng_port[y_other] == send_port);
  assign port_last = (i_eng_rem[y_other] == FLITS_W'(1)) && i_eng_go[y_other];
  assign delay = port_held;

  // every port is checked before the lookup result picks one
  assign other_holds = (i_eng_rem[y_other] != '0) && !i_eng_drop[y_other] && !port_last;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_free[p] = usable_r[p] && !i_port_down[p] &&
          !(other_holds && i_eng_port[y_other] == PORT_W'(p));
    end
  end

  assign port_ok = pinned ? port_free[PORT_IDX_W'(flow_port)] :
      pick_valid_r && port_free[PORT_IDX_W'(pick_port_r)];

  assign send = y_live && engine_free && i_id_valid && port_ok &&
      !(y.desc.ordered && flow_frozen);
  assign drop = y_live && engine_free && !evt_valid_r && y.desc.ordered &&
      (flow_frozen || pin_down);
  assign commit = send || drop;
  assign fail = y_live && !commit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fail_r <= 1'b0;
    end else begin
      fail_r <= fail;
    end
  end

  always_ff @(posedge i_clk) begin
    fail_cls_r    <= y.cls;
    fail_stream_r <= y.stream;
    fail_hdr_r    <= y.desc.hdr;
  end

  // a failed choice returns every younger choice of its class to the queues
  assign kill_s1 = fail_r && s1_r.valid && s1_r.cls == fail_cls_r;
  assign kill_s2 = fail_r && s2_r.valid && s2_r.cls == fail_cls_r;
  assign kill_s3 = fail_r && s3_r.valid && s3_r.cls == fail_cls_r;

  // the oldest killed choice of the other stream sets its rewind
  always_comb begin
    o_rewind_valid = '0;
    o_rewind_hdr = '0;
    o_rewind_cls = fail_cls_r;
    o_rewind_valid[fail_stream_r] = fail_r;
    o_rewind_hdr[fail_stream_r] = fail_hdr_r;
    if (kill_s1 && s1_r.stream != fail_stream_r) begin
      o_rewind_valid[s1_r.stream] = 1'b1;
      o_rewind_hdr[s1_r.stream]   = s1_r.desc.hdr;
    end
    if (kill_s2 && s2_r.stream != fail_stream_r) begin
      o_rewind_valid[s2_r.stream] = 1'b1;
      o_rewind_hdr[s2_r.stream]   = s2_r.desc.hdr;
    end
    if (kill_s3 && s3_r.stream != fail_stream_r) begin
      o_rewind_valid[s3_r.stream] = 1'b1;
      o_rewind_hdr[s3_r.stream]   = s3_r.desc.hdr;
    end
  end

  always_comb begin
    o_commit_valid = '0;
    o_commit_valid[y.stream] = commit;
    o_commit_cls = y.cls;
    o_start_valid = '0;
    o_start_valid[y.stream] = commit;
    o_start = '0;
    o_start.desc = y.desc;
    o_start.cls = y.cls;
    o_start.drop = drop;
    o_start.delay = delay;
    o_start.port = send_port;
    o_start.pkt_id = i_id;
    o_start.gen = i_id_gen;
  end

  assign o_id_take = send;
  always_comb begin
    o_id_rec         = '0;
    o_id_rec.flow    = brg_pkg::FLOW_W'(y.desc.flow[FLOW_W-1:0]);
    o_id_rec.ordered = y.desc.ordered;
    o_id_rec.cookie  = y.desc.cookie;
    o_id_rec.dst_nid = y.desc.dst_nid;
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      o_egr_alloc_valid[p] = send && (send_port == PORT_W'(p));
      o_egr_alloc_vc[p]    = y_vc;
      o_egr_alloc_flits[p] = 7'(y.desc.flits);
    end
  end

  // order counters
  always_comb begin
    seq_spec_nxt   = seq_spec_r;
    seq_commit_nxt = seq_commit_r;
    if (s0.valid && s0.desc.ordered) begin
      seq_spec_nxt[s0.cls] = seq_spec_r[s0.cls] + SEQ_ONE;
    end
    if (commit && y.desc.ordered) begin
      seq_commit_nxt[y.cls] = seq_commit_r[y.cls] + SEQ_ONE;
    end
    if (fail_r) begin
      seq_spec_nxt[fail_cls_r] = seq_commit_r[fail_cls_r];
    end
  end

  // room hint for the selection
  always_comb begin
    room_hint_nxt = '0;
    for (int v = 0; v < NUM_DATA_VCS; v++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (!i_port_down[p] && i_egr_room[p][v] > room_hint_nxt[v]) begin
          room_hint_nxt[v] = i_egr_room[p][v];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_r         <= '0;
      s2_r         <= '0;
      s3_r         <= '0;
      seq_alloc_r  <= '0;
      seq_spec_r   <= '0;
      seq_commit_r <= '0;
      room_hint_r  <= '0;
      id_hint_r    <= 1'b0;
    end else begin
      s1_r         <= s0;
      s2_r         <= s1_r;
      s3_r         <= s2_r;
      s2_r.valid   <= s1_r.valid && !kill_s1;
      s3_r.valid   <= s2_r.valid && !kill_s2;
      seq_alloc_r  <= seq_alloc_nxt;
      seq_spec_r   <= seq_spec_nxt;
      seq_commit_r <= seq_commit_nxt;
      room_hint_r  <= room_hint_nxt;
      id_hint_r    <= i_id_valid;
    end
  end

  // flow table update
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      upd_valid_r  <= 1'b0;
      upd_flow_r   <= '0;
      upd_port_r   <= '0;
      upd_send_r   <= 1'b0;
      upd_freeze_r <= 1'b0;
    end else begin
      upd_valid_r  <= (send && y.desc.ordered) || (drop && pin_down);
      upd_flow_r   <= y.desc.flow[FLOW_W-1:0];
      upd_port_r   <= send_port;
      upd_send_r   <= send;
      upd_freeze_r <= drop && pin_down;
    end
  end

  assign o_flow_upd_valid  = upd_valid_r;
  assign o_flow_upd_flow   = upd_flow_r;
  assign o_flow_upd_port   = upd_port_r;
  assign o_flow_upd_send   = upd_send_r;
  assign o_flow_upd_freeze = upd_freeze_r;

  // drop event
  always_comb begin
    evt_body        = '0;
    evt_body.detail = 32'(y.desc.dst_nid);
    evt_body.cookie = y.desc.cookie;
    evt_body.source = 4'(y.stream);
    evt_body.code   = flow_frozen ? ERR_FROZEN_DROP : ERR_PIN_DOWN_DROP;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_valid_r <= 1'b0;
    end else if (drop) begin
      evt_valid_r <= 1'b1;
    end else if (i_evt_ready) begin
      evt_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (drop) begin
      evt_stream_r <= y.stream;
      evt_r.kind   <= EVT_ERROR;
      evt_r.body   <= evt_body;
    end
  end

  assign o_evt_valid  = evt_valid_r;
  assign o_evt_stream = evt_stream_r;
  assign o_evt        = evt_r;

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s3_r.valid && s3_r.desc.ordered |-> i_flow_lk_valid)
  else $error("brg_host_tx_dispatch: flow lookup result missing");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_id_take |-> i_id_valid)
  else $error("brg_host_tx_dispatch: id taken while none is offered");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_egr_alloc_valid))
  else $error("brg_host_tx_dispatch: more than one egress reserved");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      send |-> !i_port_down[PORT_IDX_W'(send_port)] &&
      i_egr_room[PORT_IDX_W'(send_port)][y.desc.rsp] >= 8'(y.desc.flits))
  else $error("brg_host_tx_dispatch: packet sent to a port that cannot take it");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      y.valid && y.desc.ordered && fwd_1_send && fwd_2_send_r |-> upd_port_r == fwd_2_port_r)
  else $error("brg_host_tx_dispatch: two forwarded sends of one flow on different ports");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      y.valid && y.desc.ordered && i_flow_lk_busy && fwd_send |-> fwd_port == i_flow_lk_port)
  else $error("brg_host_tx_dispatch: forwarded send off the pinned port of a busy flow");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(send && drop))
  else $error("brg_host_tx_dispatch: packet both sent and dropped");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      y_live && y.desc.ordered |-> y.desc.seq == seq_commit_r[y.cls])
  else $error("brg_host_tx_dispatch: ordered packet out of turn");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(s1_r.valid && s2_r.valid && s1_r.stream == s2_r.stream) &&
      !(s2_r.valid && s3_r.valid && s2_r.stream == s3_r.stream))
  else $error("brg_host_tx_dispatch: two choices of one stream in adjacent stages");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      send |-> !port_held || (port_last && delay))
  else $error("brg_host_tx_dispatch: packet sent to a port the other engine still reads");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fail_r |-> !(s0.valid && s0.cls == fail_cls_r))
  else $error("brg_host_tx_dispatch: class selected in the cycle of its rewind");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) drop |-> !evt_valid_r)
  else $error("brg_host_tx_dispatch: drop event over a pending one");

endmodule
