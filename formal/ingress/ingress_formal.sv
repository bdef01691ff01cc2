module ingress_formal
  import brg_pkg::*;
  import brg_rx_pkg::*;
#(
    localparam int BUF_FLITS = 8,
    localparam int NUM_PHANTOMS = 4 * NUM_DATA_VCS,
    localparam int NUM_QUEUES = NUM_DATA_VCS * NUM_STREAMS + 1,
    localparam int QUEUE_W = $clog2(NUM_QUEUES),
    localparam int ACK_QUEUE = NUM_QUEUES - 1,
    localparam int COUNT_W = $clog2(BUF_FLITS + NUM_PHANTOMS + 1)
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

  logic                                         first_r = 1'b1;
  logic                                         rst_n;
  logic                                         app_valid;
  logic                                         app_tag;
  logic                                         close_valid;
  logic                                         close_ready;
  logic     [NUM_DATA_VCS-1:0][NUM_STREAMS-1:0] q_valid;
  logic     [NUM_DATA_VCS-1:0][NUM_STREAMS-1:0] q_done;
  rx_meta_t [NUM_DATA_VCS-1:0][NUM_STREAMS-1:0] q_meta;
  logic     [ NUM_STREAMS-1:0]                  rd_req;
  logic     [ NUM_STREAMS-1:0]                  rd_grant;
  logic     [ NUM_STREAMS-1:0]                  rd_valid;
  rx_meta_t [ NUM_STREAMS-1:0]                  rd_meta;
  logic     [ NUM_STREAMS-1:0]                  rd_tag;
  logic                                         ack_valid;
  logic                                         ack_tag;
  logic     [ NUM_STREAMS-1:0]                  ret_valid;
  logic     [ NUM_STREAMS-1:0][       VC_W-1:0] ret_vc;
  logic     [ NUM_STREAMS-1:0]                  ret_pool;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  assign rst_n = !first_r;

  ingress_dut u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .i_app_valid  (app_valid),
      .i_app_queue  (i_app_queue),
      .i_app_meta   (i_app_meta),
      .i_app_pool   (i_app_pool),
      .i_app_tag    (app_tag),
      .i_close_valid(close_valid),
      .i_close_queue(i_close_queue),
      .o_close_ready(close_ready),
      .o_q_valid    (q_valid),
      .o_q_done     (q_done),
      .o_q_meta     (q_meta),
      .i_rd_req     (rd_req),
      .i_rd_vc      (i_rd_vc),
      .o_rd_grant   (rd_grant),
      .o_rd_valid   (rd_valid),
      .o_rd_meta    (rd_meta),
      .o_rd_tag     (rd_tag),
      .o_ack_valid  (ack_valid),
      .o_ack_tag    (ack_tag),
      .i_ack_ready  (i_ack_ready),
      .o_ret_valid  (ret_valid),
      .o_ret_vc     (ret_vc),
      .o_ret_pool   (ret_pool)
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
  logic                                              tag_in_ack_r;
  logic                                              ack_pop;

  // the environment writes a flit only into a free slot (the credit bound),
  // closes a queue only with a free phantom, reads only non-empty queues, and
  // never marks a written flit synthetic
  assign app_valid = i_app_valid && rst_n && ghost_real_r < COUNT_W'(BUF_FLITS) && !i_app_meta.err
      && 32'(i_app_queue) < NUM_QUEUES;
  assign close_valid = i_close_valid && rst_n && 32'(i_close_queue) < ACK_QUEUE;
  assign tag_push = app_valid && i_app_tag && !tag_live_r && !tag_done_r;
  assign app_tag = tag_push;

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      rd_req[s] = i_rd_req[s] && q_valid[i_rd_vc[s]][s] && rst_n;
    end
  end

  // the ack queue reads on the port whose grant it takes
  assign ack_rd  = rd_grant != '1;
  assign ack_pop = ack_valid && i_ack_ready;

  always_comb begin
    ghost_rd = '0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      engine_rd[s] = rd_req[s] && rd_grant[s];
      rd_queue[s]  = QUEUE_W'(32'(i_rd_vc[s]) * NUM_STREAMS + s);
      real_rd[s]   = 1'b0;
      rd_pool[s]   = ghost_pool_r[rd_queue[s]][0];
      if (engine_rd[s]) begin
        ghost_rd[rd_queue[s]] = 1'b1;
        real_rd[s] = !ghost_synth_r[rd_queue[s]][0];
      end
      if (!rd_grant[s]) begin
        real_rd[s] = 1'b1;
        rd_pool[s] = ghost_pool_r[ACK_QUEUE][0];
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
    end else begin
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
          vc[count[0]] = rd_grant[s] ? VC_W'(i_rd_vc[s]) : VC_ACK;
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
      ghost_real_r <= ghost_real_r + COUNT_W'(app_valid) - COUNT_W'(ret_valid[0]) - COUNT_W'(ret_valid[1]);

    end
  end

  assign tag_take = tag_live_r && tag_pos_r == '0 && ghost_rd[tag_queue_r];

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      tag_live_r   <= 1'b0;
      tag_done_r   <= 1'b0;
      tag_rd_r     <= '0;
      tag_in_ack_r <= 1'b0;
    end else begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        tag_rd_r[s] <= tag_take && engine_rd[s] && rd_queue[s] == tag_queue_r;
      end
      if (tag_take && 32'(tag_queue_r) == ACK_QUEUE) begin
        tag_in_ack_r <= 1'b1;
      end else if (ack_pop && ack_tag) begin
        tag_in_ack_r <= 1'b0;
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

      // ack flits leave in order through the output queue, the tagged one once
      if (ack_pop && ack_tag) begin
        assert (tag_in_ack_r);
      end
    end
  end

endmodule
