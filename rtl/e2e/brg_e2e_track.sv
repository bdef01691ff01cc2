module brg_e2e_track
  import brg_pkg::*;
#(
    parameter int NUM_IDS = brg_pkg::NUM_PKT_IDS,
    parameter int FLOW_W = brg_pkg::FLOW_W,
    parameter int TS_W = TIMER_W + 1,
    localparam int ID_W = $clog2(NUM_IDS)
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    output logic                     o_init_done,
    input  logic                     i_run,
    input  logic                     i_alloc_enable,
    input  logic      [ TIMER_W-1:0] i_timeout,
    input  logic                     i_ack_evt_enable,
    input  logic      [    TS_W-1:0] i_now,
    // allocation
    output logic                     o_id_valid,
    output logic      [PKT_ID_W-1:0] o_id,
    output logic      [   GEN_W-1:0] o_id_gen,
    input  logic                     i_id_take,
    input  trk_rec_t                 i_id_rec,
    // acked pairs, one per cycle
    input  logic                     i_ack_valid,
    input  ack_pair_t                i_ack_pair,
    output logic                     o_ack_ready,
    // flow table
    output logic                     o_flow_dec_valid,
    output logic      [  FLOW_W-1:0] o_flow_dec_flow,
    output logic      [ CLASS_W-1:0] o_flow_dec_cls,
    output logic                     o_flow_dec_timeout,
    // events and status
    output logic                     o_evt_valid,
    output evt_t                     o_evt,
    input  logic                     i_evt_ready,
    output logic      [  PKT_ID_W:0] o_ids_free,
    output logic                     o_stale_ack
);

  localparam int COOKIE_CNT_W = $clog2(ACK_EVT_COOKIES + 1);
  localparam int EVT_QUEUE = 2;
  localparam int CAND_QUEUE = 4;
  localparam int FREE_LANES = 64 / GEN_W;
  localparam int FREE_LANE_W = $clog2(FREE_LANES);
  localparam int FREE_WORDS = NUM_IDS / FREE_LANES;
  localparam int FREE_WORD_W = ID_W - FREE_LANE_W;

  typedef struct packed {
    trk_rec_t         rec;
    logic [GEN_W-1:0] gen;
  } rec_entry_t;

  typedef struct packed {
    logic [TS_W-1:0]  stamp;
    logic [GEN_W-1:0] gen;
  } scan_entry_t;

  typedef struct packed {
    logic [ID_W-1:0]  id;
    logic [GEN_W-1:0] gen;
  } free_entry_t;

  typedef struct packed {
    logic             fresh;
    logic [ID_W-1:0]  id;
    logic [GEN_W-1:0] gen;
  } offer_entry_t;

  typedef logic [FREE_LANES-1:0][GEN_W-1:0] free_word_t;

  // init sweep
  logic                                                  init_busy_r;
  logic         [         FREE_WORD_W-1:0]               init_word_r;

  // allocation
  logic         [                  ID_W:0]               fresh_r;
  logic                                                  fresh_valid;
  logic         [                  ID_W:0]               handed_r;
  logic                                                  recycled_valid;
  free_entry_t                                           recycled_head;
  logic                                                  recycled_push;
  free_entry_t                                           recycled_entry;
  logic                                                  recycled_ready;
  logic         [                  ID_W:0]               recycled_count;
  logic                                                  take;
  logic         [                ID_W-1:0]               take_id;
  logic         [               GEN_W-1:0]               take_gen;

  // offered IDs, taken from the pool ahead of the dispatch
  offer_entry_t [                     1:0]               offer_r;
  offer_entry_t [                     1:0]               offer_nxt;
  logic         [                     1:0]               offer_count_r;
  logic         [                     1:0]               offer_count_nxt;
  logic                                                  offer_valid_r;
  logic                                                  offer_fill;
  offer_entry_t                                          offer_source;
  logic         [              PKT_ID_W:0]               ids_free_r;
  rec_entry_t                                            rec_wr_data;
  scan_entry_t                                           scan_wr_data;

  // freed-generation table
  // An ID is live when it has been handed out and its record holds the
  // generation it was last freed with. Only a free writes this table, so
  // the allocation and the free of one cycle need no shared write port.
  logic                                                  free_wr_en;
  logic         [         FREE_WORD_W-1:0]               free_wr_addr;
  free_word_t                                            free_wr_data;
  free_word_t                                            free_f1_rdata;
  free_word_t                                            free_scan_rdata;

  // free of F1, written a cycle later from these registers, and the last
  // write; a read misses both
  logic                                                  fw_valid_r;
  logic         [         FREE_WORD_W-1:0]               fw_addr_r;
  free_word_t                                            fw_data_r;
  logic                                                  pw_valid_r;
  logic         [         FREE_WORD_W-1:0]               pw_addr_r;
  free_word_t                                            pw_data_r;

  // recycled push, a cycle after the free
  logic                                                  push_valid_r;
  free_entry_t                                           push_entry_r;

  // allocations of the last two cycles: the first is written now, and
  // reads of the cycle before missed both
  logic                                                  aprev_valid_r;
  logic                                                  aprev_fresh_r;
  logic         [                ID_W-1:0]               aprev_id_r;
  rec_entry_t                                            aprev_entry_r;
  scan_entry_t                                           aprev_scan_r;
  logic                                                  aprev2_valid_r;
  logic         [                ID_W-1:0]               aprev2_id_r;
  rec_entry_t                                            aprev2_entry_r;

  // free pipeline
  logic                                                  f1_accept;
  logic                                                  sel_timeout;
  logic                                                  sel_ack;
  logic                                                  sel_valid;
  logic                                                  sel_read;
  logic         [                ID_W-1:0]               sel_id;
  logic         [               GEN_W-1:0]               sel_gen;
  rec_entry_t                                            rec_rdata;
  logic                                                  sel_in_pool;
  logic                                                  f1_in_pool_r;
  logic                                                  f1_valid_r;
  logic                                                  f1_timeout_r;
  logic         [                ID_W-1:0]               f1_id_r;
  logic         [               GEN_W-1:0]               f1_gen_r;
  logic                                                  f1_hold_r;
  logic                                                  f1_alloc1_r;
  logic                                                  f1_alloc2_r;
  logic                                                  f1_same_word_r;
  logic                                                  f1_same_word2_r;
  rec_entry_t                                            f1_hold_entry_r;
  rec_entry_t                                            f1_entry;
  free_word_t                                            f1_hold_word_r;
  free_word_t                                            f1_word;
  free_word_t                                            f1_word_new;
  logic                                                  f1_handed_out;
  logic                                                  f1_live;
  logic                                                  f1_match;
  logic                                                  f1_complete;
  logic                                                  f1_free;

  // scanner
  logic         [                ID_W-1:0]               scan_ptr_r;
  logic                                                  s1_valid_r;
  logic                                                  s1_live;
  free_word_t                                            s1_word;
  logic         [                ID_W-1:0]               s1_id_r;
  scan_entry_t                                           scan_rdata;
  logic         [                TS_W-1:0]               limit_r;
  logic         [                TS_W-1:0]               scan_age;
  logic                                                  scan_cand;
  logic                                                  scan_step;
  free_entry_t                                           cand_push_data;
  free_entry_t                                           cand_head;
  logic                                                  cand_valid;
  logic                                                  cand_push_ready;
  logic         [$clog2(CAND_QUEUE+1)-1:0]               cand_count;

  // events
  logic         [     ACK_EVT_COOKIES-1:0][COOKIE_W-1:0] cookies_r;
  logic         [        COOKIE_CNT_W-1:0]               cookie_cnt_r;
  logic                                                  evt_push;
  logic                                                  evt_push_ready;
  evt_t                                                  evt_push_data;
  logic                                                  evt_can_push;
  logic                                                  flush_ack;
  logic                                                  push_timeout;
  logic                                                  append_cookie;
  evt_ack_t                                              ack_evt_body;
  evt_timeout_t                                          timeout_evt_body;
  /* verilator lint_off UNUSEDSIGNAL */
  // occupancy is not needed, push ready says enough
  logic         [ $clog2(EVT_QUEUE+1)-1:0]               evt_count;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                                                  dec_valid_r;
  logic         [              FLOW_W-1:0]               dec_flow_r;
  logic         [             CLASS_W-1:0]               dec_cls_r;
  logic                                                  dec_timeout_r;
  logic                                                  stale_r;

  // init sweep of the freed-generation table
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_busy_r <= 1'b1;
      init_word_r <= '0;
    end else if (init_busy_r) begin
      init_word_r <= init_word_r + 1'b1;
      if (init_word_r == FREE_WORD_W'(FREE_WORDS - 1)) begin
        init_busy_r <= 1'b0;
      end
    end
  end

  assign o_init_done = !init_busy_r;

  // allocation: fresh IDs first, then recycled ones with their generation
  // Two IDs wait in flops for the dispatch. The queue is refilled whenever it
  // has a free place, whatever is taken in the cycle, so a take only shifts
  // these flops and never reaches the fresh counter or the recycled queue.
  assign fresh_valid = (fresh_r != (ID_W + 1)'(NUM_IDS));
  assign offer_fill  = (offer_count_r != 2'd2) && (fresh_valid || recycled_valid);

  always_comb begin
    offer_source.fresh = fresh_valid;
    offer_source.id    = fresh_valid ? fresh_r[ID_W-1:0] : recycled_head.id;
    offer_source.gen   = fresh_valid ? '0 : recycled_head.gen;
  end

  // the take selects between the two shifts formed without it
  always_comb begin
    offer_nxt[1] = offer_fill ? offer_source : offer_r[1];
    if (take) begin
      offer_nxt[0] = (offer_count_r == 2'd1) ? offer_source : offer_r[1];
    end else begin
      offer_nxt[0] = (offer_count_r == 2'd0) ? offer_source : offer_r[0];
    end
    offer_count_nxt = offer_count_r + 2'(offer_fill) - 2'(take);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offer_count_r <= '0;
      offer_valid_r <= 1'b0;
    end else begin
      offer_count_r <= offer_count_nxt;
      offer_valid_r <= (offer_count_nxt != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    offer_r <= offer_nxt;
  end

  assign o_id_valid = i_alloc_enable && offer_valid_r;
  assign take_id = offer_r[0].id;
  assign take_gen = offer_r[0].gen;
  assign o_id = PKT_ID_W'(take_id);
  assign o_id_gen = take_gen;
  assign take = i_id_take;

  brg_fifo_ram #(
      .WIDTH($bits(free_entry_t)),
      .DEPTH(NUM_IDS)
  ) u_recycled (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(recycled_push),
      .o_push_ready(recycled_ready),
      .i_push_data (recycled_entry),
      .o_pop_valid (recycled_valid),
      .i_pop_ready (offer_fill && !fresh_valid),
      .o_pop_data  (recycled_head),
      .o_count     (recycled_count)
  );

  // Fresh IDs below handed_r have been taken, and those between it and
  // fresh_r wait in the offer flops. handed_r counts a take a cycle late,
  // from a register, so that the take does not run into its carry chain.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_r    <= '0;
      handed_r   <= '0;
      ids_free_r <= (PKT_ID_W + 1)'(NUM_IDS);
    end else begin
      if (offer_fill && fresh_valid) begin
        fresh_r <= fresh_r + 1'b1;
      end
      if (aprev_fresh_r) begin
        handed_r <= handed_r + 1'b1;
      end
      ids_free_r <= (PKT_ID_W + 1)'(NUM_IDS) - (PKT_ID_W + 1)'(fresh_r)
          + (PKT_ID_W + 1)'(recycled_count) + (PKT_ID_W + 1)'(offer_count_r)
          + (PKT_ID_W + 1)'(push_valid_r);
    end
  end

  assign o_ids_free = ids_free_r;

  // record table (free pipeline reader) and scan table (scanner reader)
  // Both are written a cycle after the allocation, from registers, because
  // the write address and data fan out to every macro of the tables.
  assign rec_wr_data.rec = i_id_rec;
  assign rec_wr_data.gen = take_gen;
  assign scan_wr_data.stamp = i_now;
  assign scan_wr_data.gen = take_gen;

  brg_ram_2p #(
      .DEPTH(NUM_IDS),
      .WIDTH($bits(rec_entry_t))
  ) u_rec (
      .i_clk    (i_clk),
      .i_wr_en  (aprev_valid_r),
      .i_wr_addr(aprev_id_r),
      .i_wr_data(aprev_entry_r),
      .i_rd_en  (sel_read),
      .i_rd_addr(sel_id),
      .o_rd_data(rec_rdata)
  );

  brg_ram_2p #(
      .DEPTH(NUM_IDS),
      .WIDTH($bits(scan_entry_t))
  ) u_scan (
      .i_clk    (i_clk),
      .i_wr_en  (aprev_valid_r),
      .i_wr_addr(aprev_id_r),
      .i_wr_data(aprev_scan_r),
      .i_rd_en  (scan_step),
      .i_rd_addr(scan_ptr_r),
      .o_rd_data(scan_rdata)
  );

  // freed-generation table, one copy for the free pipeline and one for the
  // scanner; a free writes the generation it pushes, from registers
  assign free_wr_en   = init_busy_r || fw_valid_r;
  assign free_wr_addr = init_busy_r ? init_word_r : fw_addr_r;
  assign free_wr_data = init_busy_r ? '0 : fw_data_r;

  brg_ram_2p #(
      .DEPTH(FREE_WORDS),
      .WIDTH($bits(free_word_t))
  ) u_free_f1 (
      .i_clk    (i_clk),
      .i_wr_en  (free_wr_en),
      .i_wr_addr(free_wr_addr),
      .i_wr_data(free_wr_data),
      .i_rd_en  (sel_read),
      .i_rd_addr(sel_id[ID_W-1:FREE_LANE_W]),
      .o_rd_data(free_f1_rdata)
  );

  brg_ram_2p #(
      .DEPTH(FREE_WORDS),
      .WIDTH($bits(free_word_t))
  ) u_free_scan (
      .i_clk    (i_clk),
      .i_wr_en  (free_wr_en),
      .i_wr_addr(free_wr_addr),
      .i_wr_data(free_wr_data),
      .i_rd_en  (scan_step),
      .i_rd_addr(scan_ptr_r[ID_W-1:FREE_LANE_W]),
      .o_rd_data(free_scan_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fw_valid_r <= 1'b0;
      pw_valid_r <= 1'b0;
    end else begin
      fw_valid_r <= f1_free;
      pw_valid_r <= fw_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    fw_addr_r <= f1_id_r[ID_W-1:FREE_LANE_W];
    fw_data_r <= f1_word_new;
    pw_addr_r <= fw_addr_r;
    pw_data_r <= fw_data_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aprev_valid_r  <= 1'b0;
      aprev_fresh_r  <= 1'b0;
      aprev2_valid_r <= 1'b0;
    end else begin
      aprev_valid_r  <= take;
      aprev_fresh_r  <= take && offer_r[0].fresh;
      aprev2_valid_r <= aprev_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    aprev_id_r     <= take_id;
    aprev_entry_r  <= rec_wr_data;
    aprev_scan_r   <= scan_wr_data;
    aprev2_id_r    <= aprev_id_r;
    aprev2_entry_r <= aprev_entry_r;
  end

  // free pipeline stage 0: a timeout candidate goes first
  assign sel_timeout = f1_accept && cand_valid;
  assign sel_ack = f1_accept && !cand_valid && i_ack_valid;
  assign sel_valid = sel_timeout || sel_ack;
  assign sel_id = cand_valid ? cand_head.id : i_ack_pair.pkt_id[ID_W-1:0];
  assign sel_gen = cand_valid ? cand_head.gen : i_ack_pair.gen;
  assign o_ack_ready = sel_ack;

  // The record and word reads do not wait for F1, so that no compare on read
  // data reaches their enables. A read made while F1 stalls is not used,
  // because in the cycle after a stall F1 takes its hold registers.
  assign sel_read = cand_valid || i_ack_valid;

  // an ID outside the pool is never live
  assign sel_in_pool = cand_valid || 32'(i_ack_pair.pkt_id) < NUM_IDS;

  // free pipeline stage 1
  // The record read missed an allocation of the same ID in the cycle of the
  // read and in the cycle before, and a stalled op keeps its record in a
  // register.
  always_comb begin
    if (f1_hold_r) begin
      f1_entry = f1_hold_entry_r;
    end else if (f1_alloc1_r) begin
      f1_entry = aprev_entry_r;
    end else if (f1_alloc2_r) begin
      f1_entry = aprev2_entry_r;
    end else begin
      f1_entry = rec_rdata;
    end
  end

  // The freed generation misses the frees of the cycle of the read and of
  // the cycle before, and a stalled op keeps its word. An ID not yet handed
  // out has no record.
  always_comb begin
    if (f1_hold_r) begin
      f1_word = f1_hold_word_r;
    end else if (fw_valid_r && f1_same_word_r) begin
      f1_word = fw_data_r;
    end else if (pw_valid_r && f1_same_word2_r) begin
      f1_word = pw_data_r;
    end else begin
      f1_word = free_f1_rdata;
    end
  end

  // a fresh ID taken in the cycle before is the one at handed_r
  assign f1_handed_out = ((ID_W + 1)'(f1_id_r) < handed_r) ||
      (aprev_fresh_r && (ID_W + 1)'(f1_id_r) == handed_r);
  assign f1_live = f1_handed_out && f1_entry.gen == f1_word[f1_id_r[FREE_LANE_W-1:0]];

  // only an op that frees stalls, and its ID cannot be allocated meanwhile
  assign f1_match = f1_valid_r && f1_in_pool_r && f1_live && (f1_entry.gen == f1_gen_r);
  assign evt_can_push = evt_push_ready;

  // completion and event needs
  always_comb begin
    f1_complete   = 1'b1;
    flush_ack     = 1'b0;
    push_timeout  = 1'b0;
    append_cookie = 1'b0;
    if (f1_valid_r && f1_match) begin
      if (!f1_timeout_r) begin
        if (i_ack_evt_enable) begin
          if (cookie_cnt_r == COOKIE_CNT_W'(ACK_EVT_COOKIES)) begin
            f1_complete = evt_can_push;
            flush_ack   = evt_can_push;
          end
          append_cookie = f1_complete;
        end
      end else if (cookie_cnt_r != '0) begin
        // cookies of earlier acks go out ahead of the timeout
        f1_complete = 1'b0;
        flush_ack   = evt_can_push;
      end else begin
        f1_complete  = evt_can_push;
        push_timeout = evt_can_push;
      end
    end
    // a partial event goes out when no ack joins it this cycle
    if (!flush_ack && !push_timeout && !append_cookie && cookie_cnt_r != '0 && evt_can_push) begin
      flush_ack = 1'b1;
    end
  end

  assign f1_free   = f1_match && f1_complete;
  assign f1_accept = !f1_valid_r || f1_complete;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      f1_valid_r <= 1'b0;
      f1_hold_r  <= 1'b0;
    end else if (f1_accept) begin
      f1_valid_r <= sel_valid;
      f1_hold_r  <= 1'b0;
    end else begin
      f1_hold_r <= 1'b1;
    end
  end

  // the address compares for the forwarding in stage 1 are made here
  always_ff @(posedge i_clk) begin
    if (f1_accept) begin
      f1_in_pool_r    <= sel_in_pool;
      f1_timeout_r    <= sel_timeout;
      f1_id_r         <= sel_id;
      f1_gen_r        <= sel_gen;
      f1_alloc1_r     <= take && take_id == sel_id;
      f1_alloc2_r     <= aprev_valid_r && aprev_id_r == sel_id;
      f1_same_word_r  <= f1_id_r[ID_W-1:FREE_LANE_W] == sel_id[ID_W-1:FREE_LANE_W];
      f1_same_word2_r <= fw_addr_r == sel_id[ID_W-1:FREE_LANE_W];
    end
    f1_hold_entry_r <= f1_entry;
    f1_hold_word_r  <= f1_word;
  end

  // free: the ID goes back with its generation advanced, pushed a cycle
  // later from registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      push_valid_r <= 1'b0;
    end else begin
      push_valid_r <= f1_free;
    end
  end

  always_ff @(posedge i_clk) begin
    push_entry_r.id  <= f1_id_r;
    push_entry_r.gen <= f1_gen_r + 1'b1;
  end

  assign recycled_push  = push_valid_r;
  assign recycled_entry = push_entry_r;

  always_comb begin
    f1_word_new = f1_word;
    f1_word_new[f1_id_r[FREE_LANE_W-1:0]] = f1_gen_r + 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_valid_r <= 1'b0;
      stale_r     <= 1'b0;
    end else begin
      dec_valid_r <= f1_free && f1_entry.rec.ordered;
      stale_r     <= f1_valid_r && !f1_timeout_r && !f1_match;
    end
  end

  always_ff @(posedge i_clk) begin
    dec_flow_r    <= FLOW_W'(f1_entry.rec.flow);
    dec_cls_r     <= f1_entry.rec.cls;
    dec_timeout_r <= f1_timeout_r;
  end

  assign o_flow_dec_valid = dec_valid_r;
  assign o_flow_dec_flow = dec_flow_r;
  assign o_flow_dec_cls = dec_cls_r;
  assign o_flow_dec_timeout = dec_timeout_r;
  assign o_stale_ack = stale_r;

  // scanner: one ID per cycle into a small candidate queue
  // The scanner waits only while the queue could overflow, which happens
  // only while the event output holds the free pipeline back.
  assign scan_step = i_run && !init_busy_r && (32'(cand_count) + 32'(s1_valid_r) < CAND_QUEUE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_ptr_r <= '0;
      s1_valid_r <= 1'b0;
    end else begin
      if (scan_step) begin
        scan_ptr_r <= (scan_ptr_r == ID_W'(NUM_IDS - 1)) ? '0 : scan_ptr_r + 1'b1;
      end
      s1_valid_r <= scan_step;
    end
  end

  // limit is the newest stamp that has timed out
  always_ff @(posedge i_clk) begin
    s1_id_r <= scan_ptr_r;
    limit_r <= i_now - TS_W'(i_timeout) - 1'b1;
  end

  always_comb begin
    s1_word = free_scan_rdata;
    if (pw_valid_r && pw_addr_r == s1_id_r[ID_W-1:FREE_LANE_W]) begin
      s1_word = pw_data_r;
    end
    if (fw_valid_r && fw_addr_r == s1_id_r[ID_W-1:FREE_LANE_W]) begin
      s1_word = fw_data_r;
    end
  end

  // an ID taken in the cycle before is not yet below handed_r, and is
  // left out of the candidates in any case
  assign s1_live = (ID_W + 1)'(s1_id_r) < handed_r
      && scan_rdata.gen == s1_word[s1_id_r[FREE_LANE_W-1:0]];

  assign scan_age = limit_r - scan_rdata.stamp;
  assign scan_cand = s1_valid_r && s1_live && !scan_age[TS_W-1]
      && !(aprev_valid_r && aprev_id_r == s1_id_r) && !(aprev2_valid_r && aprev2_id_r == s1_id_r);
  assign cand_push_data.id = s1_id_r;
  assign cand_push_data.gen = scan_rdata.gen;

  // A candidate waits here ahead of every ack. Its ID can be freed meanwhile
  // only through stage 1, which checks the generation again.
  brg_fifo #(
      .WIDTH($bits(free_entry_t)),
      .DEPTH(CAND_QUEUE)
  ) u_cand (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(scan_cand),
      .o_push_ready(cand_push_ready),
      .i_push_data (cand_push_data),
      .o_pop_valid (cand_valid),
      .i_pop_ready (sel_timeout),
      .o_pop_data  (cand_head),
      .o_count     (cand_count)
  );

  // ack cookies
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cookie_cnt_r <= '0;
    end else begin
      case ({
        flush_ack, append_cookie
      })
        2'b10:   cookie_cnt_r <= '0;
        2'b11:   cookie_cnt_r <= COOKIE_CNT_W'(1);
        2'b01:   cookie_cnt_r <= cookie_cnt_r + 1'b1;
        default: cookie_cnt_r <= cookie_cnt_r;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (append_cookie) begin
      cookies_r[flush_ack?'0 : cookie_cnt_r[$clog2(ACK_EVT_COOKIES)-1:0]] <= f1_entry.rec.cookie;
    end
  end

  // events
  always_comb begin
    ack_evt_body = '0;
    ack_evt_body.count = 3'(cookie_cnt_r);
    for (int i = 0; i < ACK_EVT_COOKIES; i++) begin
      if (COOKIE_CNT_W'(i) < cookie_cnt_r) begin
        ack_evt_body.cookies[i] = cookies_r[i];
      end
    end
    timeout_evt_body         = '0;
    timeout_evt_body.gen     = f1_gen_r;
    timeout_evt_body.pkt_id  = PKT_ID_W'(f1_id_r);
    timeout_evt_body.dst_nid = f1_entry.rec.dst_nid;
    timeout_evt_body.cookie  = f1_entry.rec.cookie;
  end

  assign evt_push = flush_ack || push_timeout;
  assign evt_push_data.kind = flush_ack ? EVT_ACK : EVT_TIMEOUT;
  assign evt_push_data.body = flush_ack ? ack_evt_body : timeout_evt_body;

  brg_fifo #(
      .WIDTH($bits(evt_t)),
      .DEPTH(EVT_QUEUE)
  ) u_evt (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(evt_push),
      .o_push_ready(evt_push_ready),
      .i_push_data (evt_push_data),
      .o_pop_valid (o_evt_valid),
      .i_pop_ready (i_evt_ready),
      .o_pop_data  (o_evt),
      .o_count     (evt_count)
  );

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_id_take |-> o_id_valid)
  else $error("brg_e2e_track: ID taken while none is offered");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (offer_count_r <= 2'd2) && (offer_valid_r == (offer_count_r != '0)) && (handed_r <= fresh_r))
  else $error("brg_e2e_track: offer queue out of range");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      offer_fill && !fresh_valid |-> recycled_valid)
  else $error("brg_e2e_track: recycled ID taken from an empty queue");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (offer_count_r == 2'd2) |-> (offer_r[0].id != offer_r[1].id))
  else $error("brg_e2e_track: one ID offered twice");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      init_busy_r |-> !o_id_valid && !sel_read && !scan_step)
  else $error("brg_e2e_track: activity during the init sweep");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) recycled_push |-> recycled_ready)
  else $error("brg_e2e_track: recycled ID queue overflow");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(f1_free && take && take_id == f1_id_r))
  else $error("brg_e2e_track: ID %0d allocated and freed in one cycle", f1_id_r);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) f1_valid_r && !f1_complete |-> f1_match)
  else $error("brg_e2e_track: free pipeline stalled on an op that frees nothing");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      f1_valid_r && !f1_complete |=> !(aprev_valid_r && aprev_id_r == f1_id_r))
  else $error("brg_e2e_track: stalled ID allocated");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) f1_valid_r && !f1_hold_r |-> $past(
      sel_read
  ) && $past(
      sel_id
  ) == f1_id_r)
  else $error("brg_e2e_track: stage 1 read data is not that of ID %0d", f1_id_r);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) scan_cand |-> cand_push_ready)
  else $error("brg_e2e_track: timeout candidate queue overflow");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) evt_push |-> evt_push_ready)
  else $error("brg_e2e_track: event queue overflow");

endmodule
