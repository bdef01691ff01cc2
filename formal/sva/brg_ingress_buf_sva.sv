module brg_ingress_buf_sva
  import brg_pkg::*;
  import brg_rx_pkg::*;
#(
    parameter int BUF_FLITS = brg_pkg::INGRESS_FLITS,
    parameter int NUM_PHANTOMS = 4 * brg_pkg::NUM_DATA_VCS,
    parameter int NUM_QUEUES = NUM_DATA_VCS * NUM_STREAMS + 1,
    parameter int QUEUE_W = $clog2(NUM_QUEUES)
) (
    input logic                                         i_clk,
    input logic                                         i_rst_n,
    input logic                                         i_app_valid,
    input logic     [     QUEUE_W-1:0]                  i_app_queue,
    input logic                                         i_app_pool,
    input logic     [      FLIT_W-1:0]                  i_app_data,
    input logic                                         i_close_valid,
    input logic     [     QUEUE_W-1:0]                  i_close_queue,
    input logic                                         o_close_ready,
    input logic     [NUM_DATA_VCS-1:0][NUM_STREAMS-1:0] o_q_valid,
    input logic     [ NUM_STREAMS-1:0]                  i_rd_req,
    input logic     [ NUM_STREAMS-1:0][      DVC_W-1:0] i_rd_vc,
    input logic     [ NUM_STREAMS-1:0]                  o_rd_valid,
    input rx_meta_t [ NUM_STREAMS-1:0]                  o_rd_meta,
    input logic     [ NUM_STREAMS-1:0][     FLIT_W-1:0] o_rd_data,
    input logic     [ NUM_STREAMS-1:0]                  o_ret_valid,
    input logic     [ NUM_STREAMS-1:0][       VC_W-1:0] o_ret_vc,
    input logic     [ NUM_STREAMS-1:0]                  o_ret_pool,
    input logic                                         o_ack_valid,
    input ack_t                                         o_ack,
    input logic                                         i_ack_ready,
    input logic                                         o_ack_ret_valid,
    input logic                                         o_ack_ret_pool
);

  localparam int DEPTH = BUF_FLITS + NUM_PHANTOMS;
  localparam int IDX_W = $clog2(DEPTH);
  localparam int ACK_QUEUE = NUM_QUEUES - 1;
  localparam int SIG_W = 32;
  localparam int ACK_FIELDS_W = 2 * NID_W + 4 + ACK_PAIRS * $bits(ack_pair_t);

  // ghost queues: a signature of every flit's data, its pool, and whether it is
  // a synthetic tail
  logic [      SIG_W-1:0]              sig_r       [NUM_QUEUES] [DEPTH];
  logic                                pool_r      [NUM_QUEUES] [DEPTH];
  logic                                synth_r     [NUM_QUEUES] [DEPTH];
  logic [      IDX_W-1:0]              head_r      [NUM_QUEUES];
  logic [      IDX_W-1:0]              tail_r      [NUM_QUEUES];
  logic [        IDX_W:0]              count_r     [NUM_QUEUES];

  logic [NUM_STREAMS-1:0]              engine_rd;
  logic [NUM_STREAMS-1:0][QUEUE_W-1:0] rd_queue;
  logic [NUM_STREAMS-1:0]              rd_real;
  logic [NUM_STREAMS-1:0]              rd_pool;
  logic [NUM_STREAMS-1:0][  SIG_W-1:0] rd_sig;
  logic                                ack_rd;
  logic [NUM_STREAMS-1:0][  SIG_W-1:0] out_sig;
  logic [NUM_STREAMS-1:0]              check_r;
  logic [NUM_STREAMS-1:0][  SIG_W-1:0] check_sig_r;
  logic [      SIG_W-1:0]              app_sig;
  logic [      SIG_W-1:0]              ack_sig;

  // credits owed per read port, oldest first, with pool and VC
  localparam int OWED_DEPTH = 4;
  localparam int OWED_LAG = 2;
  logic [NUM_STREAMS-1:0][2:0] owed_count_r;
  logic [NUM_STREAMS-1:0][OWED_DEPTH-1:0] owed_pool_r;
  logic [NUM_STREAMS-1:0][OWED_DEPTH-1:0][VC_W-1:0] owed_vc_r;

  // credits owed by the ack record queue, returned in the cycle after the pop
  logic [1:0] ack_owed_count_r;
  logic [1:0] ack_owed_pool_r;

  function automatic logic [SIG_W-1:0] signature(logic [FLIT_W-1:0] data);
    logic [SIG_W-1:0] sig;
    sig = '0;
    for (int i = 0; i < FLIT_W / SIG_W; i++) begin
      sig = {sig[SIG_W-2:0], sig[SIG_W-1]} ^ data[i*SIG_W+:SIG_W];
    end
    return sig;
  endfunction

  // an ack record leaves the queue when brg_e2e takes it; its reserved bits
  // are not kept
  assign ack_rd = o_ack_valid && i_ack_ready;
  assign ack_sig = signature(FLIT_W'(o_ack));
  assign app_sig = (32'(i_app_queue) == ACK_QUEUE) ? signature(
      FLIT_W'(i_app_data[ACK_FIELDS_W-1:0])
  ) : signature(
      i_app_data
  );

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      engine_rd[s] = i_rd_req[s];
      rd_queue[s] = QUEUE_W'(32'(i_rd_vc[s]) * NUM_STREAMS + s);
      rd_real[s] = engine_rd[s] && !synth_r[rd_queue[s]][head_r[rd_queue[s]]];
      rd_pool[s] = pool_r[rd_queue[s]][head_r[rd_queue[s]]];
      rd_sig[s] = sig_r[rd_queue[s]][head_r[rd_queue[s]]];
      out_sig[s] = signature(o_rd_data[s]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        head_r[q]  <= '0;
        tail_r[q]  <= '0;
        count_r[q] <= '0;
      end
      check_r <= '0;
      owed_count_r <= '0;
      ack_owed_count_r <= '0;
    end else begin
      begin
        logic [1:0] count;
        logic [1:0] pool;
        count = ack_owed_count_r;
        pool  = ack_owed_pool_r;
        if (o_ack_ret_valid && count != '0) begin
          pool  = pool >> 1;
          count = count - 1'b1;
        end
        if (ack_rd && count != 2'd3) begin
          pool[count[0]] = pool_r[ACK_QUEUE][head_r[ACK_QUEUE]];
          count = count + 1'b1;
        end
        ack_owed_count_r <= count;
        ack_owed_pool_r  <= pool;
      end
      for (int s = 0; s < NUM_STREAMS; s++) begin
        logic [2:0] count;
        logic [OWED_DEPTH-1:0] pool;
        logic [OWED_DEPTH-1:0][VC_W-1:0] vc;
        count = owed_count_r[s];
        pool = owed_pool_r[s];
        vc = owed_vc_r[s];
        if (o_ret_valid[s] && count != '0) begin
          pool = pool >> 1;
          vc = vc >> VC_W;
          count = count - 1'b1;
        end
        if (rd_real[s] && 32'(count) < OWED_DEPTH) begin
          pool[count[1:0]] = rd_pool[s];
          vc[count[1:0]] = VC_W'(i_rd_vc[s]);
          count = count + 1'b1;
        end
        owed_count_r[s] <= count;
        owed_pool_r[s] <= pool;
        owed_vc_r[s] <= vc;
      end
      for (int q = 0; q < NUM_QUEUES; q++) begin
        logic [IDX_W-1:0] tail;
        logic [IDX_W:0] count;
        logic rd;
        tail = tail_r[q];
        count = count_r[q];
        rd = (q == ACK_QUEUE) ? ack_rd : 1'b0;
        for (int s = 0; s < NUM_STREAMS; s++) begin
          if (engine_rd[s] && 32'(rd_queue[s]) == q) begin
            rd = 1'b1;
          end
        end
        if (rd) begin
          head_r[q] <= (32'(head_r[q]) == DEPTH - 1) ? '0 : head_r[q] + 1'b1;
          count = count - 1'b1;
        end
        // a synthetic tail goes ahead of a flit appended to the same queue
        if (i_close_valid && o_close_ready && 32'(i_close_queue) == q) begin
          synth_r[q][tail] <= 1'b1;
          tail  = (32'(tail) == DEPTH - 1) ? '0 : tail + 1'b1;
          count = count + 1'b1;
        end
        if (i_app_valid && 32'(i_app_queue) == q) begin
          synth_r[q][tail] <= 1'b0;
          sig_r[q][tail]   <= app_sig;
          pool_r[q][tail]  <= i_app_pool;
          tail  = (32'(tail) == DEPTH - 1) ? '0 : tail + 1'b1;
          count = count + 1'b1;
        end
        tail_r[q]  <= tail;
        count_r[q] <= count;
      end
      for (int s = 0; s < NUM_STREAMS; s++) begin
        check_r[s] <= engine_rd[s] && rd_real[s];
        check_sig_r[s] <= rd_sig[s];
      end
    end
  end

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_stream
    // every flit leaves once, in order and unchanged, one cycle after its read
    a_read_data :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        engine_rd[s] && rd_real[s] |=> o_rd_valid[s] && !o_rd_meta[s].err
        && out_sig[s] == check_sig_r[s])
    else $error("brg_ingress_buf_sva: stream %0d read a flit out of order or changed", s);

    a_read_only_queued :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        engine_rd[s] |-> count_r[rd_queue[s]] != '0)
    else $error("brg_ingress_buf_sva: stream %0d read an empty queue", s);

    // a flit that left returns its credit once, to its pool, within two
    // cycles; a synthetic tail returns none
    a_credit_owed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_ret_valid[s] |-> owed_count_r[s] != '0)
    else $error("brg_ingress_buf_sva: stream %0d returned a credit it does not owe", s);

    a_credit_pool :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_ret_valid[s] |-> o_ret_pool[s] == owed_pool_r[s][0] && o_ret_vc[s] == owed_vc_r[s][0])
    else $error("brg_ingress_buf_sva: stream %0d credit returned to the wrong pool", s);

    a_credit_lag :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(owed_count_r[s]) <= OWED_LAG)
    else $error("brg_ingress_buf_sva: stream %0d holds %0d credits back", s, owed_count_r[s]);
  end

  // every ack record leaves once, in order, with the fields of its flit, and
  // returns its credit to its pool in the next cycle
  a_ack_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ack_rd |-> count_r[ACK_QUEUE] != '0 && ack_sig == sig_r[ACK_QUEUE][head_r[ACK_QUEUE]])
  else $error("brg_ingress_buf_sva: ack record out of order or changed");

  a_ack_credit_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ack_ret_valid |-> ack_owed_count_r != '0 && o_ack_ret_pool == ack_owed_pool_r[0])
  else $error("brg_ingress_buf_sva: ack credit returned that is not owed or to the wrong pool");

  a_ack_credit_lag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ack_owed_count_r <= 2'd1 && (ack_owed_count_r == '0 || o_ack_ret_valid))
  else $error("brg_ingress_buf_sva: ack credit held back");

  for (genvar v = 0; v < NUM_DATA_VCS; v++) begin : g_vc
    for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_queue
      a_queue_valid :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          o_q_valid[v][s] == (count_r[v*NUM_STREAMS+s] != '0))
      else $error("brg_ingress_buf_sva: queue %0d of stream %0d lost or gained a flit", v, s);
    end
  end

endmodule

bind brg_ingress_buf brg_ingress_buf_sva #(
    .BUF_FLITS   (BUF_FLITS),
    .NUM_PHANTOMS(NUM_PHANTOMS)
) u_ingress_buf_sva (.*);
