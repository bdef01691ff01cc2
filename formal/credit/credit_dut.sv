module credit_dut
  import brg_pkg::*;
  import brg_rx_pkg::*;
#(
    localparam int BUF_FLITS  = 8,
    localparam int VC_RESERVE = 2
) (
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    input  logic     [       NID_W-1:0]                  i_local_nid,
    input  logic                                         i_link_up,
    input  logic                                         i_rx_valid,
    input  logic     [      FLIT_W-1:0]                  i_rx_data,
    input  side_t                                        i_rx_side,
    output logic                                         o_rx_ctrl_valid,
    output ctrl_t                                        o_rx_ctrl,
    output logic                                         o_cr_due,
    output ctrl_t                                        o_cr,
    input  logic                                         i_cr_sent,
    input  logic                                         i_peer_restart,
    output logic                                         o_ack_valid,
    input  logic                                         i_ack_ready,
    input  logic                                         i_mreq_ready,
    output logic     [NUM_DATA_VCS-1:0][NUM_STREAMS-1:0] o_ej_q_valid,
    input  logic     [ NUM_STREAMS-1:0]                  i_ej_rd_req,
    input  logic     [ NUM_STREAMS-1:0][      DVC_W-1:0] i_ej_rd_vc,
    output logic     [ NUM_STREAMS-1:0]                  o_ej_rd_grant,
    input  logic                                         i_evt_ready,
    output ing_cnt_t                                     o_cnt
);

  // the read data, ack contents, match requests and events are not checked here
  cfg_t                                         cfg;
  ack_t                                         ack;
  logic                                         mreq_valid;
  mreq_t                                        mreq;
  logic     [NUM_DATA_VCS-1:0][NUM_STREAMS-1:0] ej_q_done;
  rx_meta_t [NUM_DATA_VCS-1:0][NUM_STREAMS-1:0] ej_q_meta;
  logic     [ NUM_STREAMS-1:0]                  ej_rd_valid;
  rx_meta_t [ NUM_STREAMS-1:0]                  ej_rd_meta;
  logic     [ NUM_STREAMS-1:0][     FLIT_W-1:0] ej_rd_data;
  logic                                         evt_valid;
  evt_t                                         evt;

  always_comb begin
    cfg = '0;
    cfg.local_nid = i_local_nid;
  end

  brg_ingress #(
      .BUF_FLITS (BUF_FLITS),
      .VC_RESERVE(VC_RESERVE)
  ) u_ingress (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_run          (1'b1),
      .i_cfg          (cfg),
      .i_link_now     (i_link_up),
      .i_link_up      (i_link_up),
      .i_rx_valid     (i_rx_valid),
      .i_rx_data      (i_rx_data),
      .i_rx_side      (i_rx_side),
      .o_rx_ctrl_valid(o_rx_ctrl_valid),
      .o_rx_ctrl      (o_rx_ctrl),
      .o_cr_due       (o_cr_due),
      .o_cr           (o_cr),
      .i_cr_sent      (i_cr_sent),
      .i_peer_restart (i_peer_restart),
      .o_ack_valid    (o_ack_valid),
      .o_ack          (ack),
      .i_ack_ready    (i_ack_ready),
      .o_mreq_valid   (mreq_valid),
      .o_mreq         (mreq),
      .i_mreq_ready   (i_mreq_ready),
      .o_ej_q_valid   (o_ej_q_valid),
      .o_ej_q_done    (ej_q_done),
      .o_ej_q_meta    (ej_q_meta),
      .i_ej_rd_req    (i_ej_rd_req),
      .i_ej_rd_vc     (i_ej_rd_vc),
      .o_ej_rd_grant  (o_ej_rd_grant),
      .o_ej_rd_valid  (ej_rd_valid),
      .o_ej_rd_meta   (ej_rd_meta),
      .o_ej_rd_data   (ej_rd_data),
      .o_evt_valid    (evt_valid),
      .o_evt          (evt),
      .i_evt_ready    (i_evt_ready),
      .o_cnt          (o_cnt)
  );

endmodule
