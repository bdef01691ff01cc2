module brg_ingress_buf
  import brg_pkg::*;
  import brg_rx_pkg::*;
#(
    parameter int BUF_FLITS = brg_pkg::INGRESS_FLITS,
    parameter int NUM_PHANTOMS = 4 * brg_pkg::NUM_DATA_VCS,
    parameter int ACK_OUT_DEPTH = 3,
    parameter int VC_RESERVE = brg_pkg::INGRESS_VC_RESERVE,
    localparam int NUM_QUEUES = NUM_DATA_VCS * NUM_STREAMS + 1,
    localparam int QUEUE_W = $clog2(NUM_QUEUES)
) (
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    // flit append
    input  logic                                         i_app_valid,
    input  logic     [     QUEUE_W-1:0]                  i_app_queue,
    input  rx_meta_t                                     i_app_meta,
    input  logic                                         i_app_pool,
    input  logic     [      FLIT_W-1:0]                  i_app_data,
    // synthetic tail append, ahead of a flit append to the same queue
    input  logic                                         i_close_valid,
    input  logic     [     QUEUE_W-1:0]                  i_close_queue,
    output logic                                         o_close_ready,
    // queue heads for brg_eject
    output logic     [NUM_DATA_VCS-1:0][NUM_STREAMS-1:0] o_q_valid,
    output logic     [NUM_DATA_VCS-1:0][NUM_STREAMS-1:0] o_q_done,
    output rx_meta_t [NUM_DATA_VCS-1:0][NUM_STREAMS-1:0] o_q_meta,
    output logic     [ NUM_STREAMS-1:0]                  o_q_below_reserve,
    // read ports, one per stream
    input  logic     [ NUM_STREAMS-1:0]                  i_rd_req,
    input  logic     [ NUM_STREAMS-1:0][      DVC_W-1:0] i_rd_vc,
    output logic     [ NUM_STREAMS-1:0]                  o_rd_grant,
    output logic     [ NUM_STREAMS-1:0]                  o_rd_valid,
    output rx_meta_t [ NUM_STREAMS-1:0]                  o_rd_meta,
    output logic     [ NUM_STREAMS-1:0][     FLIT_W-1:0] o_rd_data,
    // ack flits for brg_e2e
    output logic                                         o_ack_valid,
    output ack_t                                         o_ack,
    input  logic                                         i_ack_ready,
    // flits that held a credit left the buffer, one per read port
    output logic     [ NUM_STREAMS-1:0]                  o_ret_valid,
    output logic     [ NUM_STREAMS-1:0][       VC_W-1:0] o_ret_vc,
    output logic     [ NUM_STREAMS-1:0]                  o_ret_pool
);

  localparam int NUM_SLOTS = BUF_FLITS + NUM_PHANTOMS;
  localparam int SLOT_W = $clog2(NUM_SLOTS);
  localparam int BUF_IDX_W = $clog2(BUF_FLITS);
  localparam int PHANTOM_IDX_W = (NUM_PHANTOMS > 1) ? $clog2(NUM_PHANTOMS) : 1;
  localparam int COUNT_W = $clog2(NUM_SLOTS + 1);
  localparam int ACK_COUNT_W = $clog2(ACK_OUT_DEPTH + 1);
  localparam int ACK_USED_W = ACK_COUNT_W + 1;
  localparam int FREE_COUNT_W = $clog2(BUF_FLITS + 1);
  localparam int ACK_QUEUE = NUM_QUEUES - 1;
  localparam int RSP_QUEUE_BASE = 32'(DVC_RSP) * NUM_STREAMS;
  localparam logic [SLOT_W-1:0] FIRST_PHANTOM = SLOT_W'(BUF_FLITS);

  typedef struct packed {
    rx_meta_t meta;
    logic     pool;
  } info_t;

  localparam info_t PHANTOM_INFO = '{
      meta: '{head: 1'b0, tail: 1'b1, err: 1'b1, msg: 1'b0, ticket: '0},
      pool: 1'b0
  };

  // queue state
  logic [NUM_QUEUES-1:0][COUNT_W-1:0] count_r;
  logic [NUM_QUEUES-1:0][COUNT_W-1:0] count_nxt;
  logic [NUM_QUEUES-1:0][COUNT_W-1:0] tails_r;
  logic [NUM_QUEUES-1:0][COUNT_W-1:0] tails_nxt;
  logic [NUM_QUEUES-1:0][SLOT_W-1:0] head_r;
  logic [NUM_QUEUES-1:0][SLOT_W-1:0] head_nxt;
  info_t [NUM_QUEUES-1:0] head_info_r;
  info_t [NUM_QUEUES-1:0] head_info_nxt;
  logic [NUM_QUEUES-1:0][SLOT_W-1:0] tail_r;
  logic [NUM_QUEUES-1:0][SLOT_W-1:0] tail_nxt;
  logic [NUM_QUEUES-1:0][SLOT_W-1:0] succ_slot;
  info_t [NUM_QUEUES-1:0] succ_info;
  logic [NUM_QUEUES-1:0] queue_rd;

  // links, each slot holds the slot and descriptor of its successor
  logic [SLOT_W-1:0] link_slot_r[NUM_SLOTS];
  info_t link_info_r[NUM_SLOTS];
  logic link_close_we;
  logic [SLOT_W-1:0] link_close_addr;
  logic link_app_we;
  logic [SLOT_W-1:0] link_app_addr;

  // slot pools
  logic slot_avail;
  logic [BUF_IDX_W-1:0] slot_idx;
  logic [NUM_STREAMS-1:0] slot_free_r;
  logic [NUM_STREAMS-1:0][BUF_IDX_W-1:0] slot_free_idx_r;
  logic [FREE_COUNT_W-1:0] slot_free_count;
  logic [NUM_PHANTOMS-1:0] phantom_free_r;
  logic [NUM_PHANTOMS-1:0] phantom_free_nxt;
  logic phantom_avail;
  logic [PHANTOM_IDX_W-1:0] phantom_idx;
  logic close_fire;
  logic [SLOT_W-1:0] app_slot;
  logic [SLOT_W-1:0] close_slot;
  info_t app_info;
  logic same_queue;

  // read side
  logic ack_read;
  logic ack_read_nxt;
  logic ack_queue_busy_nxt;
  logic [ACK_USED_W-1:0] ack_used_nxt;
  logic [NUM_STREAMS-1:0] ack_on_r;
  logic [NUM_STREAMS-1:0] ack_on_nxt;
  logic [NUM_STREAMS-1:0] grant_r;
  logic [STREAM_W-1:0] ack_port_base_nxt;
  logic [STREAM_W-1:0] ack_port_nxt;
  logic [STREAM_W-1:0] ack_port_r;
  logic [STREAM_W-1:0] ack_port;
  logic [STREAM_W-1:0] ack_data_port_r;
  logic [ACK_COUNT_W-1:0] ack_count;
  logic ack_inflight_r;
  logic ack_push_ready;
  logic [NUM_STREAMS-1:0] ack_on;
  logic [NUM_STREAMS-1:0] engine_read;
  logic [NUM_STREAMS-1:0] rd_fire;
  logic [NUM_STREAMS-1:0][QUEUE_W-1:0] rd_queue;
  logic [NUM_STREAMS-1:0][SLOT_W-1:0] rd_slot;
  info_t [NUM_STREAMS-1:0] rd_info;
  logic [NUM_STREAMS-1:0] rd_real;
  logic [NUM_STREAMS-1:0] rd_valid_r;
  rx_meta_t [NUM_STREAMS-1:0] rd_meta_r;
  logic [NUM_STREAMS-1:0][FLIT_W-1:0] ram_rd_data;

  // slot allocation
  assign app_slot = SLOT_W'(slot_idx);
  assign close_slot = FIRST_PHANTOM + SLOT_W'(phantom_idx);
  assign close_fire = i_close_valid && phantom_avail;
  assign o_close_ready = phantom_avail;
  assign app_info = '{meta: i_app_meta, pool: i_app_pool};
  assign same_queue = close_fire && i_app_valid && (i_close_queue == i_app_queue);

  brg_ingress_slots #(
      .DEPTH    (BUF_FLITS),
      .NUM_FREES(NUM_STREAMS)
  ) u_slots (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .o_alloc_valid(slot_avail),
      .o_alloc_idx  (slot_idx),
      .i_alloc      (i_app_valid),
      .i_free       (slot_free_r),
      .i_free_idx   (slot_free_idx_r),
      .o_free_count (slot_free_count)
  );

  // phantom slots: lowest free one, freed by either read port
  assign phantom_avail = (phantom_free_r != '0);

  always_comb begin
    phantom_idx = '0;
    for (int i = NUM_PHANTOMS - 1; i >= 0; i--) begin
      if (phantom_free_r[i]) begin
        phantom_idx = PHANTOM_IDX_W'(i);
      end
    end
  end

  always_comb begin
    phantom_free_nxt = phantom_free_r;
    if (close_fire) begin
      phantom_free_nxt[phantom_idx] = 1'b0;
    end
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (rd_fire[s] && !rd_real[s]) begin
        phantom_free_nxt[PHANTOM_IDX_W'(rd_slot[s]-FIRST_PHANTOM)] = 1'b1;
      end
    end
  end

  // Flit storage, one copy per read port. Both copies take every write, so an
  // engine never waits for the other stream's reads of the same buffer.
  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_ram
    brg_ram_2p #(
        .DEPTH(BUF_FLITS),
        .WIDTH(FLIT_W)
    ) u_ram (
        .i_clk    (i_clk),
        .i_wr_en  (i_app_valid),
        .i_wr_addr(slot_idx),
        .i_wr_data(i_app_data),
        .i_rd_en  (rd_fire[s] && rd_real[s]),
        .i_rd_addr(rd_slot[s][BUF_IDX_W-1:0]),
        .o_rd_data(ram_rd_data[s])
    );
  end

  // Read ports: the ack queue takes a port whose engine did not read in the
  // last cycle, else the ports in turn, and the engines the rest. The choice
  // is made a cycle ahead from next-state values and held in two registers,
  // grant_r for the grant output alone and ack_on_r for the selects, so that
  // the grant leaves a flop with no other load.
  assign ack_read = (ack_on_r != '0);

  always_comb begin
    ack_port = ack_port_r;
    for (int s = NUM_STREAMS - 1; s >= 0; s--) begin
      if (!rd_valid_r[s]) begin
        ack_port = STREAM_W'(s);
      end
    end
  end

  // ack queue state after this cycle
  assign ack_queue_busy_nxt = (count_r[ACK_QUEUE] > COUNT_W'(ack_read)) ||
      (close_fire && (32'(i_close_queue) == ACK_QUEUE)) ||
      (i_app_valid && (32'(i_app_queue) == ACK_QUEUE));
  assign ack_used_nxt = ACK_USED_W'(ack_count) + ACK_USED_W'(ack_inflight_r && ack_push_ready) -
      ACK_USED_W'(o_ack_valid && i_ack_ready) + ACK_USED_W'(ack_read);
  assign ack_read_nxt = ack_queue_busy_nxt && (32'(ack_used_nxt) < ACK_OUT_DEPTH);

  always_comb begin
    ack_port_base_nxt = ack_read ? ack_port + 1'b1 : ack_port_r;
    ack_port_nxt = ack_port_base_nxt;
    for (int s = NUM_STREAMS - 1; s >= 0; s--) begin
      if (!engine_read[s]) begin
        ack_port_nxt = STREAM_W'(s);
      end
    end
    for (int s = 0; s < NUM_STREAMS; s++) begin
      ack_on_nxt[s] = ack_read_nxt && (32'(ack_port_nxt) == s);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ack_on_r <= '0;
      grant_r  <= '1;
    end else begin
      ack_on_r <= ack_on_nxt;
      grant_r  <= ~ack_on_nxt;
    end
  end

  assign ack_on = ack_on_r;
  assign o_rd_grant = grant_r;

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      engine_read[s] = i_rd_req[s] && !ack_on[s];
      rd_fire[s] = ack_on[s] || engine_read[s];
      rd_queue[s] = ack_on[s] ? QUEUE_W'(ACK_QUEUE) : QUEUE_W'(32'(i_rd_vc[s]) * NUM_STREAMS + s);
      rd_slot[s] = head_r[rd_queue[s]];
      rd_info[s] = head_info_r[rd_queue[s]];
      rd_real[s] = !rd_info[s].meta.err;
    end
  end

  // Slot release and credit return, one cycle after the read. The register
  // keeps the free queues and the credit sums off the path from the request.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_free_r <= '0;
      o_ret_valid <= '0;
    end else begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        slot_free_r[s] <= rd_fire[s] && rd_real[s];
        o_ret_valid[s] <= rd_fire[s] && rd_real[s];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      slot_free_idx_r[s] <= rd_slot[s][BUF_IDX_W-1:0];
      o_ret_vc[s] <= ack_on[s] ? VC_ACK : VC_W'(i_rd_vc[s]);
      o_ret_pool[s] <= rd_info[s].pool;
    end
  end

  // successor of every queue head, looked up from registers ahead of the read
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      succ_slot[q] = link_slot_r[head_r[q]];
      succ_info[q] = link_info_r[head_r[q]];
      queue_rd[q]  = 1'b0;
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (rd_fire[s] && (32'(rd_queue[s]) == q)) begin
          queue_rd[q] = 1'b1;
        end
      end
    end
  end

  // queue update
  always_comb begin
    count_nxt = count_r;
    tails_nxt = tails_r;
    head_nxt = head_r;
    head_info_nxt = head_info_r;
    tail_nxt = tail_r;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      logic app_close;
      logic app_flit;
      logic rd;
      logic [SLOT_W-1:0] first_slot;
      info_t first_info;
      app_close = close_fire && (32'(i_close_queue) == q);
      app_flit = i_app_valid && (32'(i_app_queue) == q);
      rd = queue_rd[q];
      first_slot = app_close ? close_slot : app_slot;
      first_info = app_close ? PHANTOM_INFO : app_info;
      count_nxt[q] = count_r[q] + COUNT_W'(app_close) + COUNT_W'(app_flit) - COUNT_W'(rd);
      tails_nxt[q] = tails_r[q] + COUNT_W'(app_close) + COUNT_W'(app_flit && i_app_meta.tail) -
          COUNT_W'(rd && head_info_r[q].meta.tail);
      if (rd && (count_r[q] != COUNT_W'(1))) begin
        head_nxt[q] = succ_slot[q];
        head_info_nxt[q] = succ_info[q];
      end else if ((rd || (count_r[q] == '0)) && (app_close || app_flit)) begin
        head_nxt[q] = first_slot;
        head_info_nxt[q] = first_info;
      end
      if (app_flit) begin
        tail_nxt[q] = app_slot;
      end else if (app_close) begin
        tail_nxt[q] = close_slot;
      end
    end
  end

  // link writes: the synthetic tail after the queue tail, the flit after the
  // queue tail or after the synthetic tail written in the same cycle
  assign link_close_we = close_fire && (count_r[i_close_queue] != '0);
  assign link_close_addr = tail_r[i_close_queue];
  assign link_app_we = i_app_valid && (same_queue || (count_r[i_app_queue] != '0));
  assign link_app_addr = same_queue ? close_slot : tail_r[i_app_queue];

  always_ff @(posedge i_clk) begin
    if (link_close_we) begin
      link_slot_r[link_close_addr] <= close_slot;
      link_info_r[link_close_addr] <= PHANTOM_INFO;
    end
    if (link_app_we) begin
      link_slot_r[link_app_addr] <= app_slot;
      link_info_r[link_app_addr] <= app_info;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      tails_r <= '0;
      head_r <= '0;
      head_info_r <= '0;
      tail_r <= '0;
      phantom_free_r <= '1;
      ack_port_r <= '0;
      ack_data_port_r <= '0;
      ack_inflight_r <= 1'b0;
      rd_valid_r <= '0;
      rd_meta_r <= '0;
    end else begin
      count_r <= count_nxt;
      tails_r <= tails_nxt;
      head_r <= head_nxt;
      head_info_r <= head_info_nxt;
      tail_r <= tail_nxt;
      phantom_free_r <= phantom_free_nxt;
      ack_port_r <= ack_port_base_nxt;
      ack_data_port_r <= ack_port;
      ack_inflight_r <= ack_read;
      rd_valid_r <= engine_read;
      for (int s = 0; s < NUM_STREAMS; s++) begin
        rd_meta_r[s] <= rd_info[s].meta;
      end
    end
  end

  // queue heads
  always_comb begin
    for (int v = 0; v < NUM_DATA_VCS; v++) begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        o_q_valid[v][s] = (count_r[v*NUM_STREAMS+s] != '0);
        o_q_done[v][s]  = (tails_r[v*NUM_STREAMS+s] != '0);
        o_q_meta[v][s]  = head_info_r[v*NUM_STREAMS+s].meta;
      end
    end
  end

  // Response queues below the VC reserve. The count includes synthetic tails,
  // which hold no credit, so the bit errs towards a full reserve.
  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      o_q_below_reserve[s] = (count_r[RSP_QUEUE_BASE+s] < COUNT_W'(VC_RESERVE));
    end
  end

  assign o_rd_valid = rd_valid_r;
  assign o_rd_meta  = rd_meta_r;
  assign o_rd_data  = ram_rd_data;

  // ack output queue
  brg_fifo #(
      .WIDTH($bits(ack_t)),
      .DEPTH(ACK_OUT_DEPTH)
  ) u_ack_out (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(ack_inflight_r),
      .o_push_ready(ack_push_ready),
      .i_push_data (ram_rd_data[ack_data_port_r][$bits(ack_t)-1:0]),
      .o_pop_valid (o_ack_valid),
      .i_pop_ready (i_ack_ready),
      .o_pop_data  (o_ack),
      .o_count     (ack_count)
  );

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_app_valid |-> slot_avail)
  else $error("brg_ingress_buf: flit written with no free slot");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_app_valid |-> i_app_meta.err == 1'b0)
  else $error("brg_ingress_buf: flit append marked as synthetic");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) ack_inflight_r |-> ack_push_ready)
  else $error("brg_ingress_buf: ack output queue overrun");

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_port_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        rd_fire[s] |-> count_r[rd_queue[s]] != '0)
    else $error("brg_ingress_buf: read on an empty queue by port %0d", s);

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        rd_fire[s] && !rd_real[s] |-> rd_slot[s] >= FIRST_PHANTOM)
    else $error("brg_ingress_buf: synthetic tail outside the phantom slots");

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        rd_fire[s] && rd_real[s] |-> rd_slot[s] < FIRST_PHANTOM)
    else $error("brg_ingress_buf: flit descriptor on a phantom slot");
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(rd_fire[0] && rd_fire[NUM_STREAMS-1] && (rd_queue[0] == rd_queue[NUM_STREAMS-1])))
  else $error("brg_ingress_buf: both read ports on one queue");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) close_fire |-> phantom_free_r[phantom_idx])
  else $error("brg_ingress_buf: phantom taken while in use");

  // registered grant against the grant formed from this cycle's registers
  logic ack_read_now;
  logic [NUM_STREAMS-1:0] grant_now;

  assign ack_read_now = (count_r[ACK_QUEUE] != '0) &&
      (32'(ack_count) + 32'(ack_inflight_r) < ACK_OUT_DEPTH);

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      grant_now[s] = !(ack_read_now && (32'(ack_port) == s));
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_rd_grant == grant_now) && (ack_on_r == ~grant_now))
  else $error("brg_ingress_buf: registered grant %b against %b", o_rd_grant, grant_now);

  // every slot is either free or on exactly one queue
  logic [31:0] held_count;
  logic [31:0] slots_held;

  always_comb begin
    held_count = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      held_count += 32'(count_r[q]);
    end
    slots_held = BUF_FLITS - 32'(slot_free_count) + NUM_PHANTOMS;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      slots_held -= 32'(slot_free_r[s]);
    end
    for (int i = 0; i < NUM_PHANTOMS; i++) begin
      slots_held -= 32'(phantom_free_r[i]);
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_count == slots_held)
  else $error("brg_ingress_buf: %0d flits queued against %0d slots held", held_count, slots_held);

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n) tails_r[q] <= count_r[q])
    else $error("brg_ingress_buf: queue %0d holds more tails than flits", q);
  end

endmodule
