module ingress_dut
  import brg_pkg::*;
  import brg_rx_pkg::*;
#(
    parameter int BUF_FLITS = 8,
    parameter int NUM_PHANTOMS = 4 * NUM_DATA_VCS,
    parameter int ACK_DEPTH = 4,
    localparam int NUM_QUEUES = NUM_DATA_VCS * NUM_STREAMS + 1,
    localparam int QUEUE_W = $clog2(NUM_QUEUES),
    localparam int NUM_LISTS = NUM_QUEUES - 1,
    localparam int NUM_SLOTS = BUF_FLITS + NUM_PHANTOMS,
    localparam int SLOT_W = $clog2(NUM_SLOTS),
    localparam int BUF_IDX_W = $clog2(BUF_FLITS),
    localparam int COUNT_W = $clog2(NUM_SLOTS + 1),
    localparam int FRESH_W = $clog2(BUF_FLITS + 1),
    localparam int ACK_PTR_W = $clog2(ACK_DEPTH),
    localparam int ACK_COUNT_W = $clog2(ACK_DEPTH + 1),
    localparam int ACK_OUT_DEPTH = 3,
    localparam int ACK_OUT_PTR_W = $clog2(ACK_OUT_DEPTH),
    localparam int ACK_OUT_COUNT_W = $clog2(ACK_OUT_DEPTH + 1)
) (
    input  logic                                                           i_clk,
    input  logic                                                           i_rst_n,
    input  logic                                                           i_app_valid,
    input  logic     [        QUEUE_W-1:0]                                 i_app_queue,
    input  rx_meta_t                                                       i_app_meta,
    input  logic                                                           i_app_pool,
    input  logic                                                           i_app_tag,
    input  logic                                                           i_close_valid,
    input  logic     [        QUEUE_W-1:0]                                 i_close_queue,
    output logic                                                           o_close_ready,
    output logic     [   NUM_DATA_VCS-1:0][NUM_STREAMS-1:0]                o_q_valid,
    output logic     [   NUM_DATA_VCS-1:0][NUM_STREAMS-1:0]                o_q_done,
    output rx_meta_t [   NUM_DATA_VCS-1:0][NUM_STREAMS-1:0]                o_q_meta,
    input  logic     [    NUM_STREAMS-1:0]                                 i_rd_req,
    input  logic     [    NUM_STREAMS-1:0][      DVC_W-1:0]                i_rd_vc,
    output logic     [    NUM_STREAMS-1:0]                                 o_rd_valid,
    output rx_meta_t [    NUM_STREAMS-1:0]                                 o_rd_meta,
    output logic     [    NUM_STREAMS-1:0]                                 o_rd_tag,
    output logic                                                           o_ack_valid,
    output logic                                                           o_ack_tag,
    input  logic                                                           i_ack_ready,
    output logic     [    NUM_STREAMS-1:0]                                 o_ret_valid,
    output logic     [    NUM_STREAMS-1:0][       VC_W-1:0]                o_ret_vc,
    output logic     [    NUM_STREAMS-1:0]                                 o_ret_pool,
    output logic                                                           o_ack_ret_valid,
    output logic                                                           o_ack_ret_pool,
    // internal state for the invariants of the unbounded proof
    output logic     [      NUM_LISTS-1:0][    COUNT_W-1:0]                o_count,
    output logic     [      NUM_LISTS-1:0][     SLOT_W-1:0]                o_head,
    output logic     [      NUM_LISTS-1:0][     SLOT_W-1:0]                o_tail,
    output rx_meta_t [      NUM_LISTS-1:0]                                 o_head_meta,
    output logic     [      NUM_LISTS-1:0]                                 o_head_pool,
    output logic     [      NUM_SLOTS-1:0][     SLOT_W-1:0]                o_link_slot,
    output rx_meta_t [      NUM_SLOTS-1:0]                                 o_link_meta,
    output logic     [      NUM_SLOTS-1:0]                                 o_link_pool,
    output logic     [   NUM_PHANTOMS-1:0]                                 o_phantom_free,
    output logic     [      BUF_IDX_W-1:0]                                 o_app_slot,
    output logic     [         SLOT_W-1:0]                                 o_close_slot,
    output logic     [    NUM_STREAMS-1:0]                                 o_release,
    output logic     [    NUM_STREAMS-1:0][  BUF_IDX_W-1:0]                o_release_slot,
    output logic     [    NUM_STREAMS-1:0][  BUF_FLITS-1:0]                o_ram_tag,
    output logic                                                           o_ack_push,
    output logic                                                           o_ack_push_tag,
    output logic                                                           o_ack_push_pool,
    output logic     [      ACK_PTR_W-1:0]                                 o_ack_wr_ptr,
    output logic     [      ACK_PTR_W-1:0]                                 o_ack_rd_ptr,
    output logic     [    ACK_COUNT_W-1:0]                                 o_ack_ram_count,
    output logic                                                           o_ack_read,
    output logic                                                           o_ack_pending,
    output logic                                                           o_ack_rd_tag,
    output logic                                                           o_ack_rd_pool,
    output logic     [      ACK_DEPTH-1:0]                                 o_ack_mem_tag,
    output logic     [      ACK_DEPTH-1:0]                                 o_ack_mem_pool,
    output logic     [ACK_OUT_COUNT_W-1:0]                                 o_ack_out_count,
    output logic     [  ACK_OUT_PTR_W-1:0]                                 o_ack_out_rd_ptr,
    output logic     [  ACK_OUT_PTR_W-1:0]                                 o_ack_out_wr_ptr,
    output logic     [  ACK_OUT_DEPTH-1:0]                                 o_ack_out_tag,
    output logic     [  ACK_OUT_DEPTH-1:0]                                 o_ack_out_pool,
    output logic     [        FRESH_W-1:0]                                 o_fresh,
    output logic     [    NUM_STREAMS-1:0]                                 o_recycled_pop,
    output logic     [    NUM_STREAMS-1:0][    FRESH_W-1:0]                o_recycled_count,
    output logic     [    NUM_STREAMS-1:0][    FRESH_W-1:0]                o_recycled_ram_count,
    output logic     [    NUM_STREAMS-1:0]                                 o_recycled_pending,
    output logic     [    NUM_STREAMS-1:0][            1:0]                o_recycled_out_count,
    output logic     [    NUM_STREAMS-1:0][  BUF_IDX_W-1:0]                o_recycled_out_head,
    output logic     [    NUM_STREAMS-1:0][  BUF_IDX_W-1:0]                o_recycled_out_tail,
    output logic     [    NUM_STREAMS-1:0][  BUF_IDX_W-1:0]                o_recycled_rd_ptr,
    output logic     [    NUM_STREAMS-1:0][  BUF_IDX_W-1:0]                o_recycled_wr_ptr,
    output logic     [    NUM_STREAMS-1:0][  BUF_IDX_W-1:0]                o_recycled_rd_data,
    output logic     [    NUM_STREAMS-1:0][  BUF_FLITS-1:0][BUF_IDX_W-1:0] o_recycled_mem
);

  // the flit data carries only the tag bit, the rest is zero
  logic [NUM_STREAMS-1:0][FLIT_W-1:0] rd_data;
  ack_t                               ack;

  brg_ingress_buf #(
      .BUF_FLITS   (BUF_FLITS),
      .NUM_PHANTOMS(NUM_PHANTOMS),
      .ACK_DEPTH   (ACK_DEPTH)
  ) u_buf (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_app_valid    (i_app_valid),
      .i_app_queue    (i_app_queue),
      .i_app_meta     (i_app_meta),
      .i_app_pool     (i_app_pool),
      .i_app_data     (FLIT_W'(i_app_tag)),
      .i_close_valid  (i_close_valid),
      .i_close_queue  (i_close_queue),
      .o_close_ready  (o_close_ready),
      .o_q_valid      (o_q_valid),
      .o_q_done       (o_q_done),
      .o_q_meta       (o_q_meta),
      .i_rd_req       (i_rd_req),
      .i_rd_vc        (i_rd_vc),
      .o_rd_valid     (o_rd_valid),
      .o_rd_meta      (o_rd_meta),
      .o_rd_data      (rd_data),
      .o_ack_valid    (o_ack_valid),
      .o_ack          (ack),
      .i_ack_ready    (i_ack_ready),
      .o_ret_valid    (o_ret_valid),
      .o_ret_vc       (o_ret_vc),
      .o_ret_pool     (o_ret_pool),
      .o_ack_ret_valid(o_ack_ret_valid),
      .o_ack_ret_pool (o_ack_ret_pool)
  );

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      o_rd_tag[s] = rd_data[s][0];
    end
  end

  assign o_ack_tag = ack[0];

  // Internal state by hierarchical reference. The harness sees only ports, and
  // an induction proof needs invariants on the queues, links, slot pools and
  // output queues.
  always_comb begin
    for (int q = 0; q < NUM_LISTS; q++) begin
      o_count[q]     = u_buf.count_r[q];
      o_head[q]      = u_buf.head_r[q];
      o_tail[q]      = u_buf.tail_r[q];
      o_head_meta[q] = u_buf.head_info_r[q].meta;
      o_head_pool[q] = u_buf.head_info_r[q].pool;
    end
  end

  for (genvar i = 0; i < NUM_SLOTS; i++) begin : g_link
    assign o_link_slot[i] = u_buf.link_slot_r[i];
    assign o_link_meta[i] = u_buf.link_info_r[i].meta;
    assign o_link_pool[i] = u_buf.link_info_r[i].pool;
  end

  assign o_phantom_free = u_buf.phantom_free_r;
  assign o_app_slot     = u_buf.slot_idx;
  assign o_close_slot   = u_buf.close_slot;
  assign o_release      = u_buf.slot_free_r;
  assign o_release_slot = u_buf.slot_free_idx_r;

  // RAM contents as they stand once the write register has landed
  for (genvar i = 0; i < BUF_FLITS; i++) begin : g_ram_tag
    for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_copy
      assign o_ram_tag[s][i] = (u_buf.wr_r && 32'(u_buf.wr_slot_r) == i) ?
          u_buf.wr_data_r[0] : u_buf.g_ram[s].u_ram.mem_r[i][0];
    end
  end

  // ack record queue: the tag is bit 0 of the flit, the lowest bit of the record
  assign o_ack_push       = u_buf.u_ack.push_r;
  assign o_ack_push_tag   = u_buf.u_ack.push_rec_r[0];
  assign o_ack_push_pool  = u_buf.u_ack.push_rec_r.pool;
  assign o_ack_wr_ptr     = u_buf.u_ack.wr_ptr_r;
  assign o_ack_rd_ptr     = u_buf.u_ack.rd_ptr_r;
  assign o_ack_ram_count  = u_buf.u_ack.ram_count_r;
  assign o_ack_read       = u_buf.u_ack.read_r;
  assign o_ack_pending    = u_buf.u_ack.read_pending_r;
  assign o_ack_rd_tag     = u_buf.u_ack.u_ram.rd_data_r[0];
  assign o_ack_rd_pool    = u_buf.u_ack.ram_rd_data.pool;
  assign o_ack_out_count  = u_buf.u_ack.u_out.count_r;
  assign o_ack_out_rd_ptr = u_buf.u_ack.u_out.rd_ptr_r;
  assign o_ack_out_wr_ptr = u_buf.u_ack.u_out.wr_ptr_r;

  for (genvar i = 0; i < ACK_DEPTH; i++) begin : g_ack_mem
    assign o_ack_mem_tag[i]  = u_buf.u_ack.u_ram.mem_r[i][0];
    assign o_ack_mem_pool[i] = u_buf.u_ack.u_ram.mem_r[i][$bits(rx_ack_t)-1];
  end

  for (genvar i = 0; i < ACK_OUT_DEPTH; i++) begin : g_ack_out
    assign o_ack_out_tag[i]  = u_buf.u_ack.u_out.data_r[i][0];
    assign o_ack_out_pool[i] = u_buf.u_ack.u_out.data_r[i][$bits(rx_ack_t)-1];
  end

  assign o_fresh        = u_buf.u_slots.fresh_r;
  assign o_recycled_pop = u_buf.u_slots.recycled_pop;

  for (genvar f = 0; f < NUM_STREAMS; f++) begin : g_recycled
    assign o_recycled_count[f]     = u_buf.u_slots.g_recycled[f].u_recycled.count_r;
    assign o_recycled_ram_count[f] = u_buf.u_slots.g_recycled[f].u_recycled.ram_count_r;
    assign o_recycled_pending[f]   = u_buf.u_slots.g_recycled[f].u_recycled.read_pending_r;
    assign o_recycled_out_count[f] = u_buf.u_slots.g_recycled[f].u_recycled.out_count_r;
    assign o_recycled_out_head[f]  = u_buf.u_slots.g_recycled[f].u_recycled.out_head_r;
    assign o_recycled_out_tail[f]  = u_buf.u_slots.g_recycled[f].u_recycled.out_tail_r;
    assign o_recycled_rd_ptr[f]    = u_buf.u_slots.g_recycled[f].u_recycled.rd_ptr_r;
    assign o_recycled_wr_ptr[f]    = u_buf.u_slots.g_recycled[f].u_recycled.wr_ptr_r;
    assign o_recycled_rd_data[f]   = u_buf.u_slots.g_recycled[f].u_recycled.u_ram.rd_data_r;
    for (genvar i = 0; i < BUF_FLITS; i++) begin : g_mem
      assign o_recycled_mem[f][i] = u_buf.u_slots.g_recycled[f].u_recycled.u_ram.mem_r[i];
    end
  end

endmodule
