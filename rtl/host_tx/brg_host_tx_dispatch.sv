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
    // class map writes and ordered counts
    input  logic                                              i_class_wr_valid,
    input  logic     [NUM_CLASSES-1:0]                        i_class_wr_map,
    output logic                                              o_class_wr_done,
    output logic     [NUM_CLASSES-1:0]                        o_class_wr_refused,
    output logic     [NUM_CLASSES-1:0]                        o_class_map,
    output logic     [NUM_CLASSES-1:0][ ORD_COUNT_W-1:0]      o_ord_count,
    // order tags of ordered first beats
    input  logic     [NUM_STREAMS-1:0]                        i_ord_valid,
    input  logic     [NUM_STREAMS-1:0][     CLASS_W-1:0]      i_ord_cls,
    output logic     [NUM_STREAMS-1:0][   ORD_SEQ_W-1:0]      o_ord_seq,
    // class queues
    input  logic     [NUM_STREAMS-1:0][ NUM_CLASSES-1:0]      i_head_valid,
    input  desc_t    [NUM_STREAMS-1:0][ NUM_CLASSES-1:0]      i_head_desc,
    input  desc_t    [NUM_STREAMS-1:0][ NUM_CLASSES-1:0]      i_next_desc,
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
    // flits that the port write merges hold back
    input  logic     [  NUM_PORTS-1:0][MERGE_COUNT_W-1:0]     i_merge_count,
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
    input  logic                                              i_flow_dec_valid,
    input  logic     [     FLOW_W-1:0]                        i_flow_dec_flow,
    input  logic     [    CLASS_W-1:0]                        i_flow_dec_cls,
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
    input  logic     [  NUM_PORTS-1:0][             7:0]      i_egr_rsp_spare,
    output logic     [  NUM_PORTS-1:0]                        o_egr_alloc_valid,
    output logic     [  NUM_PORTS-1:0][        VC_W-1:0]      o_egr_alloc_vc,
    output logic     [  NUM_PORTS-1:0][             6:0]      o_egr_alloc_flits,
    // drop events
    output logic                                              o_evt_valid,
    output logic     [   STREAM_W-1:0]                        o_evt_stream,
    output evt_t                                              o_evt,
    input  logic                                              i_evt_ready
);

  localparam logic [ORD_SEQ_W-1:0] SEQ_ONE = ORD_SEQ_W'(1);
  localparam int PORT_IDX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam int NUM_RECENT = 32;
  localparam int OUT_W = 4;
  localparam logic [OUT_W-1:0] OUT_ONE = OUT_W'(1);
  localparam int WAIT_GRANTS = 8;
  localparam int WAIT_W = $clog2(WAIT_GRANTS + 1);
  localparam logic [WAIT_W-1:0] WAIT_FULL = WAIT_W'(WAIT_GRANTS);

  // order tags
  logic [NUM_CLASSES-1:0][ORD_SEQ_W-1:0] seq_alloc_r;
  logic [NUM_CLASSES-1:0][ORD_SEQ_W-1:0] seq_spec_r;
  logic [NUM_CLASSES-1:0][ORD_SEQ_W-1:0] seq_commit_r;
  logic [NUM_CLASSES-1:0][ORD_SEQ_W-1:0] seq_alloc_nxt;
  logic [NUM_CLASSES-1:0][ORD_SEQ_W-1:0] seq_spec_nxt;
  logic [NUM_CLASSES-1:0][ORD_SEQ_W-1:0] seq_commit_nxt;
  logic [NUM_CLASSES-1:0][ORD_SEQ_W-1:0] seq_spec_inc;

  // head flags formed a cycle ahead
  logic [NUM_STREAMS-1:0][NUM_CLASSES-1:0] head_ord_r;
  logic [NUM_STREAMS-1:0][NUM_CLASSES-1:0] tag_same_r;
  logic [NUM_STREAMS-1:0][NUM_CLASSES-1:0] tag_next_r;
  logic [NUM_STREAMS-1:0][NUM_CLASSES-1:0] tag_commit_r;
  logic [NUM_STREAMS-1:0][NUM_CLASSES-1:0][NUM_DATA_VCS-1:0] room_ok_r;
  logic [NUM_STREAMS-1:0][NUM_CLASSES-1:0][NUM_CLASSES-1:0] older_r;
  logic [NUM_STREAMS-1:0][NUM_CLASSES-1:0] head_ord_nxt;
  logic [NUM_STREAMS-1:0][NUM_CLASSES-1:0] tag_same_nxt;
  logic [NUM_STREAMS-1:0][NUM_CLASSES-1:0] tag_next_nxt;
  logic [NUM_STREAMS-1:0][NUM_CLASSES-1:0] tag_commit_nxt;
  logic [NUM_STREAMS-1:0][NUM_CLASSES-1:0][NUM_DATA_VCS-1:0] room_ok_nxt;
  logic [NUM_STREAMS-1:0][NUM_CLASSES-1:0][NUM_CLASSES-1:0] older_nxt;
  logic [NUM_STREAMS-1:0][NUM_CLASSES-1:0] pin_valid_r;
  logic [NUM_STREAMS-1:0][NUM_CLASSES-1:0][PORT_W-1:0] pin_port_r;
  logic [NUM_STREAMS-1:0][NUM_CLASSES-1:0] pin_valid_nxt;
  logic [NUM_STREAMS-1:0][NUM_CLASSES-1:0][PORT_W-1:0] pin_port_nxt;
  logic [NUM_STREAMS-1:0][NUM_CLASSES-1:0] room_pin_r;
  logic [NUM_STREAMS-1:0][NUM_CLASSES-1:0] room_pin_nxt;
  logic [NUM_STREAMS-1:0][NUM_CLASSES-1:0] shut_r;
  logic [NUM_STREAMS-1:0][NUM_CLASSES-1:0] shut_nxt;
  logic [NUM_STREAMS-1:0] open_any;
  logic [NUM_CLASSES-1:0] tag_adv_r;
  logic [NUM_CLASSES-1:0] tag_reset_r;

  // selection
  logic [NUM_STREAMS-1:0] engine_ok_pred;
  logic [NUM_STREAMS-1:0][NUM_CLASSES-1:0] tag_ok;
  logic [NUM_STREAMS-1:0][NUM_CLASSES-1:0] head_wait;
  logic [NUM_STREAMS-1:0][NUM_CLASSES-1:0] head_req;
  logic [NUM_STREAMS-1:0][NUM_CLASSES-1:0] head_claimed;
  logic [NUM_STREAMS-1:0][NUM_CLASSES-1:0] head_urgent;
  logic [NUM_STREAMS-1:0] urgent_used;
  logic [NUM_STREAMS-1:0] urgent_skip_r;
  logic [NUM_STREAMS-1:0][NUM_CLASSES-1:0] sel_req;
  logic [NUM_STREAMS-1:0][NUM_CLASSES-1:0] sel_grant;
  logic [NUM_STREAMS-1:0][CLASS_W-1:0] sel_cls;
  logic [NUM_STREAMS-1:0] sel_any;
  logic [STREAM_W-1:0] sel_stream;
  logic sel_valid;
  logic [STREAM_W-1:0] last_stream_r;
  logic prefer_one;
  cand_t s0;
  cand_t s1_r;
  cand_t s2_r;
  cand_t s3_r;
  logic id_hint_r;

  // stage 2: port check against the state that stage 3 leaves behind
  logic [STREAM_W-1:0] other;
  logic [7:0] pair_flits_r;
  logic [NUM_PORTS-1:0][7:0] need;
  logic y_blocks;
  logic [NUM_PORTS-1:0] other_busy;
  logic [NUM_PORTS-1:0] usable;
  logic [NUM_RECENT-1:0] recent_valid_r;
  logic [NUM_RECENT-1:0][FLOW_W-1:0] recent_flow_r;
  logic [NUM_RECENT-1:0][PORT_W-1:0] recent_port_r;
  logic [NUM_RECENT-1:0][OUT_W-1:0] recent_out_r;
  logic [NUM_RECENT-1:0] recent_valid_nxt;
  logic [NUM_RECENT-1:0][FLOW_W-1:0] recent_flow_nxt;
  logic [NUM_RECENT-1:0][PORT_W-1:0] recent_port_nxt;
  logic [NUM_RECENT-1:0][OUT_W-1:0] recent_out_nxt;
  logic [$clog2(NUM_RECENT)-1:0] recent_victim_r;
  logic [$clog2(NUM_RECENT)-1:0] recent_victim_nxt;
  logic dec_valid_r;
  logic [FLOW_W-1:0] dec_flow_r;
  logic hint_valid;
  logic [PORT_W-1:0] hint_port;
  logic [NUM_PORTS-1:0] usable_pref;
  logic [NUM_PORTS-1:0] pick_mask;
  logic pick_valid;
  logic [PORT_W-1:0] pick_port;
  logic [NUM_PORTS-1:0] usable_r;
  logic [NUM_PORTS-1:0] room_short;
  logic [NUM_PORTS-1:0] room_short_r;
  logic [NUM_PORTS-1:0] spare_fit_r;
  logic [PORT_W-1:0] room_pick;
  logic [PORT_W-1:0] room_pick_r;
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
  logic own_idle;
  logic [NUM_PORTS-1:0] merge_full;
  logic delay;
  logic behind;
  logic beside_r;
  logic beside_2_r;
  logic [PORT_W-1:0] beside_port_r;
  logic [PORT_W-1:0] beside_port_2_r;
  logic send;
  logic drop;
  logic commit;
  logic fail;

  // port claims of classes that failed on a port the other engine held
  logic [NUM_STREAMS-1:0] held_r;
  logic [NUM_STREAMS-1:0][CLASS_W-1:0] held_cls_r;
  logic [NUM_STREAMS-1:0] claim_r;
  logic [NUM_STREAMS-1:0][CLASS_W-1:0] claim_cls_r;
  logic [NUM_STREAMS-1:0][PORT_W-1:0] claim_port_r;
  logic other_active;
  logic claim_need;
  logic held_fail;
  logic held_long;
  logic held_again;
  logic claim_set;
  logic claim_done;

  // room waiters and the room claim
  logic [NUM_STREAMS-1:0] wait_r;
  logic [NUM_STREAMS-1:0][CLASS_W-1:0] wait_cls_r;
  logic [NUM_STREAMS-1:0] wait_rsp_r;
  logic [NUM_STREAMS-1:0][WAIT_W-1:0] wait_count_r;
  logic [NUM_STREAMS-1:0][NUM_CLASSES-1:0] wait_force_r;
  logic [NUM_STREAMS-1:0][NUM_CLASSES-1:0] wait_force_nxt;
  logic [NUM_STREAMS-1:0][NUM_CLASSES-1:0] wait_cand;
  logic [NUM_STREAMS-1:0][NUM_CLASSES-1:0] wait_head;
  logic [NUM_STREAMS-1:0][NUM_CLASSES-1:0] wait_counted;
  logic [NUM_STREAMS-1:0] wait_latch;
  logic [NUM_STREAMS-1:0] wait_ready;
  logic [NUM_STREAMS-1:0] wait_clear;
  logic [NUM_STREAMS-1:0] wait_inc;
  logic room_r;
  logic [STREAM_W-1:0] room_stream_r;
  logic [CLASS_W-1:0] room_cls_r;
  logic room_rsp_r;
  logic [PORT_W-1:0] room_port_r;
  logic [STREAM_W-1:0] room_last_r;
  logic [PORT_W-1:0] room_target;
  logic room_fail;
  logic room_set;
  logic room_end;
  logic room_nxt;
  logic [NUM_PORTS-1:0][NUM_DATA_VCS-1:0][7:0] room_seen;
  logic [NUM_PORTS-1:0] room_block;
  logic [NUM_PORTS-1:0] room_block_s2;

  // a failure rewinds its class in the next cycle
  logic fail_r;
  logic [CLASS_W-1:0] fail_cls_r;
  logic [STREAM_W-1:0] fail_stream_r;
  logic [SLOT_W-1:0] fail_hdr_r;
  logic fail_ord_r;
  logic fail_tag;
  logic kill_s1;
  logic kill_s2;
  logic kill_s3;

  // flow table update, from flops
  logic upd_valid_r;
  logic [FLOW_W-1:0] upd_flow_r;
  logic [PORT_W-1:0] upd_port_r;
  logic upd_send_r;
  logic upd_freeze_r;
  logic pin_drop;

  // drop event
  logic evt_valid_r;
  logic [STREAM_W-1:0] evt_stream_r;
  evt_t evt_r;
  evt_error_t evt_body;

  // class map and ordered counts
  logic class_wr_valid_r;
  logic [NUM_CLASSES-1:0] class_wr_map_r;
  logic [NUM_CLASSES-1:0] class_map_r;
  logic [NUM_CLASSES-1:0] class_map_nxt;
  logic [NUM_CLASSES-1:0] class_change;
  logic [NUM_CLASSES-1:0] class_busy;
  logic [NUM_CLASSES-1:0] class_refuse;
  logic class_wr_done_r;
  logic [NUM_CLASSES-1:0] class_refused_r;
  logic [NUM_CLASSES-1:0][ORD_COUNT_W-1:0] ord_count_r;
  logic [NUM_CLASSES-1:0][ORD_COUNT_W-1:0] ord_count_nxt;
  logic [NUM_CLASSES-1:0] ord_full;
  logic [NUM_CLASSES-1:0] ord_select;
  logic [NUM_CLASSES-1:0] ord_drop;
  logic [NUM_CLASSES-1:0][2:0] ord_early;

  // admission counts of one stream lie within half their range of each other
  function automatic logic older(logic [AGE_W-1:0] age, logic [AGE_W-1:0] than);
    logic [AGE_W-1:0] diff;
    diff = age - than;
    return diff[AGE_W-1];
  endfunction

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

  // While a request claim stands on a port, a response there takes only the
  // unused part of the response reserve. Responses beyond it would take the
  // shared space that the claimant waits for.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      room_seen[p] = i_egr_room[p];
      if (room_r && !room_rsp_r && room_port_r == PORT_W'(p) &&
          i_egr_rsp_spare[p] < i_egr_room[p][1]) begin
        room_seen[p][1] = i_egr_rsp_spare[p];
      end
    end
  end

  // Head flags for the next cycle, from the head that each class shows then
  // when it is not taken in this cycle. A head taken in this cycle is not
  // selectable in the next, because its stream is then in S1.
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      seq_spec_inc[c] = seq_spec_r[c] + SEQ_ONE;
    end
    for (int s = 0; s < NUM_STREAMS; s++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        head_ord_nxt[s][c]   = i_next_desc[s][c].ordered;
        tag_same_nxt[s][c]   = i_next_desc[s][c].seq == seq_spec_r[c];
        tag_next_nxt[s][c]   = i_next_desc[s][c].seq == seq_spec_inc[c];
        tag_commit_nxt[s][c] = i_next_desc[s][c].seq == seq_commit_r[c];
        room_ok_nxt[s][c]    = '0;
        shut_nxt[s][c]       = head_ord_nxt[s][c];
        for (int v = 0; v < NUM_DATA_VCS; v++) begin
          for (int p = 0; p < NUM_PORTS; p++) begin
            logic open;
            open = !i_port_down[p] &&
                !(claim_r[NUM_STREAMS-1-s] && claim_port_r[NUM_STREAMS-1-s] == PORT_W'(p)) &&
                !(room_r && room_port_r == PORT_W'(p) && room_rsp_r == 1'(v) &&
                !(room_stream_r == STREAM_W'(s) && room_cls_r == CLASS_W'(c)));
            if (open && room_seen[p][v] >= 8'(i_next_desc[s][c].flits)) begin
              room_ok_nxt[s][c][v] = 1'b1;
            end
            if (open && class_map_r[c] == 1'(v)) begin
              shut_nxt[s][c] = 1'b0;
            end
          end
        end
        for (int k = 0; k < NUM_CLASSES; k++) begin
          older_nxt[s][c][k] = older(i_next_desc[s][c].age, i_next_desc[s][k].age);
        end
        pin_valid_nxt[s][c] = 1'b0;
        pin_port_nxt[s][c]  = '0;
        for (int i = NUM_RECENT - 1; i >= 0; i--) begin
          if (recent_valid_r[i] && recent_flow_r[i] == i_next_desc[s][c].flow[FLOW_W-1:0]) begin
            pin_valid_nxt[s][c] = 1'b1;
            pin_port_nxt[s][c]  = recent_port_r[i];
          end
        end
        room_pin_nxt[s][c] = head_ord_nxt[s][c] && pin_valid_nxt[s][c] && room_r &&
            pin_port_nxt[s][c] == room_port_r && class_map_r[c] == room_rsp_r &&
            !(room_stream_r == STREAM_W'(s) && room_cls_r == CLASS_W'(c));
        if (pin_valid_nxt[s][c]) begin
          shut_nxt[s][c] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_ord_r     <= '0;
      tag_same_r     <= '0;
      tag_next_r     <= '0;
      tag_commit_r   <= '0;
      room_ok_r      <= '0;
      older_r        <= '0;
      pin_valid_r    <= '0;
      pin_port_r     <= '0;
      room_pin_r     <= '0;
      shut_r         <= '0;
      tag_adv_r      <= '0;
      tag_reset_r    <= '0;
    end else begin
      head_ord_r     <= head_ord_nxt;
      tag_same_r     <= tag_same_nxt;
      tag_next_r     <= tag_next_nxt;
      tag_commit_r   <= tag_commit_nxt;
      room_ok_r      <= room_ok_nxt;
      older_r        <= older_nxt;
      pin_valid_r    <= pin_valid_nxt;
      pin_port_r     <= pin_port_nxt;
      room_pin_r     <= room_pin_nxt;
      shut_r         <= shut_nxt;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        tag_adv_r[c]   <= s0.valid && s0.desc.ordered && s0.cls == CLASS_W'(c);
        tag_reset_r[c] <= fail_tag && fail_cls_r == CLASS_W'(c);
      end
    end
  end

  // The tag compare was made against the speculative tag before this cycle's
  // update, which takes one of three registered results.
  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (tag_reset_r[c]) begin
          tag_ok[s][c] = tag_commit_r[s][c];
        end else if (tag_adv_r[c]) begin
          tag_ok[s][c] = tag_next_r[s][c];
        end else begin
          tag_ok[s][c] = tag_same_r[s][c];
        end
      end
    end
  end

  // heads whose path can proceed; the class of a failed choice waits for its rewind
  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        logic path_ok;
        path_ok = head_ord_r[s][c] ? (tag_ok[s][c] && !ord_full[c]) :
            (id_hint_r && (room_ok_r[s][c][class_map_r[c]] || wait_force_r[s][c]));
        head_wait[s][c] = i_head_valid[s][c] && head_ord_r[s][c] && !tag_ok[s][c];
        head_claimed[s][c] = head_ord_r[s][c] && pin_valid_r[s][c] &&
            claim_r[NUM_STREAMS-1-s] && pin_port_r[s][c] == claim_port_r[NUM_STREAMS-1-s];
        head_req[s][c] = i_head_valid[s][c] && path_ok && !head_claimed[s][c] &&
            !room_pin_r[s][c] && !shut_r[s][c] &&
            engine_ok_pred[s] && !(s1_r.valid && s1_r.stream == STREAM_W'(s)) &&
            !(fail_r && fail_cls_r == CLASS_W'(c));
      end
    end
  end

  // A head that the other stream's ordered head of its class waits behind goes
  // first, but at most in every other grant of its stream while other heads
  // can proceed.
  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      head_urgent[s] = head_req[s] & head_wait[NUM_STREAMS-1-s];
      if (urgent_skip_r[s]) begin
        head_urgent[s] = '0;
      end
      urgent_used[s] = head_urgent[s] != '0;
      sel_req[s] = urgent_used[s] ? head_urgent[s] : head_req[s];
    end
  end

  // Each stream takes its oldest head of the level, by admission. The heads of
  // a stream hold distinct admission counts, so exactly one is granted.
  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      sel_grant[s] = sel_req[s];
      for (int c = 0; c < NUM_CLASSES; c++) begin
        for (int k = 0; k < NUM_CLASSES; k++) begin
          if (k != c && sel_req[s][k] && !older_r[s][c][k]) begin
            sel_grant[s][c] = 1'b0;
          end
        end
      end
      sel_any[s] = sel_req[s] != '0;
      sel_cls[s] = '0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (sel_grant[s][c]) begin
          sel_cls[s] = CLASS_W'(c);
        end
      end
    end
  end

  // In a tie the stream with the only claim goes first, otherwise the stream
  // granted last waits. Run gates only the grant, so that the input passes few
  // gates on its way to the order tags and class queues.
  assign prefer_one = (claim_r[1] != claim_r[0]) ? claim_r[1] : (last_stream_r == STREAM_W'(0));
  assign sel_valid = i_run && (sel_any != '0);
  assign sel_stream = (sel_any[1] && (!sel_any[0] || prefer_one)) ? STREAM_W'(1) : STREAM_W'(0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_stream_r <= '0;
      urgent_skip_r <= '0;
    end else if (sel_valid) begin
      last_stream_r <= sel_stream;
      urgent_skip_r[sel_stream] <= urgent_used[sel_stream] &&
          ((head_req[sel_stream] & ~head_urgent[sel_stream]) != '0);
    end
  end

  always_comb begin
    s0        = '0;
    s0.valid  = sel_valid;
    s0.stream = sel_stream;
    s0.cls    = sel_cls[sel_stream];
    s0.desc   = i_head_desc[s0.stream][s0.cls];
    s0.desc.rsp = class_map_r[s0.cls];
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

  // A port can be taken behind the other engine when that one has at most
  // one flit of it left to read in the next cycle. A start that is delayed
  // holds the port a cycle longer.
  assign y_blocks = send && y.stream == other &&
      !((y.desc.flits == FLITS_W'(1)) ||
      (y.desc.flits == FLITS_W'(2) && i_eng_rem[other] == '0 && !delay));

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic held;
      held = ((i_eng_rem[other] > FLITS_W'(2)) ||
          (i_eng_rem[other] == FLITS_W'(2) && !i_eng_go[other])) &&
          !i_eng_drop[other] && (i_eng_port[other] == PORT_W'(p));
      other_busy[p] = held || (y_blocks && send_port == PORT_W'(p)) ||
          (claim_r[other] && claim_port_r[other] == PORT_W'(p));
      room_block_s2[p] = room_r && room_port_r == PORT_W'(p) && room_rsp_r == s2_r.desc.rsp &&
          !(room_stream_r == s2_r.stream && room_cls_r == s2_r.cls);
      room_short[p] = room_seen[p][s2_r.desc.rsp] < need[p];
      usable[p] = !i_port_down[p] && !other_busy[p] && !room_short[p] && !room_block_s2[p];
    end
  end

  // the port that a room claim would take when no port is usable: the one
  // that is up, not claimed by the other stream, with the most room on the VC
  always_comb begin
    logic [7:0] best;
    logic found;
    best = '0;
    found = 1'b0;
    room_pick = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (!i_port_down[p] && !(claim_r[other] && claim_port_r[other] == PORT_W'(p)) &&
          (!found || i_egr_room[p][s2_r.desc.rsp] > best)) begin
        found = 1'b1;
        best = i_egr_room[p][s2_r.desc.rsp];
        room_pick = PORT_W'(p);
      end
    end
  end

  // An ordered choice in S1 whose flow has packets out is likely to be pinned
  // to the port of its newest send. The choice in S2, of the other stream,
  // takes another usable port when there is one, so that it does not hold that
  // port when the choice in S1 comes to its decision.
  always_comb begin
    hint_valid = 1'b0;
    hint_port  = '0;
    for (int i = NUM_RECENT - 1; i >= 0; i--) begin
      if (recent_valid_r[i] && recent_flow_r[i] == s1_r.desc.flow[FLOW_W-1:0]) begin
        hint_valid = 1'b1;
        hint_port  = recent_port_r[i];
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      usable_pref[p] = usable[p] &&
          !(s1_r.valid && s1_r.desc.ordered && hint_valid && hint_port == PORT_W'(p));
    end
  end

  assign pick_mask = (usable_pref != '0) ? usable_pref : usable;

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
      if (i_adapt_valid && 32'(i_adapt_port) < NUM_PORTS && pick_mask[q]) begin
        pick_valid = 1'b1;
        pick_port  = PORT_W'(q);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      usable_r     <= '0;
      room_short_r <= '0;
      spare_fit_r  <= '0;
      room_pick_r  <= '0;
      pick_valid_r <= 1'b0;
      pick_port_r  <= '0;
      pair_flits_r <= '0;
    end else begin
      usable_r     <= usable;
      room_short_r <= room_short;
      for (int p = 0; p < NUM_PORTS; p++) begin
        spare_fit_r[p] <= i_egr_rsp_spare[p] >= need[p];
      end
      room_pick_r  <= room_pick;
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
  assign own_idle = i_eng_rem[y.stream] == '0;

  // An idle engine reads the header beside the other engine's last flit, and
  // the port write merge holds one of the two back. Its count leaves out the
  // headers so started in the two cycles before, so a start that could fill
  // the merge reads its header a cycle late instead.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      merge_full[p] = 32'(i_merge_count[p]) + 32'(beside_r && beside_port_r == PORT_W'(p)) +
          32'(beside_2_r && beside_port_2_r == PORT_W'(p)) >= MERGE_DEPTH;
    end
  end

  assign delay = port_held && merge_full[PORT_IDX_W'(send_port)];
  assign behind = port_held && own_idle && !delay;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beside_r   <= 1'b0;
      beside_2_r <= 1'b0;
    end else begin
      beside_r   <= send && behind;
      beside_2_r <= beside_r;
    end
  end

  always_ff @(posedge i_clk) begin
    beside_port_r   <= send_port;
    beside_port_2_r <= beside_port_r;
  end

  // every port is checked before the lookup result picks one
  assign other_holds = (i_eng_rem[y_other] != '0) && !i_eng_drop[y_other] && !port_last;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      room_block[p] = room_r && room_port_r == PORT_W'(p) &&
          ((room_rsp_r == y.desc.rsp && !(room_stream_r == y.stream && room_cls_r == y.cls)) ||
          (!room_rsp_r && y.desc.rsp && !spare_fit_r[p]));
      port_free[p] = usable_r[p] && !i_port_down[p] && !room_block[p] &&
          !(other_holds && i_eng_port[y_other] == PORT_W'(p)) &&
          !(claim_r[y_other] && claim_port_r[y_other] == PORT_W'(p));
    end
  end

  assign port_ok = pinned ? port_free[PORT_IDX_W'(flow_port)] :
      pick_valid_r && port_free[PORT_IDX_W'(pick_port_r)];

  assign send = y_live && engine_free && i_id_valid && port_ok &&
      !(y.desc.ordered && flow_frozen);
  assign drop = y_live && engine_free && !evt_valid_r && y.desc.ordered &&
      (flow_frozen || pin_down);
  assign commit = send || drop;

  // A drop of a flow already frozen writes nothing, because its lookup can
  // predate a resume that the table has taken since.
  assign pin_drop = drop && pin_down && !flow_frozen;
  assign fail = y_live && !commit;

  // A class whose choice could go but for the port that the other engine
  // holds claims that port when the other engine has more than two flits of it
  // left, or when the class fails on a held port a second time before it
  // commits. The other stream then starts no packet on the port until the
  // class commits, so a stream whose next packet is selected ahead of its
  // engine's last flit cannot keep the port. A short hold claims nothing at
  // first, because a choice that merely followed the other engine too closely
  // goes at its retry. Only one stream claims a port, so two claims never wait
  // on each other.
  assign other_active = (i_eng_rem[y_other] != '0) && !i_eng_drop[y_other];
  assign claim_need = pinned ? (flow_port == i_eng_port[y_other]) :
      (!pick_valid_r || pick_port_r == i_eng_port[y_other]);
  assign held_fail = fail && engine_free && i_id_valid && !(y.desc.ordered && flow_frozen) &&
      other_active && claim_need;
  assign held_long = i_eng_rem[y_other] > FLITS_W'(2);
  assign held_again = held_r[y.stream] && held_cls_r[y.stream] == y.cls;
  assign claim_set = held_fail && (held_long || held_again) && !claim_r[y.stream] &&
      !(claim_r[y_other] && claim_port_r[y_other] == i_eng_port[y_other]) &&
      !(room_r && room_stream_r == y_other && room_port_r == i_eng_port[y_other]);
  assign claim_done = commit && claim_r[y.stream] && claim_cls_r[y.stream] == y.cls;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r  <= '0;
      claim_r <= '0;
    end else begin
      if (commit && held_r[y.stream] && held_cls_r[y.stream] == y.cls) begin
        held_r[y.stream] <= 1'b0;
      end
      if (held_fail && !held_r[y.stream]) begin
        held_r[y.stream] <= 1'b1;
      end
      if (claim_done) begin
        claim_r[y.stream] <= 1'b0;
      end
      if (claim_set) begin
        claim_r[y.stream] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (held_fail && !held_r[y.stream]) begin
      held_cls_r[y.stream] <= y.cls;
    end
  end

  always_ff @(posedge i_clk) begin
    if (claim_set) begin
      claim_cls_r[y.stream]  <= y.cls;
      claim_port_r[y.stream] <= i_eng_port[y_other];
    end
  end

  // A head that finds no room waits for WAIT_GRANTS selections of other heads
  // that can take its room and is then selected without room. When that choice
  // fails for room alone, its class claims the room of the port, and no other
  // head starts a packet there on that VC until the class commits. The count
  // keeps a head that is short of room only for a moment from stopping the
  // others. Responses take the shared space of the egress, so a request waiter
  // counts the selections of both VCs.
  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        wait_cand[s][c] = i_head_valid[s][c] && !head_ord_r[s][c] &&
            !room_ok_r[s][c][class_map_r[c]] && !(s1_r.valid && s1_r.stream == STREAM_W'(s)) &&
            !(fail_r && fail_cls_r == CLASS_W'(c));
        wait_counted[s][c] = class_map_r[c] || !wait_rsp_r[s];
      end
      wait_head[s] = wait_cand[s];
      for (int c = 0; c < NUM_CLASSES; c++) begin
        for (int k = 0; k < NUM_CLASSES; k++) begin
          if (k != c && wait_cand[s][k] && !older_r[s][c][k]) begin
            wait_head[s][c] = 1'b0;
          end
        end
      end
      wait_ready[s] = wait_r[s] && wait_count_r[s] == WAIT_FULL;
      wait_clear[s] = (commit && y.stream == STREAM_W'(s) && y.cls == wait_cls_r[s]) ||
          class_map_r[wait_cls_r[s]] != wait_rsp_r[s];
      wait_inc[s] = s0.valid && wait_counted[s][s0.cls] && wait_count_r[s] != WAIT_FULL &&
          !(s0.stream == STREAM_W'(s) && s0.cls == wait_cls_r[s]);
    end
  end

  // A stream that holds a port claim takes only the class of that claim as
  // its next waiter, so that the claim ends after at most two room claims of
  // the stream.
  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      wait_latch[s] = room_fail && y.stream == STREAM_W'(s) &&
          !(claim_r[s] && claim_cls_r[s] != y.cls);
    end
  end

  // the pinned port of a busy flow, else the port of S2, else the roomiest one
  assign room_target = pinned ? flow_port : (pick_valid_r ? pick_port_r : room_pick_r);

  assign room_fail = fail && engine_free && i_id_valid && !(y.desc.ordered && flow_frozen) &&
      !pin_down && !i_port_down[PORT_IDX_W'(room_target)] &&
      !(other_holds && i_eng_port[y_other] == room_target) &&
      !(claim_r[y_other] && claim_port_r[y_other] == room_target) &&
      room_short_r[PORT_IDX_W'(room_target)];

  // When both streams wait, the one without the last claim goes first. A
  // stream that holds a port claim does not give way, because the other
  // stream's waiter may wait for that claim.
  assign room_set = room_fail && wait_ready[y.stream] && wait_cls_r[y.stream] == y.cls &&
      y.desc.rsp == class_map_r[y.cls] && !room_r &&
      !(wait_ready[y_other] && room_last_r == y.stream && !claim_r[y.stream]);

  // a map write that moves the claimant to the other VC ends the claim
  assign room_end = room_r && ((commit && y.stream == room_stream_r && y.cls == room_cls_r) ||
      i_port_down[PORT_IDX_W'(room_port_r)] || class_map_r[room_cls_r] != room_rsp_r);
  assign room_nxt = room_set || (room_r && !room_end);

  // A ready waiter is not selected without room while every port that is up
  // is claimed by the other stream, because it could only fail there.
  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      open_any[s] = 1'b0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (!i_port_down[p] &&
            !(claim_r[NUM_STREAMS-1-s] && claim_port_r[NUM_STREAMS-1-s] == PORT_W'(p))) begin
          open_any[s] = 1'b1;
        end
      end
      for (int c = 0; c < NUM_CLASSES; c++) begin
        wait_force_nxt[s][c] = wait_ready[s] && !wait_clear[s] &&
            wait_cls_r[s] == CLASS_W'(c) && !room_nxt && open_any[s];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r       <= '0;
      wait_cls_r   <= '0;
      wait_rsp_r   <= '0;
      wait_count_r <= '0;
      wait_force_r <= '0;
      room_r       <= 1'b0;
      room_stream_r <= '0;
      room_cls_r   <= '0;
      room_rsp_r   <= 1'b0;
      room_port_r  <= '0;
      room_last_r  <= '0;
    end else begin
      wait_force_r <= wait_force_nxt;
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (wait_r[s]) begin
          if (wait_clear[s]) begin
            wait_r[s] <= 1'b0;
          end else if (wait_inc[s]) begin
            wait_count_r[s] <= wait_count_r[s] + 1'b1;
          end
        end else if (wait_latch[s]) begin
          wait_r[s]       <= 1'b1;
          wait_cls_r[s]   <= y.cls;
          wait_rsp_r[s]   <= y.desc.rsp;
          wait_count_r[s] <= '0;
        end else if (wait_cand[s] != '0 && !claim_r[s]) begin
          wait_r[s]       <= 1'b1;
          wait_count_r[s] <= '0;
          for (int c = 0; c < NUM_CLASSES; c++) begin
            if (wait_head[s][c]) begin
              wait_cls_r[s] <= CLASS_W'(c);
              wait_rsp_r[s] <= class_map_r[c];
            end
          end
        end
      end
      room_r <= room_nxt;
      if (room_set) begin
        room_stream_r <= y.stream;
        room_cls_r    <= y.cls;
        room_rsp_r    <= y.desc.rsp;
        room_port_r   <= room_target;
        room_last_r   <= y.stream;
      end
    end
  end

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
    fail_ord_r    <= y.desc.ordered;
  end

  // A failed choice returns every younger choice of its class and stream to
  // the queue. The other stream's choices of the class are returned, and the
  // speculative tag reset, only when an ordered choice of the failing stream
  // is returned, because only ordered choices carry order tags. A failure of
  // an unordered choice therefore leaves the other stream's choices in place.
  assign fail_tag = fail_r && (fail_ord_r ||
      (s1_r.valid && s1_r.desc.ordered && s1_r.stream == fail_stream_r && s1_r.cls == fail_cls_r) ||
      (s2_r.valid && s2_r.desc.ordered && s2_r.stream == fail_stream_r && s2_r.cls == fail_cls_r));
  assign kill_s1 = fail_r && s1_r.valid && s1_r.cls == fail_cls_r &&
      (s1_r.stream == fail_stream_r || fail_tag);
  assign kill_s2 = fail_r && s2_r.valid && s2_r.cls == fail_cls_r &&
      (s2_r.stream == fail_stream_r || fail_tag);
  assign kill_s3 = fail_r && s3_r.valid && s3_r.cls == fail_cls_r &&
      (s3_r.stream == fail_stream_r || fail_tag);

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
    o_start.behind = behind;
    o_start.port = send_port;
    o_start.pkt_id = i_id;
    o_start.gen = i_id_gen;
  end

  assign o_id_take = send;
  always_comb begin
    o_id_rec         = '0;
    o_id_rec.flow    = brg_pkg::FLOW_W'(y.desc.flow[FLOW_W-1:0]);
    o_id_rec.cls     = y.cls;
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
      seq_spec_nxt[s0.cls] = seq_spec_inc[s0.cls];
    end
    if (commit && y.desc.ordered) begin
      seq_commit_nxt[y.cls] = seq_commit_r[y.cls] + SEQ_ONE;
    end
    if (fail_tag) begin
      seq_spec_nxt[fail_cls_r] = seq_commit_r[fail_cls_r];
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
      upd_valid_r  <= (send && y.desc.ordered) || pin_drop;
      upd_flow_r   <= y.desc.flow[FLOW_W-1:0];
      upd_port_r   <= send_port;
      upd_send_r   <= send;
      upd_freeze_r <= pin_drop;
    end
  end

  // Flows with packets out, for the pin prediction only. The table counts
  // the sends and acks that it sees while it holds a flow, so a flow that had
  // packets out before it was entered leaves early.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_valid_r <= 1'b0;
    end else begin
      dec_valid_r <= i_flow_dec_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    dec_flow_r <= i_flow_dec_flow;
  end

  always_comb begin
    logic sent;
    logic hit;
    logic placed;
    recent_valid_nxt  = recent_valid_r;
    recent_flow_nxt   = recent_flow_r;
    recent_port_nxt   = recent_port_r;
    recent_out_nxt    = recent_out_r;
    recent_victim_nxt = recent_victim_r;
    sent = upd_valid_r && upd_send_r;
    hit = 1'b0;
    for (int i = 0; i < NUM_RECENT; i++) begin
      logic [OUT_W-1:0] out;
      out = recent_out_r[i];
      if (recent_valid_r[i] && sent && recent_flow_r[i] == upd_flow_r) begin
        hit = 1'b1;
        recent_port_nxt[i] = upd_port_r;
        if (out != '1) begin
          out = out + OUT_ONE;
        end
      end
      if (recent_valid_r[i] && dec_valid_r && recent_flow_r[i] == dec_flow_r && out != '0) begin
        out = out - OUT_ONE;
      end
      recent_out_nxt[i]   = out;
      recent_valid_nxt[i] = recent_valid_r[i] && (out != '0);
    end

    // a new flow takes the first free entry, else the one at the victim pointer
    placed = 1'b0;
    if (sent && !hit) begin
      for (int i = 0; i < NUM_RECENT; i++) begin
        if (!placed && !recent_valid_r[i]) begin
          placed = 1'b1;
          recent_valid_nxt[i] = 1'b1;
          recent_flow_nxt[i] = upd_flow_r;
          recent_port_nxt[i] = upd_port_r;
          recent_out_nxt[i] = OUT_ONE;
        end
      end
      if (!placed) begin
        recent_valid_nxt[recent_victim_r] = 1'b1;
        recent_flow_nxt[recent_victim_r] = upd_flow_r;
        recent_port_nxt[recent_victim_r] = upd_port_r;
        recent_out_nxt[recent_victim_r] = OUT_ONE;
        recent_victim_nxt = recent_victim_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      recent_valid_r  <= '0;
      recent_out_r    <= '0;
      recent_victim_r <= '0;
    end else begin
      recent_valid_r  <= recent_valid_nxt;
      recent_out_r    <= recent_out_nxt;
      recent_victim_r <= recent_victim_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    recent_flow_r <= recent_flow_nxt;
    recent_port_r <= recent_port_nxt;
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

  // Ordered packets per class, counted from their select until the tracker
  // frees their ID. A drop or a rewind takes back its select. The decrements
  // known from registers are summed first, and the select and the drop of
  // this cycle only pick one of three sums formed beside each other.
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      logic [2:0] rewound;
      ord_select[c] = s0.valid && s0.desc.ordered && s0.cls == CLASS_W'(c);
      ord_drop[c] = drop && y.cls == CLASS_W'(c);
      rewound = '0;
      if (fail_r && fail_cls_r == CLASS_W'(c)) begin
        rewound = 3'(fail_ord_r) + 3'(kill_s1 && s1_r.desc.ordered) +
            3'(kill_s2 && s2_r.desc.ordered) + 3'(kill_s3 && s3_r.desc.ordered);
      end
      ord_early[c] = rewound + 3'(i_flow_dec_valid && i_flow_dec_cls == CLASS_W'(c));
      ord_full[c] = ord_count_r[c][ORD_COUNT_W-1];
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      logic [ORD_COUNT_W-1:0] count_down;
      logic [ORD_COUNT_W-1:0] count_same;
      logic [ORD_COUNT_W-1:0] count_up;
      count_down = ord_count_r[c] - ORD_COUNT_W'(ord_early[c]) - 1'b1;
      count_same = ord_count_r[c] - ORD_COUNT_W'(ord_early[c]);
      count_up   = ord_count_r[c] + (ORD_COUNT_W'(1) - ORD_COUNT_W'(ord_early[c]));
      if (ord_select[c] && !ord_drop[c]) begin
        ord_count_nxt[c] = count_up;
      end else if (ord_drop[c] && !ord_select[c]) begin
        ord_count_nxt[c] = count_down;
      end else begin
        ord_count_nxt[c] = count_same;
      end
    end
  end

  // A map write is decided per class against the counts of this cycle and the
  // ordered select of this cycle. A packet selected now takes the old map.
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      class_busy[c] = (ord_count_r[c] != '0) || ord_select[c];
    end
    class_change  = class_wr_valid_r ? (class_wr_map_r ^ class_map_r) : '0;
    class_refuse  = class_change & class_busy;
    class_map_nxt = class_map_r ^ (class_change & ~class_busy);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      class_wr_valid_r <= 1'b0;
      class_wr_done_r  <= 1'b0;
      class_refused_r  <= '0;
      class_map_r      <= CLASS_VC_RESET;
      ord_count_r      <= '0;
    end else begin
      class_wr_valid_r <= i_class_wr_valid;
      class_wr_done_r  <= class_wr_valid_r;
      class_refused_r  <= class_refuse;
      class_map_r      <= class_map_nxt;
      ord_count_r      <= ord_count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    class_wr_map_r <= i_class_wr_map;
  end

  assign o_class_wr_done    = class_wr_done_r;
  assign o_class_wr_refused = class_refused_r;
  assign o_class_map        = class_map_r;
  assign o_ord_count        = ord_count_r;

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
      send |-> !port_held || port_last)
  else $error("brg_host_tx_dispatch: packet sent to a port the other engine still reads");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fail_r |-> !(s0.valid && s0.cls == fail_cls_r))
  else $error("brg_host_tx_dispatch: class selected in the cycle of its rewind");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sel_valid |-> head_req[sel_stream][sel_cls[sel_stream]])
  else $error("brg_host_tx_dispatch: head selected without a request");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) drop |-> !evt_valid_r)
  else $error("brg_host_tx_dispatch: drop event over a pending one");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !class_wr_valid_r |=> $stable(class_map_r))
  else $error("brg_host_tx_dispatch: class map changed without a write");

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_count_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        32'(ord_early[c]) + 32'(ord_drop[c]) <= 32'(ord_count_r[c]) + 32'(ord_select[c]))
    else $error("brg_host_tx_dispatch: ordered count of class %0d below zero", c);

    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(ord_count_r[c]) <= NUM_PKT_IDS)
    else $error("brg_host_tx_dispatch: ordered count of class %0d above %0d", c, NUM_PKT_IDS);

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        class_refuse[c] |=> class_map_r[c] == $past(class_map_r[c]) && class_refused_r[c])
    else $error("brg_host_tx_dispatch: refused class %0d changed its VC", c);

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        class_wr_valid_r && !class_refuse[c] |=> class_map_r[c] == $past(class_wr_map_r[c]))
    else $error("brg_host_tx_dispatch: class %0d not set as written", c);

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        class_wr_valid_r && class_refuse[c] |-> ord_count_r[c] != '0 || ord_select[c])
    else $error("brg_host_tx_dispatch: class %0d refused while idle", c);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s0.valid && s0.desc.ordered |-> !ord_full[s0.cls])
  else $error("brg_host_tx_dispatch: ordered select past the packet IDs");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      send && claim_r[y_other] |-> send_port != claim_port_r[y_other])
  else $error("brg_host_tx_dispatch: packet started on a port the other stream claims");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(claim_r[0] && claim_r[1] && claim_port_r[0] == claim_port_r[1]))
  else $error("brg_host_tx_dispatch: both streams claim one port");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      send && room_r && send_port == room_port_r && y.desc.rsp == room_rsp_r |->
      y.stream == room_stream_r && y.cls == room_cls_r)
  else $error("brg_host_tx_dispatch: packet started on the port and VC of another room claim");

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_room_claim_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(room_r && room_stream_r != STREAM_W'(s) && claim_r[s] && claim_port_r[s] == room_port_r))
    else $error("brg_host_tx_dispatch: stream %0d claims the port of a room claim", s);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s0.valid && !s0.desc.ordered && !room_ok_r[s0.stream][s0.cls][s0.desc.rsp] |->
      wait_ready[s0.stream] && wait_cls_r[s0.stream] == s0.cls && !room_r)
  else $error("brg_host_tx_dispatch: unordered head selected without room while not the ready waiter");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      send && y.desc.rsp && room_r && !room_rsp_r && send_port == room_port_r |->
      i_egr_rsp_spare[PORT_IDX_W'(send_port)] >= 8'(y.desc.flits))
  else $error("brg_host_tx_dispatch: response started past the reserve on the port of a request claim");

`ifndef SYNTHESIS
  // room wait
  // While a room claim stands, its room on the port falls only in a cycle
  // after an allocation on the port, which is of the claimant or of the other
  // VC, so the claim waits only for the egress to free the claimant's flits.
  logic room_held_r;
  logic room_alloc_r;
  logic [7:0] room_seen_r;
  logic [7:0] room_now;

  assign room_now = i_egr_room[PORT_IDX_W'(room_port_r)][room_rsp_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      room_held_r  <= 1'b0;
      room_alloc_r <= 1'b0;
      room_seen_r  <= '0;
    end else begin
      room_held_r  <= room_r && !room_end;
      room_alloc_r <= o_egr_alloc_valid[PORT_IDX_W'(room_port_r)];
      room_seen_r  <= room_now;
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      room_held_r && room_r && !room_alloc_r && !i_port_down[PORT_IDX_W'(room_port_r)] |->
      room_now >= room_seen_r)
  else $error("brg_host_tx_dispatch: room taken from the port of a room claim");

  // repeated failures on a claimed port
  // While every port that is up is claimed by the other stream, no unordered
  // head of a stream can be selected. Only the two choices of the stream
  // selected before the claim or the port change reached the head flags can
  // fail there.
  logic [NUM_PORTS-1:0] shut_down_r;
  logic [NUM_STREAMS-1:0][1:0] shut_fails_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shut_down_r  <= '0;
      shut_fails_r <= '0;
    end else begin
      shut_down_r <= i_port_down;
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (open_any[s] || i_port_down != shut_down_r) begin
          shut_fails_r[s] <= '0;
        end else if (fail && y.stream == STREAM_W'(s) && !y.desc.ordered &&
                     shut_fails_r[s] != '1) begin
          shut_fails_r[s] <= shut_fails_r[s] + 1'b1;
        end
      end
    end
  end

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_shut_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n) shut_fails_r[s] <= 2'd2)
    else $error("brg_host_tx_dispatch: stream %0d fails again and again on a claimed port", s);
  end

  // order tags in flight
  // The speculative tag of a class runs ahead of the committed one by its
  // ordered choices in S1 to S3 and a failed ordered choice under rewind, so
  // a failure that leaves the other stream's choices in place must leave the
  // speculative tag too.
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_tag_check
    logic [ORD_SEQ_W-1:0] tag_ahead;

    assign tag_ahead = ORD_SEQ_W'(s1_r.valid && s1_r.desc.ordered && s1_r.cls == CLASS_W'(c)) +
        ORD_SEQ_W'(s2_r.valid && s2_r.desc.ordered && s2_r.cls == CLASS_W'(c)) +
        ORD_SEQ_W'(s3_r.valid && s3_r.desc.ordered && s3_r.cls == CLASS_W'(c)) +
        ORD_SEQ_W'(fail_r && fail_ord_r && fail_cls_r == CLASS_W'(c));

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        seq_spec_r[c] == seq_commit_r[c] + tag_ahead)
    else $error("brg_host_tx_dispatch: speculative tag of class %0d off its choices in flight", c);
  end

  // claim wait
  // A claim waits for no more than the packet that the other engine reads on
  // the claimed port.
  logic [NUM_STREAMS-1:0][FLITS_W:0] claim_reads_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      claim_reads_r <= '0;
    end else begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (!claim_r[s]) begin
          claim_reads_r[s] <= '0;
        end else if (i_eng_go[NUM_STREAMS-1-s] && !i_eng_drop[NUM_STREAMS-1-s] &&
                     i_eng_port[NUM_STREAMS-1-s] == claim_port_r[s]) begin
          claim_reads_r[s] <= claim_reads_r[s] + 1'b1;
        end
      end
    end
  end

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_claim_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        32'(claim_reads_r[s]) <= MAX_PKT_FLITS)
    else $error("brg_host_tx_dispatch: claim of stream %0d waits past one packet on its port", s);
  end
`endif

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_flag_check
    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_head_valid[s][c] && !(s1_r.valid && s1_r.stream == STREAM_W'(s)) |->
          head_ord_r[s][c] == i_head_desc[s][c].ordered &&
          tag_ok[s][c] == (i_head_desc[s][c].seq == seq_spec_r[c]))
      else $error("brg_host_tx_dispatch: head flags of stream %0d class %0d out of date", s, c);

      for (genvar k = 0; k < NUM_CLASSES; k++) begin : g_pair
        if (k != c) begin : g_other
          assert property (@(posedge i_clk) disable iff (!i_rst_n)
              i_head_valid[s][c] && i_head_valid[s][k] &&
              !(s1_r.valid && s1_r.stream == STREAM_W'(s)) |->
              i_head_desc[s][c].age != i_head_desc[s][k].age &&
              older_r[s][c][k] == !older_r[s][k][c] &&
              older_r[s][c][k] == older(i_head_desc[s][c].age, i_head_desc[s][k].age))
          else $error("brg_host_tx_dispatch: ages of stream %0d classes %0d and %0d out of date", s,
                      c, k);
        end
      end
    end
  end

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_grant_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(sel_grant[s]) &&
        (sel_grant[s] != '0) == (sel_req[s] != '0))
    else $error("brg_host_tx_dispatch: stream %0d grants %0b for requests %0b", s, sel_grant[s],
                sel_req[s]);
  end

endmodule
