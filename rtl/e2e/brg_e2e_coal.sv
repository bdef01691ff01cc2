module brg_e2e_coal
  import brg_pkg::*;
#(
    parameter int NUM_PORTS = brg_pkg::NUM_PORTS,
    parameter int SLOTS = 8
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic                                   i_run,
    input  logic     [    TIMER_W-1:0]             i_ack_timer,
    // delivered packets
    input  logic     [NUM_STREAMS-1:0]             i_dlv_valid,
    input  dlv_ack_t [NUM_STREAMS-1:0]             i_dlv,
    output logic     [NUM_STREAMS-1:0]             o_dlv_ready,
    // ack records to the egress ports, two port choices per cycle
    input  logic     [            1:0]             i_ack_port_valid,
    input  logic     [            1:0][PORT_W-1:0] i_ack_port,
    output logic     [  NUM_PORTS-1:0]             o_ackrec_valid,
    output ack_rec_t [  NUM_PORTS-1:0]             o_ackrec,
    input  logic     [  NUM_PORTS-1:0]             i_ackrec_ready
);

  localparam int SLOT_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam int PAIR_CNT_W = $clog2(ACK_PAIRS + 1);
  localparam int PAIR_IDX_W = $clog2(ACK_PAIRS);
  localparam int OUT_QUEUE = 6;
  localparam int QUEUE_PTR_W = $clog2(OUT_QUEUE);
  localparam logic [QUEUE_PTR_W-1:0] QUEUE_LAST = QUEUE_PTR_W'(OUT_QUEUE - 1);
  localparam int QUEUE_CNT_W = $clog2(OUT_QUEUE + 1);

  // deliveries
  logic      [NUM_STREAMS-1:0]                                        dlv_valid;
  dlv_ack_t  [NUM_STREAMS-1:0]                                        dlv;
  ack_pair_t [NUM_STREAMS-1:0]                                        new_pair;
  logic                                                               same_src;
  logic                                                               both;
  logic                                                               pair;
  logic                                                               first_r;
  logic      [NUM_STREAMS-1:0]                                        first;
  logic      [NUM_STREAMS-1:0]                                        dlv_take;

  // slots
  logic      [      SLOTS-1:0]                                        slot_valid_r;
  logic      [      SLOTS-1:0][     NID_W-1:0]                        slot_nid_r;
  logic      [      SLOTS-1:0][PAIR_CNT_W-1:0]                        slot_count_r;
  logic      [      SLOTS-1:0][ ACK_PAIRS-1:0][$bits(ack_pair_t)-1:0] slot_pairs_r;
  logic      [      SLOTS-1:0][   TIMER_W-1:0]                        slot_age_r;
  logic      [      SLOTS-1:0]                                        slot_six;
  logic      [      SLOTS-1:0]                                        slot_seven;
  logic      [      SLOTS-1:0]                                        slot_expired;
  logic                                                               free_any;
  logic                                                               free_two;
  logic      [     SLOT_W-1:0]                                        free_low;
  logic      [     SLOT_W-1:0]                                        free_high;
  logic      [     SLOT_W-1:0]                                        victim_r;
  logic      [     SLOT_W-1:0]                                        victim_next;
  logic      [     SLOT_W-1:0]                                        victim_after;
  logic                                                               timer_any;
  logic      [     SLOT_W-1:0]                                        timer_idx;
  logic                                                               timer_push;

  // per stream lookup
  logic      [NUM_STREAMS-1:0][     SLOTS-1:0]                        slot_hit;
  logic      [NUM_STREAMS-1:0]                                        hit_any;
  logic      [NUM_STREAMS-1:0][    SLOT_W-1:0]                        hit_idx;
  logic      [NUM_STREAMS-1:0]                                        opens;
  logic      [NUM_STREAMS-1:0]                                        use_free;
  logic      [NUM_STREAMS-1:0][    SLOT_W-1:0]                        free_pick;
  logic      [NUM_STREAMS-1:0]                                        victim_skip;
  logic      [NUM_STREAMS-1:0][    SLOT_W-1:0]                        victim_pick;
  logic      [NUM_STREAMS-1:0]                                        uses_victim;
  logic      [NUM_STREAMS-1:0][    SLOT_W-1:0]                        target;
  logic      [NUM_STREAMS-1:0]                                        target_full;
  logic      [NUM_STREAMS-1:0]                                        needs_push;
  logic                                                               pair_six;
  logic                                                               pair_push;
  logic                                                               contend;
  logic      [NUM_STREAMS-1:0]                                        dlv_push;
  logic                                                               push_request;

  // record queue and output stage
  logic                                                               room_one;
  logic                                                               room_two;
  logic      [NUM_STREAMS-1:0]                                        lane_push;
  logic      [NUM_STREAMS-1:0][    SLOT_W-1:0]                        lane_idx;
  ack_rec_t  [NUM_STREAMS-1:0]                                        lane_rec;
  ack_rec_t  [  OUT_QUEUE-1:0]                                        queue_r;
  logic      [QUEUE_PTR_W-1:0]                                        queue_wr_r;
  logic      [QUEUE_PTR_W-1:0]                                        queue_wr_one;
  logic      [QUEUE_PTR_W-1:0]                                        queue_wr_two;
  logic      [QUEUE_PTR_W-1:0]                                        queue_rd_r;
  logic      [QUEUE_PTR_W-1:0]                                        queue_rd_one;
  logic      [QUEUE_PTR_W-1:0]                                        queue_rd_two;
  logic      [QUEUE_CNT_W-1:0]                                        queue_count_r;
  logic      [  OUT_QUEUE-1:0]                                        queue_same;
  logic      [QUEUE_CNT_W-1:0]                                        push_count;
  logic      [QUEUE_CNT_W-1:0]                                        pop_count;
  logic                                                               pop_one;
  logic                                                               pop_two;
  logic                                                               stage_free;
  logic      [  NUM_PORTS-1:0]                                        out_valid_r;
  ack_rec_t  [  NUM_PORTS-1:0]                                        out_rec_r;

  // The delivery bus holds stale data while a stream is idle, so every
  // lookup result counts only with a valid delivery.
  always_comb begin
    for (int i = 0; i < NUM_STREAMS; i++) begin
      dlv_valid[i] = i_dlv_valid[i] && i_run;
      dlv[i] = i_dlv[i];
      new_pair[i].pkt_id = i_dlv[i].pkt_id;
      new_pair[i].gen = i_dlv[i].gen;
    end
  end

  assign same_src = dlv[0].src_nid == dlv[1].src_nid;
  assign both = dlv_valid[0] && dlv_valid[1];
  assign pair = both && same_src;

  // slot lookup, both streams in parallel
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      slot_six[s] = slot_count_r[s] == PAIR_CNT_W'(ACK_PAIRS - 2);
      slot_seven[s] = slot_count_r[s] == PAIR_CNT_W'(ACK_PAIRS - 1);
      slot_expired[s] = slot_valid_r[s] && slot_age_r[s] >= i_ack_timer;
      for (int i = 0; i < NUM_STREAMS; i++) begin
        slot_hit[i][s] = dlv_valid[i] && slot_valid_r[s] && slot_nid_r[s] == dlv[i].src_nid;
      end
    end
  end

  // free slots from both ends
  always_comb begin
    free_any  = 1'b0;
    free_low  = '0;
    free_high = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (!slot_valid_r[s]) begin
        free_any = 1'b1;
        free_low = SLOT_W'(s);
      end
    end
    for (int s = 0; s < SLOTS; s++) begin
      if (!slot_valid_r[s]) begin
        free_high = SLOT_W'(s);
      end
    end
  end

  assign free_two = free_any && free_low != free_high;
  assign victim_next = (victim_r == SLOT_W'(SLOTS - 1)) ? '0 : victim_r + 1'b1;
  assign victim_after = (victim_next == SLOT_W'(SLOTS - 1)) ? '0 : victim_next + 1'b1;

  // A delivery goes to the slot of its source, else a free slot, else a
  // victim, which is flushed first. Stream 0 takes the lowest free slot and
  // stream 1 the highest. A victim is the slot at the pointer or the one
  // after it, whichever the other stream neither uses nor opens on.
  always_comb begin
    for (int i = 0; i < NUM_STREAMS; i++) begin
      hit_any[i] = slot_hit[i] != '0;
      hit_idx[i] = '0;
      for (int s = 0; s < SLOTS; s++) begin
        hit_idx[i] = hit_idx[i] | (slot_hit[i][s] ? SLOT_W'(s) : '0);
      end
      target_full[i] = (slot_hit[i] & slot_seven) != '0;
      opens[i] = dlv_valid[i] && !hit_any[i];
    end

    use_free[0] = free_any;
    use_free[1] = free_any && (!opens[0] || same_src || free_two);
    free_pick[0] = free_low;
    free_pick[1] = free_high;
    victim_skip[0] = slot_hit[1][victim_r];
    victim_skip[1] = slot_hit[0][victim_r] || !slot_valid_r[victim_r]
        || (opens[0] && !same_src && !free_any);

    for (int i = 0; i < NUM_STREAMS; i++) begin
      victim_pick[i] = victim_skip[i] ? victim_next : victim_r;
      uses_victim[i] = opens[i] && !use_free[i];
      target[i] = hit_any[i] ? hit_idx[i] : use_free[i] ? free_pick[i] : victim_pick[i];
      needs_push[i] = target_full[i] || uses_victim[i];
    end
  end

  // Two deliveries of one source go to one slot together, and push a record
  // when they bring it to eight pairs or open it on a victim. Deliveries of
  // two sources push a record each on the same terms, in two lanes. When
  // both need one and the queue has room for one, the first stream's is
  // taken and the other stream comes first next time.
  assign pair_six = (slot_hit[0] & slot_six) != '0;
  assign pair_push = pair_six || needs_push[0];
  assign contend = both && !same_src && needs_push[0] && needs_push[1] && !room_two;
  assign first = first_r ? 2'b10 : 2'b01;

  always_comb begin
    for (int i = 0; i < NUM_STREAMS; i++) begin
      if (pair) begin
        dlv_take[i] = !pair_push || room_one;
      end else begin
        dlv_take[i] = dlv_valid[i] && (!needs_push[i] || (room_one && (!contend || first[i])));
      end
    end
  end

  assign o_dlv_ready = dlv_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_r <= 1'b0;
    end else if (contend && dlv_take != '0) begin
      first_r <= !first_r;
    end
  end

  // timer flush of a slot no delivery hits, when no delivery needs the queue
  always_comb begin
    timer_any = 1'b0;
    timer_idx = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (slot_expired[s] && !slot_hit[0][s] && !slot_hit[1][s]) begin
        timer_any = 1'b1;
        timer_idx = SLOT_W'(s);
      end
    end
  end

  assign push_request = needs_push[0] || needs_push[1] || (pair && pair_six);
  assign timer_push   = timer_any && !push_request && room_one;
  assign dlv_push[0]  = dlv_take[0] && (pair ? pair_push : needs_push[0]);
  assign dlv_push[1]  = dlv_take[1] && !pair && needs_push[1];

  // Flushed records, lane 0 for stream 0 or the timer, lane 1 for stream 1.
  // The record data is selected by the lookup alone and not by the take, so
  // the queue room stays off the data path. Pairs at and above the count are
  // zero because a slot is cleared when it opens.
  assign lane_push[0] = dlv_push[0] || timer_push;
  assign lane_push[1] = dlv_push[1];
  assign lane_idx[0]  = push_request ? target[0] : timer_idx;
  assign lane_idx[1]  = target[1];

  always_comb begin
    for (int l = 0; l < NUM_STREAMS; l++) begin
      lane_rec[l] = '0;
      lane_rec[l].dst_nid = slot_nid_r[lane_idx[l]];
      lane_rec[l].count = 4'(slot_count_r[lane_idx[l]]);
      for (int p = 0; p < ACK_PAIRS; p++) begin
        lane_rec[l].pairs[p] = slot_pairs_r[lane_idx[l]][p];
      end
      if (target_full[l]) begin
        lane_rec[l].count = 4'(ACK_PAIRS);
        lane_rec[l].pairs[ACK_PAIRS-1] = new_pair[l];
      end
    end
    if (pair && pair_six) begin
      lane_rec[0].count = 4'(ACK_PAIRS);
      lane_rec[0].pairs[ACK_PAIRS-2] = new_pair[0];
      lane_rec[0].pairs[ACK_PAIRS-1] = new_pair[1];
    end
  end

  // slot state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_valid_r <= '0;
      victim_r     <= '0;
    end else begin
      if (timer_push) begin
        slot_valid_r[timer_idx] <= 1'b0;
      end
      // a pair of one source closes a six-pair slot and reopens a seven-pair one
      if (pair && dlv_take[0]) begin
        slot_valid_r[target[0]] <= !pair_six;
      end else begin
        for (int i = 0; i < NUM_STREAMS; i++) begin
          if (dlv_take[i]) begin
            slot_valid_r[target[i]] <= !target_full[i];
          end
        end
      end
      if ((dlv_take[0] && uses_victim[0] && victim_skip[0])
          || (dlv_take[1] && !pair && uses_victim[1] && victim_skip[1])) begin
        victim_r <= victim_after;
      end else if ((dlv_take[0] && uses_victim[0])
          || (dlv_take[1] && !pair && uses_victim[1])) begin
        victim_r <= victim_next;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_valid_r[s] && slot_age_r[s] != '1) begin
        slot_age_r[s] <= slot_age_r[s] + 1'b1;
      end
    end
    if (pair && dlv_take[0]) begin
      if (!hit_any[0]) begin
        slot_nid_r[target[0]] <= dlv[0].src_nid;
        slot_count_r[target[0]] <= PAIR_CNT_W'(2);
        slot_pairs_r[target[0]] <= '0;
        slot_pairs_r[target[0]][0] <= new_pair[0];
        slot_pairs_r[target[0]][1] <= new_pair[1];
        slot_age_r[target[0]] <= '0;
      end else if (target_full[0]) begin
        slot_count_r[target[0]] <= PAIR_CNT_W'(1);
        slot_pairs_r[target[0]] <= '0;
        slot_pairs_r[target[0]][0] <= new_pair[1];
        slot_age_r[target[0]] <= '0;
      end else if (!pair_six) begin
        slot_count_r[target[0]] <= slot_count_r[target[0]] + PAIR_CNT_W'(2);
        slot_pairs_r[target[0]][slot_count_r[target[0]][PAIR_IDX_W-1:0]] <= new_pair[0];
        slot_pairs_r[target[0]][slot_count_r[target[0]][PAIR_IDX_W-1:0]+1'b1] <= new_pair[1];
      end
    end else begin
      for (int i = 0; i < NUM_STREAMS; i++) begin
        if (dlv_take[i] && !target_full[i]) begin
          if (hit_any[i]) begin
            slot_count_r[target[i]] <= slot_count_r[target[i]] + 1'b1;
            slot_pairs_r[target[i]][slot_count_r[target[i]][PAIR_IDX_W-1:0]] <= new_pair[i];
          end else begin
            slot_nid_r[target[i]] <= dlv[i].src_nid;
            slot_count_r[target[i]] <= PAIR_CNT_W'(1);
            slot_pairs_r[target[i]] <= '0;
            slot_pairs_r[target[i]][0] <= new_pair[i];
            slot_age_r[target[i]] <= '0;
          end
        end
      end
    end
  end

  // Record queue with two pushes and two pops per cycle. Its room is taken
  // from the count alone, so the egress ready does not reach the delivery
  // ready.
  assign room_one = queue_count_r <= QUEUE_CNT_W'(OUT_QUEUE - 1);
  assign room_two = queue_count_r <= QUEUE_CNT_W'(OUT_QUEUE - 2);
  assign push_count = QUEUE_CNT_W'(lane_push[0]) + QUEUE_CNT_W'(lane_push[1]);
  assign pop_count = QUEUE_CNT_W'(pop_one) + QUEUE_CNT_W'(pop_two);
  assign queue_wr_one = (queue_wr_r == QUEUE_LAST) ? '0 : queue_wr_r + 1'b1;
  assign queue_wr_two = (queue_wr_one == QUEUE_LAST) ? '0 : queue_wr_one + 1'b1;
  assign queue_rd_one = (queue_rd_r == QUEUE_LAST) ? '0 : queue_rd_r + 1'b1;
  assign queue_rd_two = (queue_rd_one == QUEUE_LAST) ? '0 : queue_rd_one + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_wr_r    <= '0;
      queue_rd_r    <= '0;
      queue_count_r <= '0;
    end else begin
      if (lane_push[0] && lane_push[1]) begin
        queue_wr_r <= queue_wr_two;
      end else if (lane_push != '0) begin
        queue_wr_r <= queue_wr_one;
      end
      if (pop_two) begin
        queue_rd_r <= queue_rd_two;
      end else if (pop_one) begin
        queue_rd_r <= queue_rd_one;
      end
      queue_count_r <= queue_count_r + push_count - pop_count;
    end
  end

  always_ff @(posedge i_clk) begin
    if (lane_push[0]) begin
      queue_r[queue_wr_r] <= lane_rec[0];
    end
    if (lane_push[1]) begin
      queue_r[lane_push[0]?queue_wr_one : queue_wr_r] <= lane_rec[1];
    end
  end

  // An entry with the destination of the entry before it is compared from
  // the queue flops, so the second pop needs only a select of one bit.
  always_comb begin
    for (int e = 0; e < OUT_QUEUE; e++) begin
      queue_same[e] = queue_r[e].dst_nid == queue_r[(e+OUT_QUEUE-1)%OUT_QUEUE].dst_nid;
    end
  end

  // Output stage of one register per port. It loads only once every record
  // it holds is taken, so records leave in queue order. The oldest goes to
  // the first port and the next to the second port, unless both are for one
  // destination, which then leave a cycle apart.
  assign stage_free = (out_valid_r & ~i_ackrec_ready) == '0;
  assign pop_one = stage_free && i_ack_port_valid[0] && queue_count_r != '0;
  assign pop_two = pop_one && i_ack_port_valid[1] && i_ack_port[1] != i_ack_port[0]
      && queue_count_r >= QUEUE_CNT_W'(2) && !queue_same[queue_rd_one];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= '0;
    end else if (stage_free) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        out_valid_r[p] <= (pop_one && i_ack_port[0] == PORT_W'(p))
            || (pop_two && i_ack_port[1] == PORT_W'(p));
      end
    end else begin
      out_valid_r <= out_valid_r & ~i_ackrec_ready;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (pop_one && i_ack_port[0] == PORT_W'(p)) begin
        out_rec_r[p] <= queue_r[queue_rd_r];
      end else if (pop_two && i_ack_port[1] == PORT_W'(p)) begin
        out_rec_r[p] <= queue_r[queue_rd_one];
      end
    end
  end

  assign o_ackrec_valid = out_valid_r;
  assign o_ackrec = out_rec_r;

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lane_push[0] && lane_push[1] |-> room_two)
  else $error("brg_e2e_coal: record queue overflow by two");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) lane_push != '0 |-> room_one)
  else $error("brg_e2e_coal: record queue overflow");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(queue_count_r) <= OUT_QUEUE)
  else $error("brg_e2e_coal: record queue count out of range");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(queue_wr_r) < OUT_QUEUE && 32'(queue_rd_r) < OUT_QUEUE)
  else $error("brg_e2e_coal: record queue pointer out of range");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(queue_rd_r) + 32'(queue_count_r) == 32'(queue_wr_r)
      || 32'(queue_rd_r) + 32'(queue_count_r) == 32'(queue_wr_r) + OUT_QUEUE)
  else $error("brg_e2e_coal: record queue pointers and count disagree");

  for (genvar i = 0; i < NUM_STREAMS; i++) begin : g_stream_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(slot_hit[i]))
    else $error("brg_e2e_coal: one source in two slots");

    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dlv_ready[i] |-> i_dlv_valid[i])
    else $error("brg_e2e_coal: delivery %0d taken while not valid", i);

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        uses_victim[i] && !(pair && i == 1) |-> slot_valid_r[target[i]])
    else $error("brg_e2e_coal: stream %0d flushes a free slot as victim", i);

    // a delivery waits only for a record that the queue has no room for
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        dlv_valid[i] && !dlv_take[i] |-> (pair ? pair_push : needs_push[i])
        && (!room_one || dlv_push[NUM_STREAMS-1-i]))
    else $error("brg_e2e_coal: delivery %0d held while the record queue has room", i);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) room_two |-> dlv_take == dlv_valid)
  else $error("brg_e2e_coal: delivery held with room for two records");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(dlv_push[0] && timer_push))
  else $error("brg_e2e_coal: timer and delivery records in one lane");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dlv_take[0] && dlv_take[1] && !same_src |-> target[0] != target[1])
  else $error("brg_e2e_coal: two sources written to one slot");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lane_push[0] && lane_push[1] |-> lane_idx[0] != lane_idx[1])
  else $error("brg_e2e_coal: one slot flushed twice");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      timer_push |-> !slot_hit[0][timer_idx] && !slot_hit[1][timer_idx])
  else $error("brg_e2e_coal: timer flush of a slot in use");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ack_port_valid[1] |-> i_ack_port_valid[0] && i_ack_port[1] != i_ack_port[0])
  else $error("brg_e2e_coal: second ack port without a first or equal to it");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop_count <= queue_count_r)
  else $error("brg_e2e_coal: record queue underflow");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(out_valid_r) <= 2)
  else $error("brg_e2e_coal: more than two records in the output stage");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pop_two |-> queue_r[queue_rd_r].dst_nid != queue_r[queue_rd_one].dst_nid)
  else $error("brg_e2e_coal: two records of one destination sent in one cycle");

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        out_valid_r[p] && !i_ackrec_ready[p] |=> out_valid_r[p] && $stable(
        out_rec_r[p]
    ))
    else $error("brg_e2e_coal: record for port %0d changed while waiting", p);

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        out_valid_r[p] && i_ackrec_ready[p] && !stage_free |=> !out_valid_r[p])
    else $error("brg_e2e_coal: record for port %0d offered again after it was taken", p);
  end

  for (genvar l = 0; l < NUM_STREAMS; l++) begin : g_lane_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        lane_push[l] |-> lane_rec[l].count != '0)
    else $error("brg_e2e_coal: empty record flushed");

    for (genvar p = 0; p < ACK_PAIRS; p++) begin : g_pair_check
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          lane_push[l] && 32'(lane_rec[l].count) <= p |-> lane_rec[l].pairs[p] == '0)
      else $error("brg_e2e_coal: pair %0d above the count of a flushed record", p);
    end
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        slot_valid_r[s] |-> slot_count_r[s] != '0 && 32'(slot_count_r[s]) < ACK_PAIRS)
    else $error("brg_e2e_coal: slot %0d holds %0d pairs", s, slot_count_r[s]);
  end

  if (SLOTS < 2) begin : g_slots_param
    $error("brg_e2e_coal: SLOTS must be at least 2");
  end

endmodule
