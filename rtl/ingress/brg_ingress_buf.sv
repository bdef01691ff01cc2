module brg_ingress_buf
  import brg_pkg::*;
  import brg_rx_pkg::*;
#(
    parameter int BUF_FLITS = brg_pkg::INGRESS_FLITS,
    parameter int NUM_PHANTOMS = 4 * brg_pkg::NUM_DATA_VCS,
    parameter int VC_RESERVE = brg_pkg::INGRESS_VC_RESERVE,
    parameter int ACK_DEPTH = BUF_FLITS - NUM_DATA_VCS * VC_RESERVE,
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
    // request queue heads of each stream: the ticket of the flit behind the
    // head, and whether the head was replaced by that flit or by an append at
    // the last clock edge
    output logic     [ NUM_STREAMS-1:0][    TICKET_W-1:0] o_q_succ_ticket,
    output logic     [ NUM_STREAMS-1:0]                  o_q_head_succ,
    output logic     [ NUM_STREAMS-1:0]                  o_q_head_app,
    // read ports, one per stream
    input  logic     [ NUM_STREAMS-1:0]                  i_rd_req,
    input  logic     [ NUM_STREAMS-1:0][      DVC_W-1:0] i_rd_vc,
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
    output logic     [ NUM_STREAMS-1:0]                  o_ret_pool,
    // ack records that left, on the ack VC
    output logic                                         o_ack_ret_valid,
    output logic                                         o_ack_ret_pool
);

  localparam int NUM_SLOTS = BUF_FLITS + NUM_PHANTOMS;
  localparam int SLOT_W = $clog2(NUM_SLOTS);
  localparam int BUF_IDX_W = $clog2(BUF_FLITS);
  localparam int PHANTOM_IDX_W = (NUM_PHANTOMS > 1) ? $clog2(NUM_PHANTOMS) : 1;
  localparam int COUNT_W = $clog2(NUM_SLOTS + 1);
  localparam int FREE_COUNT_W = $clog2(BUF_FLITS + 1);
  localparam int ACK_QUEUE = NUM_QUEUES - 1;
  localparam int NUM_LISTS = NUM_DATA_VCS * NUM_STREAMS;
  localparam int LIST_W = $clog2(NUM_LISTS);
  localparam int RSP_QUEUE_BASE = 32'(DVC_RSP) * NUM_STREAMS;
  localparam int REQ_QUEUE_BASE = 32'(DVC_REQ) * NUM_STREAMS;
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
  logic [NUM_LISTS-1:0][COUNT_W-1:0] count_r;
  logic [NUM_LISTS-1:0][COUNT_W-1:0] count_nxt;
  logic [NUM_LISTS-1:0][COUNT_W-1:0] tails_r;
  logic [NUM_LISTS-1:0][COUNT_W-1:0] tails_nxt;
  logic [NUM_LISTS-1:0][SLOT_W-1:0] head_r;
  logic [NUM_LISTS-1:0][SLOT_W-1:0] head_nxt;
  info_t [NUM_LISTS-1:0] head_info_r;
  info_t [NUM_LISTS-1:0] head_info_nxt;
  logic [NUM_LISTS-1:0] head_succ_nxt;
  logic [NUM_LISTS-1:0] head_app_nxt;
  logic [NUM_STREAMS-1:0] head_succ_r;
  logic [NUM_STREAMS-1:0] head_app_r;
  logic [NUM_LISTS-1:0][SLOT_W-1:0] tail_r;
  logic [NUM_LISTS-1:0][SLOT_W-1:0] tail_nxt;
  logic [NUM_LISTS-1:0][SLOT_W-1:0] succ_slot;
  info_t [NUM_LISTS-1:0] succ_info;
  logic [NUM_LISTS-1:0] queue_rd;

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
  logic [LIST_W-1:0] close_list;
  logic flit_app;
  logic [LIST_W-1:0] app_list;
  logic ack_app;
  logic [SLOT_W-1:0] app_slot;
  logic [SLOT_W-1:0] close_slot;
  info_t app_info;
  logic same_queue;

  // ack records, without the reserved bits of the flit
  /* verilator lint_off UNUSEDSIGNAL */
  ack_t app_ack;
  /* verilator lint_on UNUSEDSIGNAL */
  rx_ack_t app_ack_rec;

  // flit write register
  logic wr_r;
  logic [BUF_IDX_W-1:0] wr_slot_r;
  logic [FLIT_W-1:0] wr_data_r;
  logic ram_write;
  logic [NUM_LISTS-1:0] head_wr_hit;

  // read side
  logic [NUM_STREAMS-1:0] rd_fire;
  logic [NUM_STREAMS-1:0][LIST_W-1:0] rd_queue;
  logic [NUM_STREAMS-1:0][SLOT_W-1:0] rd_slot;
  info_t [NUM_STREAMS-1:0] rd_info;
  logic [NUM_STREAMS-1:0] rd_real;
  logic [NUM_STREAMS-1:0] rd_valid_r;
  rx_meta_t [NUM_STREAMS-1:0] rd_meta_r;
  logic [NUM_STREAMS-1:0][FLIT_W-1:0] ram_rd_data;
  logic [NUM_STREAMS-1:0] rd_bypass_r;
  logic [FLIT_W-1:0] bypass_data_r;

  // slot allocation
  assign app_slot = SLOT_W'(slot_idx);
  assign close_slot = FIRST_PHANTOM + SLOT_W'(phantom_idx);
  assign close_fire = i_close_valid && phantom_avail;
  assign close_list = i_close_queue[LIST_W-1:0];
  assign o_close_ready = phantom_avail;
  assign app_info = '{meta: i_app_meta, pool: i_app_pool};
  assign flit_app = i_app_valid && (32'(i_app_queue) != ACK_QUEUE);
  assign app_list = i_app_queue[LIST_W-1:0];
  assign ack_app = i_app_valid && (32'(i_app_queue) == ACK_QUEUE);
  assign same_queue = close_fire && flit_app && (i_close_queue == i_app_queue);

  brg_ingress_slots #(
      .DEPTH    (BUF_FLITS),
      .NUM_FREES(NUM_STREAMS)
  ) u_slots (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .o_alloc_valid(slot_avail),
      .o_alloc_idx  (slot_idx),
      .i_alloc      (flit_app),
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

  // The flit is registered before the RAM copies, so that the write enable,
  // address and data of all their macros leave flops, the enable gated only by
  // the reset. The write lands a cycle after the append.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_r <= 1'b0;
    end else begin
      wr_r <= flit_app;
    end
  end

  always_ff @(posedge i_clk) begin
    if (flit_app) begin
      wr_slot_r <= slot_idx;
      wr_data_r <= i_app_data;
    end
  end

  assign ram_write = i_rst_n && wr_r;

  // Flit storage, one copy per read port. Both copies take every write, so an
  // engine never waits for the other stream's reads of the same buffer.
  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_ram
    brg_ram_2p #(
        .DEPTH(BUF_FLITS),
        .WIDTH(FLIT_W)
    ) u_ram (
        .i_clk    (i_clk),
        .i_wr_en  (ram_write),
        .i_wr_addr(wr_slot_r),
        .i_wr_data(wr_data_r),
        .i_rd_en  (rd_fire[s] && rd_real[s]),
        .i_rd_addr(rd_slot[s][BUF_IDX_W-1:0]),
        .o_rd_data(ram_rd_data[s])
    );
  end

  // read ports, one per engine
  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      rd_fire[s]  = i_rd_req[s];
      rd_queue[s] = LIST_W'(32'(i_rd_vc[s]) * NUM_STREAMS + s);
      rd_slot[s]  = head_r[rd_queue[s]];
      rd_info[s]  = head_info_r[rd_queue[s]];
      rd_real[s]  = !rd_info[s].meta.err;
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

  // A flit at a queue head may still be in the write register, when it was
  // appended in the last cycle. The RAM then returns old data, so a read of it
  // takes the register instead. The compare is made from registers for every
  // queue, and the read only selects it.
  always_comb begin
    for (int q = 0; q < NUM_LISTS; q++) begin
      head_wr_hit[q] = wr_r && (head_r[q] == SLOT_W'(wr_slot_r));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_bypass_r <= '0;
    end else begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        rd_bypass_r[s] <= rd_fire[s] && rd_real[s] && head_wr_hit[rd_queue[s]];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (wr_r) begin
      bypass_data_r <= wr_data_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      slot_free_idx_r[s] <= rd_slot[s][BUF_IDX_W-1:0];
      o_ret_vc[s] <= VC_W'(i_rd_vc[s]);
      o_ret_pool[s] <= rd_info[s].pool;
    end
  end

  // successor of every queue head, looked up from registers ahead of the read
  always_comb begin
    for (int q = 0; q < NUM_LISTS; q++) begin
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
    head_succ_nxt = '0;
    head_app_nxt = '0;
    tail_nxt = tail_r;
    for (int q = 0; q < NUM_LISTS; q++) begin
      logic app_close;
      logic app_flit;
      logic rd;
      logic [SLOT_W-1:0] first_slot;
      info_t first_info;
      app_close = close_fire && (32'(i_close_queue) == q);
      app_flit = flit_app && (32'(i_app_queue) == q);
      rd = queue_rd[q];
      first_slot = app_close ? close_slot : app_slot;
      first_info = app_close ? PHANTOM_INFO : app_info;
      count_nxt[q] = count_r[q] + COUNT_W'(app_close) + COUNT_W'(app_flit) - COUNT_W'(rd);
      tails_nxt[q] = tails_r[q] + COUNT_W'(app_close) + COUNT_W'(app_flit && i_app_meta.tail) -
          COUNT_W'(rd && head_info_r[q].meta.tail);
      if (rd && (count_r[q] != COUNT_W'(1))) begin
        head_nxt[q] = succ_slot[q];
        head_info_nxt[q] = succ_info[q];
        head_succ_nxt[q] = 1'b1;
      end else if ((rd || (count_r[q] == '0)) && (app_close || app_flit)) begin
        head_nxt[q] = first_slot;
        head_info_nxt[q] = first_info;
        head_app_nxt[q] = 1'b1;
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
  assign link_close_we = close_fire && (count_r[close_list] != '0);
  assign link_close_addr = tail_r[close_list];
  assign link_app_we = flit_app && (same_queue || (count_r[app_list] != '0));
  assign link_app_addr = same_queue ? close_slot : tail_r[app_list];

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
      head_succ_r <= '0;
      head_app_r <= '0;
      tail_r <= '0;
      phantom_free_r <= '1;
      rd_valid_r <= '0;
      rd_meta_r <= '0;
    end else begin
      count_r <= count_nxt;
      tails_r <= tails_nxt;
      head_r <= head_nxt;
      head_info_r <= head_info_nxt;
      for (int s = 0; s < NUM_STREAMS; s++) begin
        head_succ_r[s] <= head_succ_nxt[REQ_QUEUE_BASE+s];
        head_app_r[s]  <= head_app_nxt[REQ_QUEUE_BASE+s];
      end
      tail_r <= tail_nxt;
      phantom_free_r <= phantom_free_nxt;
      rd_valid_r <= rd_fire;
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

  // Request queue heads. The successor's ticket comes from registers, so
  // brg_eject can look its result up a cycle before the successor is the head.
  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      o_q_succ_ticket[s] = succ_info[REQ_QUEUE_BASE+s].meta.ticket;
      o_q_head_succ[s] = head_succ_r[s];
      o_q_head_app[s] = head_app_r[s];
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

  // read data, or the flit not yet written
  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      o_rd_data[s] = rd_bypass_r[s] ? bypass_data_r : ram_rd_data[s];
    end
  end

  // ack record queue beside the flit buffer, with no read port of its own
  assign app_ack = ack_t'(i_app_data[$bits(ack_t)-1:0]);
  assign app_ack_rec = '{
          pool: i_app_pool,
          dst_nid: app_ack.dst_nid,
          src_nid: app_ack.src_nid,
          count: app_ack.count,
          pairs: app_ack.pairs
      };

  brg_ingress_ack #(
      .DEPTH(ACK_DEPTH)
  ) u_ack (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(ack_app),
      .i_push_rec  (app_ack_rec),
      .o_ack_valid (o_ack_valid),
      .o_ack       (o_ack),
      .i_ack_ready (i_ack_ready),
      .o_ret_valid (o_ack_ret_valid),
      .o_ret_pool  (o_ack_ret_pool)
  );

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flit_app |-> slot_avail)
  else $error("brg_ingress_buf: flit written with no free slot");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_app_valid |-> i_app_meta.err == 1'b0)
  else $error("brg_ingress_buf: flit append marked as synthetic");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      close_fire |-> 32'(i_close_queue) < NUM_LISTS)
  else $error("brg_ingress_buf: synthetic tail for the ack queue");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_app_valid |-> 32'(i_app_queue) <= ACK_QUEUE)
  else $error("brg_ingress_buf: append to queue %0d", i_app_queue);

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

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_write_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        wr_r && slot_free_r[s] |-> slot_free_idx_r[s] != wr_slot_r)
    else $error("brg_ingress_buf: slot %0d freed while its write is pending", wr_slot_r);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      flit_app && wr_r |-> slot_idx != wr_slot_r)
  else $error("brg_ingress_buf: slot %0d taken again while its write is pending", slot_idx);

  // every slot is either free or on exactly one queue
  logic [31:0] held_count;
  logic [31:0] slots_held;

  always_comb begin
    held_count = '0;
    for (int q = 0; q < NUM_LISTS; q++) begin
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

  for (genvar q = 0; q < NUM_LISTS; q++) begin : g_queue_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n) tails_r[q] <= count_r[q])
    else $error("brg_ingress_buf: queue %0d holds more tails than flits", q);
  end

endmodule
