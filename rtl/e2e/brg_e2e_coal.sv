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
  localparam int OUT_QUEUE = 2;

  // input arbitration
  logic      [        NUM_STREAMS-1:0]                                        dlv_grant;
  logic                                                                       dlv_grant_idx;
  logic                                                                       dlv_any;
  logic                                                                       dlv_take;
  dlv_ack_t                                                                   dlv;

  // slots
  logic      [              SLOTS-1:0]                                        slot_valid_r;
  logic      [              SLOTS-1:0][     NID_W-1:0]                        slot_nid_r;
  logic      [              SLOTS-1:0][PAIR_CNT_W-1:0]                        slot_count_r;
  logic      [              SLOTS-1:0][ ACK_PAIRS-1:0][$bits(ack_pair_t)-1:0] slot_pairs_r;
  logic      [              SLOTS-1:0][   TIMER_W-1:0]                        slot_age_r;
  logic      [              SLOTS-1:0]                                        slot_hit;
  logic      [              SLOTS-1:0]                                        slot_expired;
  logic                                                                       hit_any;
  logic      [             SLOT_W-1:0]                                        hit_idx;
  logic                                                                       free_any;
  logic      [             SLOT_W-1:0]                                        free_idx;
  logic      [             SLOT_W-1:0]                                        victim_r;
  logic      [             SLOT_W-1:0]                                        target;
  logic                                                                       target_full;
  logic                                                                       dlv_push;
  logic                                                                       timer_any;
  logic      [             SLOT_W-1:0]                                        timer_idx;
  logic                                                                       timer_push;
  logic      [             SLOT_W-1:0]                                        flush_idx;
  logic                                                                       install;
  ack_pair_t                                                                  new_pair;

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

  // one delivery per cycle, round-robin over the streams
  brg_rr_arb #(
      .N(NUM_STREAMS)
  ) u_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (i_dlv_valid & {NUM_STREAMS{i_run}}),
      .i_take     (dlv_take),
      .o_grant    (dlv_grant),
      .o_grant_idx(dlv_grant_idx),
      .o_valid    (dlv_any)
  );

  assign dlv = i_dlv[dlv_grant_idx];
  assign new_pair.pkt_id = dlv.pkt_id;
  assign new_pair.gen = dlv.gen;

  // slot lookup
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      slot_hit[s] = slot_valid_r[s] && slot_nid_r[s] == dlv.src_nid;
      slot_expired[s] = slot_valid_r[s] && slot_age_r[s] >= i_ack_timer;
    end
  end

  always_comb begin
    hit_any  = 1'b0;
    hit_idx  = '0;
    free_any = 1'b0;
    free_idx = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (slot_hit[s]) begin
        hit_any = 1'b1;
        hit_idx = SLOT_W'(s);
      end
      if (!slot_valid_r[s]) begin
        free_any = 1'b1;
        free_idx = SLOT_W'(s);
      end
    end
  end

  // The delivery goes to its hit slot, else a free slot, else the victim,
  // which is flushed first. A slot that reaches eight pairs is flushed with
  // the new pair in the same cycle.
  always_comb begin
    if (hit_any) begin
      target = hit_idx;
    end else if (free_any) begin
      target = free_idx;
    end else begin
      target = victim_r;
    end
  end

  // The delivery bus holds stale data while no stream is valid, so a hit
  // counts only with a valid delivery. Otherwise an idle hit on a slot of
  // seven pairs adds a stale eighth pair to a record flushed by the timer.
  assign target_full = dlv_any && hit_any && slot_count_r[target] == PAIR_CNT_W'(ACK_PAIRS - 1);
  assign dlv_push = dlv_any && (target_full || (!hit_any && !free_any));
  assign dlv_take = dlv_any && (!dlv_push || out_push_ready);
  assign install = dlv_take && !target_full;
  assign o_dlv_ready = dlv_grant & {NUM_STREAMS{dlv_take}};

  // timer flush of another slot when the delivery does not need the queue
  always_comb begin
    timer_any = 1'b0;
    timer_idx = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (slot_expired[s] && !(dlv_any && target == SLOT_W'(s))) begin
        timer_any = 1'b1;
        timer_idx = SLOT_W'(s);
      end
    end
  end

  assign timer_push = timer_any && !dlv_push && out_push_ready;
  assign out_push   = (dlv_push && dlv_take) || timer_push;
  assign flush_idx  = dlv_push ? target : timer_idx;

  // flushed record; a full slot takes the new pair as its eighth. Pairs at
  // and above the count are zero because a slot is cleared when it opens.
  always_comb begin
    out_push_data = '0;
    out_push_data.dst_nid = slot_nid_r[flush_idx];
    out_push_data.count = 4'(slot_count_r[flush_idx]);
    for (int p = 0; p < ACK_PAIRS; p++) begin
      out_push_data.pairs[p] = slot_pairs_r[flush_idx][p];
    end
    if (target_full) begin
      out_push_data.count = 4'(ACK_PAIRS);
      out_push_data.pairs[ACK_PAIRS-1] = new_pair;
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
      if (dlv_take) begin
        slot_valid_r[target] <= !target_full;
        if (!hit_any && !free_any) begin
          victim_r <= (victim_r == SLOT_W'(SLOTS - 1)) ? '0 : victim_r + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_valid_r[s] && slot_age_r[s] != '1) begin
        slot_age_r[s] <= slot_age_r[s] + 1'b1;
      end
    end
    if (install) begin
      if (hit_any) begin
        slot_count_r[target] <= slot_count_r[target] + 1'b1;
        slot_pairs_r[target][slot_count_r[target][$clog2(ACK_PAIRS)-1:0]] <= new_pair;
      end else begin
        slot_nid_r[target] <= dlv.src_nid;
        slot_count_r[target] <= PAIR_CNT_W'(1);
        slot_pairs_r[target] <= '0;
        slot_pairs_r[target][0] <= new_pair;
        slot_age_r[target] <= '0;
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

  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(slot_hit))
  else $error("brg_e2e_coal: one source in two slots");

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
