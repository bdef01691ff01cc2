module ingress_formal
  import brg_pkg::*;
  import brg_rx_pkg::*;
#(
    parameter int BUF_FLITS = 8,
    parameter int NUM_PHANTOMS = 4 * NUM_DATA_VCS,
    parameter bit INVARIANTS = 1'b0,
    parameter int ACK_DEPTH = 4,
    localparam int NUM_QUEUES = NUM_DATA_VCS * NUM_STREAMS + 1,
    localparam int QUEUE_W = $clog2(NUM_QUEUES),
    localparam int ACK_QUEUE = NUM_QUEUES - 1,
    localparam int NUM_LISTS = NUM_QUEUES - 1,
    localparam int LIST_W = $clog2(NUM_LISTS),
    localparam int COUNT_W = $clog2(BUF_FLITS + NUM_PHANTOMS + 1),
    localparam int NUM_SLOTS = BUF_FLITS + NUM_PHANTOMS,
    localparam int SLOT_W = $clog2(NUM_SLOTS),
    localparam int BUF_IDX_W = $clog2(BUF_FLITS),
    localparam int FRESH_W = $clog2(BUF_FLITS + 1),
    localparam int ACK_PTR_W = $clog2(ACK_DEPTH),
    localparam int ACK_COUNT_W = $clog2(ACK_DEPTH + 1),
    localparam int ACK_OUT_DEPTH = 3,
    localparam int ACK_OUT_PTR_W = $clog2(ACK_OUT_DEPTH),
    localparam int ACK_OUT_COUNT_W = $clog2(ACK_OUT_DEPTH + 1)
) (
    input logic                                  i_clk,
    input logic                                  i_app_valid,
    input logic     [    QUEUE_W-1:0]            i_app_queue,
    input rx_meta_t                              i_app_meta,
    input logic                                  i_app_pool,
    input logic                                  i_app_tag,
    input logic                                  i_close_valid,
    input logic     [    QUEUE_W-1:0]            i_close_queue,
    input logic     [NUM_STREAMS-1:0]            i_rd_req,
    input logic     [NUM_STREAMS-1:0][DVC_W-1:0] i_rd_vc,
    input logic                                  i_ack_ready
);

  logic                                                           first_r = 1'b1;
  logic                                                           rst_n;
  logic                                                           app_valid;
  logic                                                           app_tag;
  logic                                                           close_valid;
  logic                                                           close_ready;
  logic     [   NUM_DATA_VCS-1:0][NUM_STREAMS-1:0]                q_valid;
  logic     [   NUM_DATA_VCS-1:0][NUM_STREAMS-1:0]                q_done;
  rx_meta_t [   NUM_DATA_VCS-1:0][NUM_STREAMS-1:0]                q_meta;
  logic     [    NUM_STREAMS-1:0]                                 rd_req;
  logic     [    NUM_STREAMS-1:0]                                 rd_valid;
  rx_meta_t [    NUM_STREAMS-1:0]                                 rd_meta;
  logic     [    NUM_STREAMS-1:0]                                 rd_tag;
  logic                                                           ack_valid;
  logic                                                           ack_tag;
  logic     [    NUM_STREAMS-1:0]                                 ret_valid;
  logic     [    NUM_STREAMS-1:0][       VC_W-1:0]                ret_vc;
  logic     [    NUM_STREAMS-1:0]                                 ret_pool;
  logic                                                           ack_ret_valid;
  logic                                                           ack_ret_pool;

  // internal state of the buffer
  logic     [      NUM_LISTS-1:0][    COUNT_W-1:0]                dut_count;
  logic     [      NUM_LISTS-1:0][     SLOT_W-1:0]                dut_head;
  logic     [      NUM_LISTS-1:0][     SLOT_W-1:0]                dut_tail;
  rx_meta_t [      NUM_LISTS-1:0]                                 dut_head_meta;
  logic     [      NUM_LISTS-1:0]                                 dut_head_pool;
  logic     [      NUM_SLOTS-1:0][     SLOT_W-1:0]                dut_link_slot;
  rx_meta_t [      NUM_SLOTS-1:0]                                 dut_link_meta;
  logic     [      NUM_SLOTS-1:0]                                 dut_link_pool;
  logic     [   NUM_PHANTOMS-1:0]                                 dut_phantom_free;
  logic     [      BUF_IDX_W-1:0]                                 dut_app_slot;
  logic     [         SLOT_W-1:0]                                 dut_close_slot;
  logic     [    NUM_STREAMS-1:0]                                 dut_release;
  logic     [    NUM_STREAMS-1:0][  BUF_IDX_W-1:0]                dut_release_slot;
  logic     [    NUM_STREAMS-1:0][  BUF_FLITS-1:0]                dut_ram_tag;
  logic                                                           dut_ack_push;
  logic                                                           dut_ack_push_tag;
  logic                                                           dut_ack_push_pool;
  logic     [      ACK_PTR_W-1:0]                                 dut_ack_wr_ptr;
  logic     [      ACK_PTR_W-1:0]                                 dut_ack_rd_ptr;
  logic     [    ACK_COUNT_W-1:0]                                 dut_ack_ram_count;
  logic                                                           dut_ack_read;
  logic                                                           dut_ack_pending;
  logic                                                           dut_ack_rd_tag;
  logic                                                           dut_ack_rd_pool;
  logic     [      ACK_DEPTH-1:0]                                 dut_ack_mem_tag;
  logic     [      ACK_DEPTH-1:0]                                 dut_ack_mem_pool;
  logic     [ACK_OUT_COUNT_W-1:0]                                 dut_ack_out_count;
  logic     [  ACK_OUT_PTR_W-1:0]                                 dut_ack_out_rd_ptr;
  logic     [  ACK_OUT_PTR_W-1:0]                                 dut_ack_out_wr_ptr;
  logic     [  ACK_OUT_DEPTH-1:0]                                 dut_ack_out_tag;
  logic     [  ACK_OUT_DEPTH-1:0]                                 dut_ack_out_pool;
  logic     [        FRESH_W-1:0]                                 dut_fresh;
  logic     [    NUM_STREAMS-1:0]                                 dut_recycled_pop;
  logic     [    NUM_STREAMS-1:0][    FRESH_W-1:0]                dut_recycled_count;
  logic     [    NUM_STREAMS-1:0][    FRESH_W-1:0]                dut_recycled_ram_count;
  logic     [    NUM_STREAMS-1:0]                                 dut_recycled_pending;
  logic     [    NUM_STREAMS-1:0][            1:0]                dut_recycled_out_count;
  logic     [    NUM_STREAMS-1:0][  BUF_IDX_W-1:0]                dut_recycled_out_head;
  logic     [    NUM_STREAMS-1:0][  BUF_IDX_W-1:0]                dut_recycled_out_tail;
  logic     [    NUM_STREAMS-1:0][  BUF_IDX_W-1:0]                dut_recycled_rd_ptr;
  logic     [    NUM_STREAMS-1:0][  BUF_IDX_W-1:0]                dut_recycled_wr_ptr;
  logic     [    NUM_STREAMS-1:0][  BUF_IDX_W-1:0]                dut_recycled_rd_data;
  logic     [    NUM_STREAMS-1:0][  BUF_FLITS-1:0][BUF_IDX_W-1:0] dut_recycled_mem;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  assign rst_n = !first_r;

  ingress_dut u_dut (
      .i_clk               (i_clk),
      .i_rst_n             (rst_n),
      .i_app_valid         (app_valid),
      .i_app_queue         (i_app_queue),
      .i_app_meta          (i_app_meta),
      .i_app_pool          (i_app_pool),
      .i_app_tag           (app_tag),
      .i_close_valid       (close_valid),
      .i_close_queue       (i_close_queue),
      .o_close_ready       (close_ready),
      .o_q_valid           (q_valid),
      .o_q_done            (q_done),
      .o_q_meta            (q_meta),
      .i_rd_req            (rd_req),
      .i_rd_vc             (i_rd_vc),
      .o_rd_valid          (rd_valid),
      .o_rd_meta           (rd_meta),
      .o_rd_tag            (rd_tag),
      .o_ack_valid         (ack_valid),
      .o_ack_tag           (ack_tag),
      .i_ack_ready         (i_ack_ready),
      .o_ret_valid         (ret_valid),
      .o_ret_vc            (ret_vc),
      .o_ret_pool          (ret_pool),
      .o_ack_ret_valid     (ack_ret_valid),
      .o_ack_ret_pool      (ack_ret_pool),
      .o_count             (dut_count),
      .o_head              (dut_head),
      .o_tail              (dut_tail),
      .o_head_meta         (dut_head_meta),
      .o_head_pool         (dut_head_pool),
      .o_link_slot         (dut_link_slot),
      .o_link_meta         (dut_link_meta),
      .o_link_pool         (dut_link_pool),
      .o_phantom_free      (dut_phantom_free),
      .o_app_slot          (dut_app_slot),
      .o_close_slot        (dut_close_slot),
      .o_release           (dut_release),
      .o_release_slot      (dut_release_slot),
      .o_ram_tag           (dut_ram_tag),
      .o_ack_push          (dut_ack_push),
      .o_ack_push_tag      (dut_ack_push_tag),
      .o_ack_push_pool     (dut_ack_push_pool),
      .o_ack_wr_ptr        (dut_ack_wr_ptr),
      .o_ack_rd_ptr        (dut_ack_rd_ptr),
      .o_ack_ram_count     (dut_ack_ram_count),
      .o_ack_read          (dut_ack_read),
      .o_ack_pending       (dut_ack_pending),
      .o_ack_rd_tag        (dut_ack_rd_tag),
      .o_ack_rd_pool       (dut_ack_rd_pool),
      .o_ack_mem_tag       (dut_ack_mem_tag),
      .o_ack_mem_pool      (dut_ack_mem_pool),
      .o_ack_out_count     (dut_ack_out_count),
      .o_ack_out_rd_ptr    (dut_ack_out_rd_ptr),
      .o_ack_out_wr_ptr    (dut_ack_out_wr_ptr),
      .o_ack_out_tag       (dut_ack_out_tag),
      .o_ack_out_pool      (dut_ack_out_pool),
      .o_fresh             (dut_fresh),
      .o_recycled_pop      (dut_recycled_pop),
      .o_recycled_count    (dut_recycled_count),
      .o_recycled_ram_count(dut_recycled_ram_count),
      .o_recycled_pending  (dut_recycled_pending),
      .o_recycled_out_count(dut_recycled_out_count),
      .o_recycled_out_head (dut_recycled_out_head),
      .o_recycled_out_tail (dut_recycled_out_tail),
      .o_recycled_rd_ptr   (dut_recycled_rd_ptr),
      .o_recycled_wr_ptr   (dut_recycled_wr_ptr),
      .o_recycled_rd_data  (dut_recycled_rd_data),
      .o_recycled_mem      (dut_recycled_mem)
  );

  // ghost queues: count and synthetic-tail marks per queue, real flits in total
  localparam int DEPTH = BUF_FLITS + NUM_PHANTOMS;
  logic     [ NUM_QUEUES-1:0][COUNT_W-1:0]           ghost_count_r;
  logic     [ NUM_QUEUES-1:0][  DEPTH-1:0]           ghost_synth_r;
  logic     [ NUM_QUEUES-1:0][  DEPTH-1:0]           ghost_pool_r;
  logic     [NUM_STREAMS-1:0]                        rd_pool;
  logic     [NUM_STREAMS-1:0][        1:0]           owed_count_r;
  logic     [NUM_STREAMS-1:0][        1:0]           owed_pool_r;
  logic     [NUM_STREAMS-1:0][        1:0][VC_W-1:0] owed_vc_r;
  logic                                              ack_owed_r;
  logic                                              ack_owed_pool_r;
  logic     [    COUNT_W-1:0]                        ghost_real_r;
  logic     [ NUM_QUEUES-1:0]                        ghost_rd;
  logic     [ NUM_QUEUES-1:0]                        ghost_close;
  logic     [ NUM_QUEUES-1:0]                        ghost_app;
  logic     [ NUM_QUEUES-1:0][COUNT_W-1:0]           ghost_base;
  logic     [NUM_STREAMS-1:0]                        engine_rd;
  logic     [NUM_STREAMS-1:0][QUEUE_W-1:0]           rd_queue;
  logic     [NUM_STREAMS-1:0]                        real_rd;
  logic                                              ack_rd;

  // the tagged flit: one flit chosen by the environment, tracked to its exit
  logic                                              tag_live_r;
  logic                                              tag_done_r;
  logic     [    QUEUE_W-1:0]                        tag_queue_r;
  logic     [    COUNT_W-1:0]                        tag_pos_r;
  rx_meta_t                                          tag_meta_r;
  logic                                              tag_push;
  logic                                              tag_take;
  logic     [NUM_STREAMS-1:0]                        tag_rd_r;
  logic                                              ack_pop;

  // the environment writes a flit or an ack only while the sender holds a
  // credit, counted from the credits the buffer returns, so that data flits
  // and ack records together never exceed the buffer, and an ack only into a
  // free record; it closes a queue only with a free phantom, reads only
  // non-empty queues, and never marks a written flit synthetic
  assign app_valid = i_app_valid && rst_n && !i_app_meta.err && 32'(i_app_queue) < NUM_QUEUES &&
      32'(ghost_real_r) + 32'(ghost_count_r[ACK_QUEUE]) + 32'(ack_owed_r) < BUF_FLITS &&
      (32'(i_app_queue) != ACK_QUEUE || 32'(ghost_count_r[ACK_QUEUE]) < ACK_DEPTH);
  assign close_valid = i_close_valid && rst_n && 32'(i_close_queue) < ACK_QUEUE;
  assign tag_push = app_valid && i_app_tag && !tag_live_r && !tag_done_r;
  assign app_tag = tag_push;

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      rd_req[s] = i_rd_req[s] && q_valid[i_rd_vc[s]][s] && rst_n;
    end
  end

  // an ack record leaves the queue when brg_e2e takes it
  assign ack_pop = ack_valid && i_ack_ready;
  assign ack_rd  = ack_pop;

  always_comb begin
    ghost_rd = '0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      engine_rd[s] = rd_req[s];
      rd_queue[s]  = QUEUE_W'(32'(i_rd_vc[s]) * NUM_STREAMS + s);
      real_rd[s]   = 1'b0;
      rd_pool[s]   = ghost_pool_r[rd_queue[s]][0];
      if (engine_rd[s]) begin
        ghost_rd[rd_queue[s]] = 1'b1;
        real_rd[s] = !ghost_synth_r[rd_queue[s]][0];
      end
    end
    if (ack_rd) begin
      ghost_rd[ACK_QUEUE] = 1'b1;
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      ghost_close[q] = close_valid && close_ready && 32'(i_close_queue) == q;
      ghost_app[q]   = app_valid && 32'(i_app_queue) == q;
      ghost_base[q]  = ghost_count_r[q] - COUNT_W'(ghost_rd[q]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      ghost_count_r <= '0;
      ghost_synth_r <= '0;
      ghost_real_r  <= '0;
      owed_count_r  <= '0;
      ack_owed_r    <= 1'b0;
    end else begin
      // the credit of an ack record, owed from its pop
      ack_owed_r <= ack_pop;
      if (ack_pop) begin
        ack_owed_pool_r <= ghost_pool_r[ACK_QUEUE][0];
      end
      // credits owed per read port, oldest first
      for (int s = 0; s < NUM_STREAMS; s++) begin
        logic [1:0] count;
        logic [1:0] pool;
        logic [1:0][VC_W-1:0] vc;
        count = owed_count_r[s];
        pool = owed_pool_r[s];
        vc = owed_vc_r[s];
        if (ret_valid[s] && count != '0) begin
          pool = pool >> 1;
          vc = vc >> VC_W;
          count = count - 1'b1;
        end
        if (real_rd[s] && count != 2'd3) begin
          pool[count[0]] = rd_pool[s];
          vc[count[0]] = VC_W'(i_rd_vc[s]);
          count = count + 1'b1;
        end
        owed_count_r[s] <= count;
        owed_pool_r[s] <= pool;
        owed_vc_r[s] <= vc;
      end
      for (int q = 0; q < NUM_QUEUES; q++) begin
        logic [DEPTH-1:0] synth;
        logic [DEPTH-1:0] pool;
        synth = ghost_rd[q] ? ghost_synth_r[q] >> 1 : ghost_synth_r[q];
        pool  = ghost_rd[q] ? ghost_pool_r[q] >> 1 : ghost_pool_r[q];
        if (ghost_close[q]) begin
          synth[ghost_base[q]] = 1'b1;
        end
        if (ghost_app[q]) begin
          synth[ghost_base[q]+COUNT_W'(ghost_close[q])] = 1'b0;
          pool[ghost_base[q]+COUNT_W'(ghost_close[q])]  = i_app_pool;
        end
        ghost_synth_r[q] <= synth;
        ghost_pool_r[q]  <= pool;
        ghost_count_r[q] <= ghost_base[q] + COUNT_W'(ghost_close[q]) + COUNT_W'(ghost_app[q]);
      end
      // the sender writes again only once the credit has come back
      ghost_real_r <= ghost_real_r + COUNT_W'(app_valid && 32'(i_app_queue) != ACK_QUEUE) -
          COUNT_W'(ret_valid[0]) - COUNT_W'(ret_valid[1]);

    end
  end

  assign tag_take = tag_live_r && tag_pos_r == '0 && ghost_rd[tag_queue_r];

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      tag_live_r <= 1'b0;
      tag_done_r <= 1'b0;
      tag_rd_r   <= '0;
    end else begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        tag_rd_r[s] <= tag_take && engine_rd[s] && rd_queue[s] == tag_queue_r;
      end
      if (tag_push) begin
        tag_live_r  <= 1'b1;
        tag_queue_r <= i_app_queue;
        tag_pos_r   <= ghost_base[i_app_queue] + COUNT_W'(ghost_close[i_app_queue]);
        tag_meta_r  <= i_app_meta;
      end else if (tag_take) begin
        tag_live_r <= 1'b0;
        tag_done_r <= 1'b1;
      end else if (tag_live_r && ghost_rd[tag_queue_r]) begin
        tag_pos_r <= tag_pos_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rst_n) begin
      // queue occupancy and heads as the ghost counts say
      for (int v = 0; v < NUM_DATA_VCS; v++) begin
        for (int s = 0; s < NUM_STREAMS; s++) begin
          assert (q_valid[v][s] == (ghost_count_r[v*NUM_STREAMS+s] != '0));
        end
      end

      // the tagged flit leaves once, by the read that reaches it, with its
      // descriptor, and returns one credit of its pool
      for (int s = 0; s < NUM_STREAMS; s++) begin
        // a synthetic tail reads no data
        if (rd_valid[s] && !rd_meta[s].err) begin
          assert (rd_tag[s] == tag_rd_r[s]);
        end
        if (tag_rd_r[s]) begin
          assert (rd_valid[s] && rd_meta[s] == tag_meta_r);
        end
        // every real flit returns its credit once, to its pool, within two
        // cycles; a synthetic tail returns none
        if (ret_valid[s]) begin
          assert (owed_count_r[s] != '0 && ret_pool[s] == owed_pool_r[s][0]
              && ret_vc[s] == owed_vc_r[s][0]);
        end
        assert (owed_count_r[s] <= 2'd2);
      end

      // ack records leave in order, the tagged one once, and each returns its
      // credit to its pool in the next cycle
      if (ack_pop) begin
        assert (ack_tag == (tag_take && 32'(tag_queue_r) == ACK_QUEUE));
      end
      assert (ack_ret_valid == ack_owed_r);
      if (ack_ret_valid) begin
        assert (ack_ret_pool == ack_owed_pool_r);
      end
    end
  end

  // Invariants of the unbounded proof, left out of the bounded one, where they
  // would only slow the solver.
  if (INVARIANTS) begin : g_invariants
    localparam int SUM_W = FRESH_W + 1;

    // The slot ghost keeps the slot at every queue position and, per slot, its
    // state, port and position. It follows the slots the buffer picks, so the
    // invariants below check the picks against the ghost's own bookkeeping.
    typedef enum logic [1:0] {
      SLOT_FREE,
      SLOT_QUEUED,
      SLOT_RELEASED,
      SLOT_RECYCLED
    } slot_state_e;

    logic        [NUM_LISTS-1:0][  DEPTH-1:0][SLOT_W-1:0] ghost_slot_r;
    slot_state_e [NUM_SLOTS-1:0]                          slot_state_r;
    logic        [NUM_SLOTS-1:0]                          slot_port_r;
    logic        [NUM_SLOTS-1:0][QUEUE_W-1:0]             slot_queue_r;
    logic        [NUM_SLOTS-1:0][COUNT_W-1:0]             slot_pos_r;
    logic        [NUM_LISTS-1:0]                          read_port;
    logic                                                 close_take;

    assign close_take = close_valid && close_ready;

    always_comb begin
      read_port = '0;
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (engine_rd[s]) begin
          read_port[rd_queue[s]] = 1'(s);
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!rst_n) begin
        slot_state_r <= {NUM_SLOTS{SLOT_FREE}};
      end else begin
        for (int q = 0; q < NUM_LISTS; q++) begin
          logic [DEPTH-1:0][SLOT_W-1:0] slot;
          slot = ghost_rd[q] ? ghost_slot_r[q] >> SLOT_W : ghost_slot_r[q];
          if (ghost_close[q]) begin
            slot[ghost_base[q]] = dut_close_slot;
          end
          if (ghost_app[q]) begin
            slot[ghost_base[q]+COUNT_W'(ghost_close[q])] = SLOT_W'(dut_app_slot);
          end
          ghost_slot_r[q] <= slot;
        end
        for (int i = 0; i < NUM_SLOTS; i++) begin
          slot_state_e state;
          logic port;
          logic [QUEUE_W-1:0] queue;
          logic [COUNT_W-1:0] pos;
          state = slot_state_r[i];
          port  = slot_port_r[i];
          queue = slot_queue_r[i];
          pos   = slot_pos_r[i];
          case (slot_state_r[i])
            SLOT_QUEUED: begin
              if (ghost_rd[queue] && pos == '0) begin
                state = (i < BUF_FLITS) ? SLOT_RELEASED : SLOT_FREE;
                port  = read_port[queue[LIST_W-1:0]];
              end else if (ghost_rd[queue]) begin
                pos = pos - 1'b1;
              end
            end
            SLOT_RELEASED: begin
              state = SLOT_RECYCLED;
              pos   = COUNT_W'(dut_recycled_count[port]) - COUNT_W'(dut_recycled_pop[port]);
            end
            SLOT_RECYCLED: begin
              if (dut_recycled_pop[port]) begin
                pos = pos - 1'b1;
              end
            end
            default: begin
            end
          endcase
          // the slot taken now, from the fresh range or the recycled head
          if (close_take && 32'(dut_close_slot) == i) begin
            state = SLOT_QUEUED;
            queue = i_close_queue;
            pos   = ghost_base[i_close_queue];
          end
          if (app_valid && 32'(i_app_queue) != ACK_QUEUE && 32'(dut_app_slot) == i) begin
            state = SLOT_QUEUED;
            queue = i_app_queue;
            pos   = ghost_base[i_app_queue] + COUNT_W'(ghost_close[i_app_queue]);
          end
          slot_state_r[i] <= state;
          slot_port_r[i]  <= port;
          slot_queue_r[i] <= queue;
          slot_pos_r[i]   <= pos;
        end
      end
    end

    // recycled-index queue entries in pop order, output stage first
    logic [NUM_STREAMS-1:0][BUF_FLITS-1:0][BUF_IDX_W-1:0] recycled_entry;

    always_comb begin
      for (int f = 0; f < NUM_STREAMS; f++) begin
        for (int i = 0; i < BUF_FLITS; i++) begin
          logic [1:0] out_count;
          logic pending;
          out_count = dut_recycled_out_count[f];
          pending   = dut_recycled_pending[f];
          if (i == 0 && out_count != '0) begin
            recycled_entry[f][i] = dut_recycled_out_head[f];
          end else if (i == 1 && out_count == 2'd2) begin
            recycled_entry[f][i] = dut_recycled_out_tail[f];
          end else if (pending && i == 32'(out_count)) begin
            recycled_entry[f][i] = dut_recycled_rd_data[f];
          end else begin
            recycled_entry[f][i] = dut_recycled_mem[f][dut_recycled_rd_ptr[f]+BUF_IDX_W'(i)
                -BUF_IDX_W'(out_count)-BUF_IDX_W'(pending)];
          end
        end
      end
    end

    // ack records in pop order: output queue, ram read in flight, ram, write
    // register; and the real slots held
    localparam int ACK_SUM_W = ACK_COUNT_W + 2;
    logic [ACK_DEPTH-1:0] ack_entry_tag;
    logic [ACK_DEPTH-1:0] ack_entry_pool;
    logic [ACK_SUM_W-1:0] ack_held;
    logic [COUNT_W:0] real_held;

    always_comb begin
      logic [ACK_SUM_W-1:0] out_count;
      logic [ACK_SUM_W-1:0] in_ram;
      logic [ACK_SUM_W-1:0] in_push;
      out_count = ACK_SUM_W'(dut_ack_out_count);
      in_ram = out_count + ACK_SUM_W'(dut_ack_pending);
      in_push = in_ram + ACK_SUM_W'(dut_ack_ram_count);
      ack_held = in_push + ACK_SUM_W'(dut_ack_push);
      for (int i = 0; i < ACK_DEPTH; i++) begin
        logic [ACK_SUM_W-1:0] index;
        index = '0;
        ack_entry_tag[i] = dut_ack_push_tag;
        ack_entry_pool[i] = dut_ack_push_pool;
        if (ACK_SUM_W'(i) < out_count) begin
          index = ACK_SUM_W'(dut_ack_out_rd_ptr) + ACK_SUM_W'(i);
          if (index >= ACK_SUM_W'(ACK_OUT_DEPTH)) begin
            index = index - ACK_SUM_W'(ACK_OUT_DEPTH);
          end
          ack_entry_tag[i]  = dut_ack_out_tag[index];
          ack_entry_pool[i] = dut_ack_out_pool[index];
        end else if (ACK_SUM_W'(i) < in_ram) begin
          ack_entry_tag[i]  = dut_ack_rd_tag;
          ack_entry_pool[i] = dut_ack_rd_pool;
        end else if (ACK_SUM_W'(i) < in_push) begin
          index = ACK_SUM_W'(dut_ack_rd_ptr) + ACK_SUM_W'(i) - in_ram;
          if (index >= ACK_SUM_W'(ACK_DEPTH)) begin
            index = index - ACK_SUM_W'(ACK_DEPTH);
          end
          ack_entry_tag[i]  = dut_ack_mem_tag[index];
          ack_entry_pool[i] = dut_ack_mem_pool[index];
        end
      end
      real_held = '0;
      for (int i = 0; i < BUF_FLITS; i++) begin
        if (slot_state_r[i] == SLOT_QUEUED || slot_state_r[i] == SLOT_RELEASED) begin
          real_held = real_held + 1'b1;
        end
      end
    end

    // invariants that make the properties inductive
    always_ff @(posedge i_clk) begin
      if (rst_n) begin
        // queue positions and slot owners
        for (int q = 0; q < NUM_LISTS; q++) begin
          assert (dut_count[q] == ghost_count_r[q]);
          assert (32'(ghost_count_r[q]) <= DEPTH);
          for (int p = 0; p < DEPTH; p++) begin
            if (p < 32'(ghost_count_r[q])) begin
              assert (32'(ghost_slot_r[q][p]) < NUM_SLOTS);
              assert (slot_state_r[ghost_slot_r[q][p]] == SLOT_QUEUED
                  && 32'(slot_queue_r[ghost_slot_r[q][p]]) == q
                  && 32'(slot_pos_r[ghost_slot_r[q][p]]) == p);
              assert ((32'(ghost_slot_r[q][p]) >= BUF_FLITS) == ghost_synth_r[q][p]);
            end
          end
          // head and tail registers and the head descriptor
          if (ghost_count_r[q] != '0) begin
            assert (dut_head[q] == ghost_slot_r[q][0]);
            assert (dut_tail[q] == ghost_slot_r[q][ghost_count_r[q]-1'b1]);
            assert (dut_head_meta[q].err == ghost_synth_r[q][0]);
            if (!ghost_synth_r[q][0]) begin
              assert (dut_head_pool[q] == ghost_pool_r[q][0]);
            end
          end
        end

        for (int i = 0; i < NUM_SLOTS; i++) begin
          if (slot_state_r[i] == SLOT_QUEUED) begin
            assert (32'(slot_queue_r[i]) < NUM_LISTS
                && slot_pos_r[i] < ghost_count_r[slot_queue_r[i]]
                && 32'(ghost_slot_r[slot_queue_r[i]][slot_pos_r[i]]) == i);
            // the link to the successor and its descriptor
            if (slot_pos_r[i] + 1'b1 < ghost_count_r[slot_queue_r[i]]) begin
              assert (dut_link_slot[i] == ghost_slot_r[slot_queue_r[i]][slot_pos_r[i]+1'b1]);
              assert (dut_link_meta[i].err == ghost_synth_r[slot_queue_r[i]][slot_pos_r[i]+1'b1]);
              if (!ghost_synth_r[slot_queue_r[i]][slot_pos_r[i]+1'b1]) begin
                assert (dut_link_pool[i] == ghost_pool_r[slot_queue_r[i]][slot_pos_r[i]+1'b1]);
              end
            end
          end
          if (i >= BUF_FLITS) begin
            assert (slot_state_r[i] == SLOT_FREE || slot_state_r[i] == SLOT_QUEUED);
            assert ((slot_state_r[i] == SLOT_FREE) == dut_phantom_free[i-BUF_FLITS]);
          end
        end

        // free real slots, each in one place
        assert (32'(dut_fresh) <= BUF_FLITS);
        for (int i = 0; i < BUF_FLITS; i++) begin
          assert ((slot_state_r[i] == SLOT_FREE) == (i >= 32'(dut_fresh)));
          for (int f = 0; f < NUM_STREAMS; f++) begin
            assert ((slot_state_r[i] == SLOT_RELEASED && slot_port_r[i] == 1'(f))
                == (dut_release[f] && 32'(dut_release_slot[f]) == i));
          end
          if (slot_state_r[i] == SLOT_RECYCLED) begin
            assert (slot_pos_r[i] < COUNT_W'(dut_recycled_count[slot_port_r[i]])
                && 32'(recycled_entry[slot_port_r[i]][slot_pos_r[i][BUF_IDX_W-1:0]]) == i);
          end
        end
        for (int f = 0; f < NUM_STREAMS; f++) begin
          assert (32'(dut_recycled_count[f]) <= BUF_FLITS);
          assert (SUM_W'(dut_recycled_count[f]) == SUM_W'(dut_recycled_ram_count[f])
              + SUM_W'(dut_recycled_pending[f]) + SUM_W'(dut_recycled_out_count[f]));
          assert (32'(dut_recycled_out_count[f]) + 32'(dut_recycled_pending[f]) <= 2);
          if (dut_recycled_ram_count[f] != '0) begin
            assert (32'(dut_recycled_out_count[f]) + 32'(dut_recycled_pending[f]) == 2);
          end
          if (dut_recycled_count[f] != '0) begin
            assert (dut_recycled_out_count[f] != '0);
          end
          assert (dut_recycled_wr_ptr[f] == dut_recycled_rd_ptr[f]
              + BUF_IDX_W'(dut_recycled_ram_count[f]));
          for (int i = 0; i < BUF_FLITS; i++) begin
            if (i < 32'(dut_recycled_count[f])) begin
              assert (slot_state_r[recycled_entry[f][i]] == SLOT_RECYCLED
                  && slot_port_r[recycled_entry[f][i]] == 1'(f)
                  && 32'(slot_pos_r[recycled_entry[f][i]]) == i);
            end
          end
        end

        // owed credits and the count of real flits
        for (int s = 0; s < NUM_STREAMS; s++) begin
          assert (owed_count_r[s] == 2'(ret_valid[s]) && ret_valid[s] == dut_release[s]);
        end
        assert (COUNT_W'(ghost_real_r) == COUNT_W'(real_held));

        // tagged flit position, descriptor and ram bit
        if (tag_live_r) begin
          assert (!tag_done_r && 32'(tag_queue_r) < NUM_QUEUES
              && tag_pos_r < ghost_count_r[tag_queue_r]
              && !ghost_synth_r[tag_queue_r][tag_pos_r]);
          if (32'(tag_queue_r) == ACK_QUEUE) begin
          end else if (tag_pos_r == '0) begin
            assert (dut_head_meta[tag_queue_r[LIST_W-1:0]] == tag_meta_r);
          end else begin
            assert (dut_link_meta[ghost_slot_r[tag_queue_r[LIST_W-1:0]][tag_pos_r-1'b1]] == tag_meta_r);
          end
        end
        for (int i = 0; i < BUF_FLITS; i++) begin
          if (slot_state_r[i] == SLOT_QUEUED) begin
            for (int s = 0; s < NUM_STREAMS; s++) begin
              assert (dut_ram_tag[s][i] == (tag_live_r && slot_queue_r[i] == tag_queue_r
                  && slot_pos_r[i] == tag_pos_r));
            end
          end
        end

        // ack records against the ghost queue, in pop order
        assert (32'(ghost_count_r[ACK_QUEUE]) <= ACK_DEPTH);
        assert (ack_held == ACK_SUM_W'(ghost_count_r[ACK_QUEUE]));
        assert (32'(dut_ack_wr_ptr) < ACK_DEPTH && 32'(dut_ack_rd_ptr) < ACK_DEPTH);
        if (32'(dut_ack_rd_ptr) + 32'(dut_ack_ram_count) >= ACK_DEPTH) begin
          assert (32'(dut_ack_wr_ptr) == 32'(dut_ack_rd_ptr) + 32'(dut_ack_ram_count) - ACK_DEPTH);
        end else begin
          assert (32'(dut_ack_wr_ptr) == 32'(dut_ack_rd_ptr) + 32'(dut_ack_ram_count));
        end
        assert (32'(dut_ack_out_count) + 32'(dut_ack_pending) <= ACK_OUT_DEPTH);
        if (dut_ack_read) begin
          assert (dut_ack_ram_count != '0 &&
              32'(dut_ack_out_count) + 32'(dut_ack_pending) < ACK_OUT_DEPTH);
        end
        assert (32'(dut_ack_out_rd_ptr) < ACK_OUT_DEPTH && 32'(dut_ack_out_wr_ptr) < ACK_OUT_DEPTH);
        if (32'(dut_ack_out_rd_ptr) + 32'(dut_ack_out_count) >= ACK_OUT_DEPTH) begin
          assert (32'(dut_ack_out_wr_ptr) ==
              32'(dut_ack_out_rd_ptr) + 32'(dut_ack_out_count) - ACK_OUT_DEPTH);
        end else begin
          assert (32'(dut_ack_out_wr_ptr) == 32'(dut_ack_out_rd_ptr) + 32'(dut_ack_out_count));
        end
        for (int i = 0; i < ACK_DEPTH; i++) begin
          if (i < 32'(ghost_count_r[ACK_QUEUE])) begin
            assert (!ghost_synth_r[ACK_QUEUE][i]);
            assert (ack_entry_pool[i] == ghost_pool_r[ACK_QUEUE][i]);
            assert (ack_entry_tag[i] == (tag_live_r && 32'(tag_queue_r) == ACK_QUEUE
                && 32'(tag_pos_r) == i));
          end
        end
      end
    end

    // reachability at the induction size
    always_ff @(posedge i_clk) begin
      if (rst_n) begin
        cover (tag_rd_r != '0);
        cover (ack_pop && ack_tag);
        cover (dut_ack_read);
        cover (dut_recycled_ram_count[0] != '0);
        cover (!close_ready && ghost_real_r == COUNT_W'(BUF_FLITS));
      end
    end
  end

endmodule
