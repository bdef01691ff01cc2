module brg_e2e_coal
  import brg_pkg::*;
#(
    parameter int NUM_PORTS = brg_pkg::NUM_PORTS,
    parameter int SLOTS = 8
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_run,
    input  logic     [    TIMER_W-1:0] i_ack_timer,
    // delivered packets
    input  logic     [NUM_STREAMS-1:0] i_dlv_valid,
    input  dlv_ack_t [NUM_STREAMS-1:0] i_dlv,
    output logic     [NUM_STREAMS-1:0] o_dlv_ready,
    // ack records to the egress ports
    input  logic                       i_ack_port_valid,
    input  logic     [     PORT_W-1:0] i_ack_port,
    output logic     [  NUM_PORTS-1:0] o_ackrec_valid,
    output ack_rec_t                   o_ackrec,
    input  logic     [  NUM_PORTS-1:0] i_ackrec_ready
);

  localparam int SLOT_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam int PAIR_CNT_W = $clog2(ACK_PAIRS + 1);
  localparam int PAIR_IDX_W = $clog2(ACK_PAIRS);
  localparam int OUT_QUEUE = 2;

  // deliveries
  logic      [        NUM_STREAMS-1:0]                                        dlv_valid;
  dlv_ack_t  [        NUM_STREAMS-1:0]                                        dlv;
  ack_pair_t [        NUM_STREAMS-1:0]                                        new_pair;
  logic                                                                       same_src;
  logic                                                                       first_r;
  logic      [        NUM_STREAMS-1:0]                                        first;
  logic      [        NUM_STREAMS-1:0]                                        dlv_take;
  logic                                                                       both;

  // slots
  logic      [              SLOTS-1:0]                                        slot_valid_r;
  logic      [              SLOTS-1:0][     NID_W-1:0]                        slot_nid_r;
  logic      [              SLOTS-1:0][PAIR_CNT_W-1:0]                        slot_count_r;
  logic      [              SLOTS-1:0][ ACK_PAIRS-1:0][$bits(ack_pair_t)-1:0] slot_pairs_r;
  logic      [              SLOTS-1:0][   TIMER_W-1:0]                        slot_age_r;
  logic      [              SLOTS-1:0]                                        slot_six;
  logic      [              SLOTS-1:0]                                        slot_seven;
  logic      [              SLOTS-1:0]                                        slot_expired;
  logic                                                                       free_any;
  logic      [             SLOT_W-1:0]                                        free_idx;
  logic      [             SLOT_W-1:0]                                        victim_r;
  logic                                                                       timer_any;
  logic      [             SLOT_W-1:0]                                        timer_idx;
  logic                                                                       timer_push;

  // per stream lookup
  logic      [        NUM_STREAMS-1:0][     SLOTS-1:0]                        slot_hit;
  logic      [        NUM_STREAMS-1:0]                                        hit_any;
  logic      [        NUM_STREAMS-1:0][    SLOT_W-1:0]                        hit_idx;
  logic      [        NUM_STREAMS-1:0][    SLOT_W-1:0]                        target;
  logic      [        NUM_STREAMS-1:0]                                        target_full;
  logic      [        NUM_STREAMS-1:0]                                        opens;
  logic      [        NUM_STREAMS-1:0]                                        needs_push;
  logic      [        NUM_STREAMS-1:0]                                        victim_hit;
  logic                                                                       pair_six;
  logic                                                                       pair_push;
  logic                                                                       conflict;
  logic      [        NUM_STREAMS-1:0]                                        push_ok;
  logic      [        NUM_STREAMS-1:0]                                        dlv_push;
  logic                                                                       push_request;
  logic      [             SLOT_W-1:0]                                        flush_idx;

  // output queue and output stage
  logic                                                                       out_push;
  logic                                                                       out_push_ready;
  ack_rec_t                                                                   out_push_data;
  logic                                                                       out_pop_valid;
  logic                                                                       out_pop;
  ack_rec_t                                                                   out_head;
  logic      [$clog2(OUT_QUEUE+1)-1:0]                                        out_count;
  logic                                                                       out_valid_r;
  logic      [             PORT_W-1:0]                                        out_port_r;
  ack_rec_t                                                                   out_rec_r;
  logic                                                                       out_done;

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

  always_comb begin
    free_any = 1'b0;
    free_idx = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (!slot_valid_r[s]) begin
        free_any = 1'b1;
        free_idx = SLOT_W'(s);
      end
    end
  end

  // A delivery goes to the slot of its source, else a free slot, else the
  // victim, which is flushed first. A slot that reaches eight pairs is
  // flushed with its new pairs in the same cycle.
  always_comb begin
    for (int i = 0; i < NUM_STREAMS; i++) begin
      hit_any[i] = slot_hit[i] != '0;
      hit_idx[i] = '0;
      for (int s = 0; s < SLOTS; s++) begin
        hit_idx[i] = hit_idx[i] | (slot_hit[i][s] ? SLOT_W'(s) : '0);
      end
      target[i] = hit_any[i] ? hit_idx[i] : free_any ? free_idx : victim_r;
      target_full[i] = (slot_hit[i] & slot_seven) != '0;
      opens[i] = dlv_valid[i] && !hit_any[i];
      needs_push[i] = target_full[i] || (opens[i] && !free_any);
      victim_hit[i] = slot_hit[i][victim_r];
    end
  end

  // Two deliveries of one source go to one slot together, and push a record
  // when they bring it to eight pairs or open it on the victim. Deliveries of
  // two sources are taken together unless both push, both open a slot, or one
  // opens on the victim that the other hits. The stream that waits then comes
  // first next time.
  assign pair_six = (slot_hit[0] & slot_six) != '0;
  assign pair_push = pair_six || target_full[0] || (opens[0] && !free_any);
  assign conflict = both && !same_src && (
      (needs_push[0] && needs_push[1])
      || (opens[0] && opens[1])
      || (opens[0] && !free_any && victim_hit[1])
      || (opens[1] && !free_any && victim_hit[0]));
  assign first = first_r ? 2'b10 : 2'b01;

  always_comb begin
    for (int i = 0; i < NUM_STREAMS; i++) begin
      if (both && same_src) begin
        push_ok[i] = !pair_push || out_push_ready;
      end else begin
        push_ok[i] = (!needs_push[i] || out_push_ready) && (first[i] || !conflict);
      end
      dlv_take[i] = dlv_valid[i] && push_ok[i];
    end
  end

  assign o_dlv_ready = dlv_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_r <= 1'b0;
    end else if (conflict && dlv_take != '0) begin
      first_r <= !first_r;
    end
  end

  // timer flush of a slot no delivery uses, when no delivery needs the queue
  always_comb begin
    timer_any = 1'b0;
    timer_idx = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (slot_expired[s]
          && !(dlv_valid[0] && target[0] == SLOT_W'(s))
          && !(dlv_valid[1] && target[1] == SLOT_W'(s))) begin
        timer_any = 1'b1;
        timer_idx = SLOT_W'(s);
      end
    end
  end

  assign push_request = (dlv_valid[0] && needs_push[0]) || (dlv_valid[1] && needs_push[1])
      || (both && same_src && pair_push);
  assign timer_push = timer_any && !push_request && out_push_ready;
  assign dlv_push[0] = dlv_take[0] && (both && same_src ? pair_push : needs_push[0]);
  assign dlv_push[1] = dlv_take[1] && !(both && same_src) && needs_push[1];
  assign out_push = dlv_push != '0 || timer_push;
  assign flush_idx = dlv_push[1] ? target[1] : dlv_push[0] ? target[0] : timer_idx;

  // flushed record; pairs at and above the count are zero because a slot is
  // cleared when it opens
  always_comb begin
    out_push_data = '0;
    out_push_data.dst_nid = slot_nid_r[flush_idx];
    out_push_data.count = 4'(slot_count_r[flush_idx]);
    for (int p = 0; p < ACK_PAIRS; p++) begin
      out_push_data.pairs[p] = slot_pairs_r[flush_idx][p];
    end
    if (dlv_push[1] && target_full[1]) begin
      out_push_data.count = 4'(ACK_PAIRS);
      out_push_data.pairs[ACK_PAIRS-1] = new_pair[1];
    end else if (dlv_push[0] && target_full[0]) begin
      out_push_data.count = 4'(ACK_PAIRS);
      out_push_data.pairs[ACK_PAIRS-1] = new_pair[0];
    end else if (dlv_push[0] && pair_six) begin
      out_push_data.count = 4'(ACK_PAIRS);
      out_push_data.pairs[ACK_PAIRS-2] = new_pair[0];
      out_push_data.pairs[ACK_PAIRS-1] = new_pair[1];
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
      if (dlv_take[0] && dlv_take[1] && same_src) begin
        slot_valid_r[target[0]] <= !pair_six;
      end else begin
        for (int i = 0; i < NUM_STREAMS; i++) begin
          if (dlv_take[i]) begin
            slot_valid_r[target[i]] <= !target_full[i];
          end
        end
      end
      if ((dlv_take[0] && opens[0] && !free_any) || (dlv_take[1] && opens[1] && !free_any)) begin
        victim_r <= (victim_r == SLOT_W'(SLOTS - 1)) ? '0 : victim_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_valid_r[s] && slot_age_r[s] != '1) begin
        slot_age_r[s] <= slot_age_r[s] + 1'b1;
      end
    end
    if (dlv_take[0] && dlv_take[1] && same_src) begin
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

  brg_fifo #(
      .WIDTH($bits(ack_rec_t)),
      .DEPTH(OUT_QUEUE)
  ) u_out (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(out_push),
      .o_push_ready(out_push_ready),
      .i_push_data (out_push_data),
      .o_pop_valid (out_pop_valid),
      .i_pop_ready (out_pop),
      .o_pop_data  (out_head),
      .o_count     (out_count)
  );

  // output stage: the port is chosen when a record is loaded and kept
  // until that egress takes it
  always_comb begin
    out_done = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (out_port_r == PORT_W'(p) && i_ackrec_ready[p]) begin
        out_done = out_valid_r;
      end
    end
  end
  assign out_pop = out_pop_valid && i_ack_port_valid && (!out_valid_r || out_done);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else if (out_pop) begin
      out_valid_r <= 1'b1;
    end else if (out_done) begin
      out_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_pop) begin
      out_port_r <= i_ack_port;
      out_rec_r  <= out_head;
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      o_ackrec_valid[p] = out_valid_r && out_port_r == PORT_W'(p);
    end
  end

  assign o_ackrec = out_rec_r;

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_push |-> out_push_ready)
  else $error("brg_e2e_coal: record queue overflow");

  for (genvar i = 0; i < NUM_STREAMS; i++) begin : g_stream_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(slot_hit[i]))
    else $error("brg_e2e_coal: one source in two slots");

    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dlv_ready[i] |-> i_dlv_valid[i])
    else $error("brg_e2e_coal: delivery %0d taken while not valid", i);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({dlv_push, timer_push}))
  else $error("brg_e2e_coal: two records pushed in one cycle");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dlv_take[0] && dlv_take[1] && !same_src |-> target[0] != target[1])
  else $error("brg_e2e_coal: two sources written to one slot");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      both && !conflict && (!push_request || out_push_ready) |-> dlv_take == '1)
  else $error("brg_e2e_coal: delivery held without a conflict");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      o_ackrec_valid
  ) && (o_ackrec_valid != '0) == out_valid_r)
  else $error("brg_e2e_coal: record offered to several ports");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out_valid_r && !out_done |=> out_valid_r && $stable(
      out_rec_r
  ) && $stable(
      out_port_r
  ))
  else $error("brg_e2e_coal: record changed while waiting");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(out_count) <= OUT_QUEUE)
  else $error("brg_e2e_coal: record queue count out of range");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_push |-> out_push_data.count != '0)
  else $error("brg_e2e_coal: empty record flushed");

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        slot_valid_r[s] |-> slot_count_r[s] != '0 && 32'(slot_count_r[s]) < ACK_PAIRS)
    else $error("brg_e2e_coal: slot %0d holds %0d pairs", s, slot_count_r[s]);
  end

  for (genvar p = 0; p < ACK_PAIRS; p++) begin : g_pair_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        out_push && 32'(out_push_data.count) <= p |-> out_push_data.pairs[p] == '0)
    else $error("brg_e2e_coal: pair %0d above the count of a flushed record", p);
  end

endmodule
