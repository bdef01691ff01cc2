module ingress_dut
  import brg_pkg::*;
  import brg_rx_pkg::*;
#(
    localparam int BUF_FLITS = 8,
    localparam int NUM_QUEUES = NUM_DATA_VCS * NUM_STREAMS + 1,
    localparam int QUEUE_W = $clog2(NUM_QUEUES)
) (
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    input  logic                                         i_app_valid,
    input  logic     [     QUEUE_W-1:0]                  i_app_queue,
    input  rx_meta_t                                     i_app_meta,
    input  logic                                         i_app_pool,
    input  logic                                         i_app_tag,
    input  logic                                         i_close_valid,
    input  logic     [     QUEUE_W-1:0]                  i_close_queue,
    output logic                                         o_close_ready,
    output logic     [NUM_DATA_VCS-1:0][NUM_STREAMS-1:0] o_q_valid,
    output logic     [NUM_DATA_VCS-1:0][NUM_STREAMS-1:0] o_q_done,
    output rx_meta_t [NUM_DATA_VCS-1:0][NUM_STREAMS-1:0] o_q_meta,
    input  logic     [ NUM_STREAMS-1:0]                  i_rd_req,
    input  logic     [ NUM_STREAMS-1:0][      DVC_W-1:0] i_rd_vc,
    output logic     [ NUM_STREAMS-1:0]                  o_rd_grant,
    output logic     [ NUM_STREAMS-1:0]                  o_rd_valid,
    output rx_meta_t [ NUM_STREAMS-1:0]                  o_rd_meta,
    output logic     [ NUM_STREAMS-1:0]                  o_rd_tag,
    output logic                                         o_ack_valid,
    output logic                                         o_ack_tag,
    input  logic                                         i_ack_ready,
    output logic     [ NUM_STREAMS-1:0]                  o_ret_valid,
    output logic     [ NUM_STREAMS-1:0][       VC_W-1:0] o_ret_vc,
    output logic     [ NUM_STREAMS-1:0]                  o_ret_pool
);

  // the flit data carries only the tag bit, the rest is zero
  logic [NUM_STREAMS-1:0][FLIT_W-1:0] rd_data;
  ack_t                               ack;

  brg_ingress_buf #(
      .BUF_FLITS(BUF_FLITS)
  ) u_buf (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_app_valid  (i_app_valid),
      .i_app_queue  (i_app_queue),
      .i_app_meta   (i_app_meta),
      .i_app_pool   (i_app_pool),
      .i_app_data   (FLIT_W'(i_app_tag)),
      .i_close_valid(i_close_valid),
      .i_close_queue(i_close_queue),
      .o_close_ready(o_close_ready),
      .o_q_valid    (o_q_valid),
      .o_q_done     (o_q_done),
      .o_q_meta     (o_q_meta),
      .i_rd_req     (i_rd_req),
      .i_rd_vc      (i_rd_vc),
      .o_rd_grant   (o_rd_grant),
      .o_rd_valid   (o_rd_valid),
      .o_rd_meta    (o_rd_meta),
      .o_rd_data    (rd_data),
      .o_ack_valid  (o_ack_valid),
      .o_ack        (ack),
      .i_ack_ready  (i_ack_ready),
      .o_ret_valid  (o_ret_valid),
      .o_ret_vc     (o_ret_vc),
      .o_ret_pool   (o_ret_pool)
  );

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      o_rd_tag[s] = rd_data[s][0];
    end
  end

  assign o_ack_tag = ack[0];

endmodule
