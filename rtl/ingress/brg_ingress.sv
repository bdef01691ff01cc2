module brg_ingress
  import brg_pkg::*;
  import brg_rx_pkg::*;
#(
    parameter int BUF_FLITS = brg_pkg::INGRESS_FLITS,
    parameter int VC_RESERVE = brg_pkg::INGRESS_VC_RESERVE,
    parameter logic [PORT_W-1:0] PORT = '0
) (
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    input  logic                                         i_run,
    // shared register block, only local_nid is read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                                         i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    // link state of this cycle, and the registered copy of brg_csr
    input  logic                                         i_link_now,
    input  logic                                         i_link_up,
    // link
    input  logic                                         i_rx_valid,
    input  logic     [      FLIT_W-1:0]                  i_rx_data,
    input  side_t                                        i_rx_side,
    // own egress
    output logic                                         o_rx_ctrl_valid,
    output ctrl_t                                        o_rx_ctrl,
    output logic                                         o_cr_due,
    output ctrl_t                                        o_cr,
    input  logic                                         i_cr_sent,
    input  logic                                         i_peer_restart,
    // ack flits for brg_e2e
    output logic                                         o_ack_valid,
    output ack_t                                         o_ack,
    input  logic                                         i_ack_ready,
    // match requests for brg_mctl
    output logic                                         o_mreq_valid,
    output mreq_t                                        o_mreq,
    input  logic                                         i_mreq_ready,
    // brg_eject read interface: queue heads, then one read port per stream
    output logic     [NUM_DATA_VCS-1:0][NUM_STREAMS-1:0] o_ej_q_valid,
    output logic     [NUM_DATA_VCS-1:0][NUM_STREAMS-1:0] o_ej_q_done,
    output rx_meta_t [NUM_DATA_VCS-1:0][NUM_STREAMS-1:0] o_ej_q_meta,
    output logic     [ NUM_STREAMS-1:0]                  o_ej_q_below_reserve,
    output logic     [ NUM_STREAMS-1:0][   TICKET_W-1:0] o_ej_q_succ_ticket,
    output logic     [ NUM_STREAMS-1:0]                  o_ej_q_head_succ,
    output logic     [ NUM_STREAMS-1:0]                  o_ej_q_head_app,
    input  logic     [ NUM_STREAMS-1:0]                  i_ej_rd_req,
    input  logic     [ NUM_STREAMS-1:0][      DVC_W-1:0] i_ej_rd_vc,
    output logic     [ NUM_STREAMS-1:0]                  o_ej_rd_grant,
    output logic     [ NUM_STREAMS-1:0]                  o_ej_rd_valid,
    output rx_meta_t [ NUM_STREAMS-1:0]                  o_ej_rd_meta,
    output logic     [ NUM_STREAMS-1:0][     FLIT_W-1:0] o_ej_rd_data,
    // events and counters
    output logic                                         o_evt_valid,
    output evt_t                                         o_evt,
    input  logic                                         i_evt_ready,
    output ing_cnt_t                                     o_cnt
);

  localparam int NUM_QUEUES = NUM_DATA_VCS * NUM_STREAMS + 1;
  localparam int QUEUE_W = $clog2(NUM_QUEUES);

  // stage 1
  logic link_on;
  logic init_seen;
  logic s1_valid;
  side_t s1_side;
  logic [FLIT_W-1:0] s1_data;
  logic s1_crc_ok;
  logic s1_nid_ok;
  logic [STREAM_W-1:0] s1_stream;
  logic s1_msg;
  rx_mark_t s1_mark;

  // stage 2
  logic [VC_W-1:0] s2_vc;
  logic s2_pool;
  logic s2_fall;
  logic s2_rise;
  logic restart_take;
  logic init_wait;
  logic over;
  logic wr;
  logic [QUEUE_W-1:0] wr_queue;
  rx_meta_t wr_meta;
  logic [FLIT_W-1:0] wr_data;
  logic drop_ret;
  logic close_valid;
  logic [QUEUE_W-1:0] close_queue;
  logic close_ready;
  logic close_fire;
  logic [DVC_W-1:0] close_vc;
  logic flit_evt;
  err_code_e flit_code;
  logic [NID_W-1:0] flit_src_nid;
  ing_cnt_t cnt;
  logic evt_lost;

  // buffer returns
  logic [NUM_STREAMS-1:0] ret_valid;
  logic [NUM_STREAMS-1:0][VC_W-1:0] ret_vc;
  logic [NUM_STREAMS-1:0] ret_pool;
  logic ack_ret_valid;
  logic ack_ret_pool;

  brg_ingress_parse u_parse (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_run          (i_run),
      .i_link_now     (i_link_now),
      .i_link_up      (i_link_up),
      .i_local_nid    (i_cfg.local_nid),
      .i_peer_restart (i_peer_restart),
      .i_init_seen    (init_seen),
      .i_rx_valid     (i_rx_valid),
      .i_rx_data      (i_rx_data),
      .i_rx_side      (i_rx_side),
      .o_link_on      (link_on),
      .o_rx_ctrl_valid(o_rx_ctrl_valid),
      .o_rx_ctrl      (o_rx_ctrl),
      .o_s1_valid     (s1_valid),
      .o_s1_side      (s1_side),
      .o_s1_data      (s1_data),
      .o_s1_crc_ok    (s1_crc_ok),
      .o_s1_nid_ok    (s1_nid_ok),
      .o_s1_stream    (s1_stream),
      .o_s1_msg       (s1_msg),
      .o_s1_mark      (s1_mark)
  );

  brg_ingress_pkt #(
      .BUF_FLITS(BUF_FLITS),
      .PORT     (PORT)
  ) u_pkt (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_s1_valid    (s1_valid),
      .i_s1_side     (s1_side),
      .i_s1_data     (s1_data),
      .i_s1_crc_ok   (s1_crc_ok),
      .i_s1_nid_ok   (s1_nid_ok),
      .i_s1_stream   (s1_stream),
      .i_s1_msg      (s1_msg),
      .i_s1_mark     (s1_mark),
      .i_init_wait   (init_wait),
      .o_s2_vc       (s2_vc),
      .o_s2_pool     (s2_pool),
      .o_s2_fall     (s2_fall),
      .o_s2_rise     (s2_rise),
      .o_restart_take(restart_take),
      .i_over        (over),
      .o_wr          (wr),
      .o_wr_queue    (wr_queue),
      .o_wr_meta     (wr_meta),
      .o_wr_data     (wr_data),
      .o_drop_ret    (drop_ret),
      .o_close_valid (close_valid),
      .o_close_queue (close_queue),
      .i_close_ready (close_ready),
      .o_close_fire  (close_fire),
      .o_close_vc    (close_vc),
      .o_flit_evt    (flit_evt),
      .o_flit_code   (flit_code),
      .o_flit_src_nid(flit_src_nid),
      .o_cnt         (cnt),
      .o_mreq_valid  (o_mreq_valid),
      .o_mreq        (o_mreq),
      .i_mreq_ready  (i_mreq_ready)
  );

  brg_ingress_link #(
      .BUF_FLITS (BUF_FLITS),
      .VC_RESERVE(VC_RESERVE)
  ) u_link (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_link_now     (link_on),
      .i_rx_ctrl_valid(o_rx_ctrl_valid),
      .i_rx_ctrl      (o_rx_ctrl),
      .i_s2_fall      (s2_fall),
      .i_s2_rise      (s2_rise),
      .i_restart_take (restart_take),
      .o_cr_due       (o_cr_due),
      .o_cr           (o_cr),
      .i_cr_sent      (i_cr_sent),
      .o_init_wait    (init_wait),
      .o_init_seen    (init_seen),
      .i_s2_vc        (s2_vc),
      .i_s2_pool      (s2_pool),
      .o_over         (over),
      .i_wr           (wr),
      .i_drop_ret     (drop_ret),
      .i_ret_valid    (ret_valid),
      .i_ret_vc       (ret_vc),
      .i_ret_pool     (ret_pool),
      .i_ack_ret_valid(ack_ret_valid),
      .i_ack_ret_pool (ack_ret_pool)
  );

  brg_ingress_buf #(
      .BUF_FLITS (BUF_FLITS),
      .VC_RESERVE(VC_RESERVE)
  ) u_buf (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_app_valid      (wr),
      .i_app_queue      (wr_queue),
      .i_app_meta       (wr_meta),
      .i_app_pool       (s2_pool),
      .i_app_data       (wr_data),
      .i_close_valid    (close_valid),
      .i_close_queue    (close_queue),
      .o_close_ready    (close_ready),
      .o_q_valid        (o_ej_q_valid),
      .o_q_done         (o_ej_q_done),
      .o_q_meta         (o_ej_q_meta),
      .o_q_below_reserve(o_ej_q_below_reserve),
      .o_q_succ_ticket  (o_ej_q_succ_ticket),
      .o_q_head_succ    (o_ej_q_head_succ),
      .o_q_head_app     (o_ej_q_head_app),
      .i_rd_req         (i_ej_rd_req),
      .i_rd_vc          (i_ej_rd_vc),
      .o_rd_valid       (o_ej_rd_valid),
      .o_rd_meta        (o_ej_rd_meta),
      .o_rd_data        (o_ej_rd_data),
      .o_ack_valid      (o_ack_valid),
      .o_ack            (o_ack),
      .i_ack_ready      (i_ack_ready),
      .o_ret_valid      (ret_valid),
      .o_ret_vc         (ret_vc),
      .o_ret_pool       (ret_pool),
      .o_ack_ret_valid  (ack_ret_valid),
      .o_ack_ret_pool   (ack_ret_pool)
  );

  // Ack flits take no read port, so both ports are free in every cycle.
  assign o_ej_rd_grant = '1;

  brg_ingress_evt #(
      .PORT(PORT)
  ) u_evt (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flit_evt    (flit_evt),
      .i_flit_code   (flit_code),
      .i_flit_src_nid(flit_src_nid),
      .i_flit_vc     (s2_vc),
      .i_close_fire  (close_fire),
      .i_close_vc    (close_vc),
      .o_evt_valid   (o_evt_valid),
      .o_evt         (o_evt),
      .i_evt_ready   (i_evt_ready),
      .o_lost        (evt_lost)
  );

  // counters
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_cnt <= '0;
    end else begin
      o_cnt <= cnt;
      o_cnt.evt_lost <= evt_lost;
    end
  end

endmodule
