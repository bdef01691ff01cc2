module brg_top
  import brg_pkg::*;
(
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    // host injection
    input  logic [NUM_STREAMS-1:0]                i_inj_tvalid,
    output logic [NUM_STREAMS-1:0]                o_inj_tready,
    input  logic [NUM_STREAMS-1:0][FLIT_W-1:0]    i_inj_tdata,
    input  logic [NUM_STREAMS-1:0][KEEP_W-1:0]    i_inj_tkeep,
    input  logic [NUM_STREAMS-1:0]                i_inj_tlast,
    input  logic [NUM_STREAMS-1:0][CMD_W-1:0]     i_inj_tuser,
    output logic [NUM_STREAMS-1:0][NUM_CLASSES-1:0] o_inj_room,
    // host ejection
    output logic [NUM_STREAMS-1:0]                o_ej_tvalid,
    input  logic [NUM_STREAMS-1:0]                i_ej_tready,
    output logic [NUM_STREAMS-1:0][FLIT_W-1:0]    o_ej_tdata,
    output logic [NUM_STREAMS-1:0][KEEP_W-1:0]    o_ej_tkeep,
    output logic [NUM_STREAMS-1:0]                o_ej_tlast,
    output logic [NUM_STREAMS-1:0]                o_ej_tuser,
    // receive commands, events, interrupt
    input  logic                                  i_cmd_tvalid,
    output logic                                  o_cmd_tready,
    input  logic [RCMD_W-1:0]                     i_cmd_tdata,
    output logic                                  o_evt_tvalid,
    input  logic                                  i_evt_tready,
    output logic [EVT_W-1:0]                      o_evt_tdata,
    output logic                                  o_irq,
    // AXI4-Lite
    input  logic                                  i_axil_awvalid,
    output logic                                  o_axil_awready,
    input  logic [15:0]                           i_axil_awaddr,
    input  logic                                  i_axil_wvalid,
    output logic                                  o_axil_wready,
    input  logic [31:0]                           i_axil_wdata,
    input  logic [3:0]                            i_axil_wstrb,
    output logic                                  o_axil_bvalid,
    input  logic                                  i_axil_bready,
    output logic [1:0]                            o_axil_bresp,
    input  logic                                  i_axil_arvalid,
    output logic                                  o_axil_arready,
    input  logic [15:0]                           i_axil_araddr,
    output logic                                  o_axil_rvalid,
    input  logic                                  i_axil_rready,
    output logic [31:0]                           o_axil_rdata,
    output logic [1:0]                            o_axil_rresp,
    // fabric ports
    output logic [NUM_PORTS-1:0]                  o_tx_valid,
    output logic [NUM_PORTS-1:0][FLIT_W-1:0]      o_tx_data,
    output side_t [NUM_PORTS-1:0]                 o_tx_side,
    input  logic [NUM_PORTS-1:0]                  i_tx_ready,
    input  logic [NUM_PORTS-1:0]                  i_rx_valid,
    input  logic [NUM_PORTS-1:0][FLIT_W-1:0]      i_rx_data,
    input  side_t [NUM_PORTS-1:0]                 i_rx_side,
    input  logic [NUM_PORTS-1:0]                  i_link_up
);

  import brg_rx_pkg::*;

  localparam int NUM_EVT_SRC = 3 + NUM_PORTS;
  localparam int EVT_SRC_HOST_TX = 0;
  localparam int EVT_SRC_E2E = 1;
  localparam int EVT_SRC_MATCH = 2;
  localparam int EVT_SRC_INGRESS = 3;
  localparam int NUM_INIT = 3;

  // configuration and run
  cfg_t                 cfg;
  logic                 run;
  logic [NUM_PORTS-1:0] port_now;
  logic [NUM_PORTS-1:0] port_live;
  logic [NUM_INIT-1:0]  init_done;

  // events
  logic [NUM_EVT_SRC-1:0] evt_valid;
  evt_t [NUM_EVT_SRC-1:0] evt;
  logic [NUM_EVT_SRC-1:0] evt_ready;

  // packet ids
  logic                 id_valid;
  logic [PKT_ID_W-1:0]  id;
  logic [GEN_W-1:0]     id_gen;
  logic                 id_take;
  trk_rec_t             id_rec;
  logic [PKT_ID_W:0]    ids_free;
  logic                 stale_ack;

  // class map
  logic                                    class_wr_valid;
  logic [NUM_CLASSES-1:0]                  class_wr_map;
  logic                                    class_wr_done;
  logic [NUM_CLASSES-1:0]                  class_wr_refused;
  logic [NUM_CLASSES-1:0]                  class_map;
  logic [NUM_CLASSES-1:0][ORD_COUNT_W-1:0] ord_count;

  // flow table
  logic                 flow_lk_valid;
  logic [FLOW_W-1:0]    flow_lk_flow;
  logic                 flow_res_valid;
  logic [PORT_W-1:0]    flow_res_port;
  logic                 flow_res_busy;
  logic                 flow_res_frozen;
  logic                 flow_upd_valid;
  logic [FLOW_W-1:0]    flow_upd_flow;
  logic [PORT_W-1:0]    flow_upd_port;
  logic                 flow_upd_send;
  logic                 flow_upd_freeze;
  logic                 flow_dec_valid;
  logic [FLOW_W-1:0]    flow_dec_flow;
  logic                 flow_dec_timeout;
  logic [CLASS_W-1:0]   flow_dec_cls;
  logic                 flow_resume_valid;
  logic [FLOW_W-1:0]    flow_resume_flow;
  logic                 flow_resume_repin;

  // port choice
  logic                 adapt_req_valid;
  logic [VC_W-1:0]      adapt_req_vc;
  logic [6:0]           adapt_req_flits;
  logic                 adapt_sel_valid;
  logic [PORT_W-1:0]    adapt_sel_port;
  logic [NUM_PORTS-1:0] port_down;
  logic [1:0]              ack_port_valid;
  logic [1:0][PORT_W-1:0]  ack_port;

  // egress
  logic [NUM_PORTS-1:0][NUM_DATA_VCS-1:0][7:0] egr_room;
  logic [NUM_PORTS-1:0][7:0]                   egr_rsp_spare;
  logic [NUM_PORTS-1:0]                        egr_alloc_valid;
  logic [NUM_PORTS-1:0][VC_W-1:0]              egr_alloc_vc;
  logic [NUM_PORTS-1:0][6:0]                   egr_alloc_flits;
  logic [NUM_PORTS-1:0]                        egr_wr_valid;
  logic [NUM_PORTS-1:0][FLIT_W-1:0]            egr_wr_data;
  side_t [NUM_PORTS-1:0]                       egr_wr_side;
  logic [NUM_PORTS-1:0]                        ackrec_valid;
  ack_rec_t [NUM_PORTS-1:0]                    ackrec;
  logic [NUM_PORTS-1:0]                        ackrec_ready;
  logic [NUM_PORTS-1:0][7:0]                   egr_depth;
  logic [NUM_PORTS-1:0][CREDIT_W+1:0]          egr_missing;
  logic [NUM_PORTS-1:0]                        egr_cr_ready;
  logic [NUM_PORTS-1:0][HINT_W-1:0]            egr_hint;
  logic [NUM_PORTS-1:0]                        egr_ack_room;
  egr_cnt_t [NUM_PORTS-1:0]                    egr_cnt;

  // ingress to own egress
  logic [NUM_PORTS-1:0] rx_ctrl_valid;
  ctrl_t [NUM_PORTS-1:0] rx_ctrl;
  logic [NUM_PORTS-1:0] cr_due;
  ctrl_t [NUM_PORTS-1:0] cr;
  logic [NUM_PORTS-1:0] cr_sent;
  logic [NUM_PORTS-1:0] peer_restart;

  // ingress to brg_e2e, brg_mctl and brg_eject
  logic [NUM_PORTS-1:0] ack_valid;
  ack_t [NUM_PORTS-1:0] ack;
  logic [NUM_PORTS-1:0] ack_ready;
  logic [NUM_PORTS-1:0] mreq_valid;
  mreq_t [NUM_PORTS-1:0] mreq;
  logic [NUM_PORTS-1:0] mreq_ready;
  ing_cnt_t [NUM_PORTS-1:0] ing_cnt;

  logic [NUM_PORTS-1:0][NUM_DATA_VCS-1:0][NUM_STREAMS-1:0]     ej_q_valid;
  logic [NUM_PORTS-1:0][NUM_DATA_VCS-1:0][NUM_STREAMS-1:0]     ej_q_done;
  rx_meta_t [NUM_PORTS-1:0][NUM_DATA_VCS-1:0][NUM_STREAMS-1:0] ej_q_meta;
  logic [NUM_PORTS-1:0][NUM_STREAMS-1:0]                       ej_q_below_reserve;
  logic [NUM_PORTS-1:0][NUM_STREAMS-1:0][TICKET_W-1:0]         ej_q_succ_ticket;
  logic [NUM_PORTS-1:0][NUM_STREAMS-1:0]                       ej_q_head_succ;
  logic [NUM_PORTS-1:0][NUM_STREAMS-1:0]                       ej_q_head_app;
  logic [NUM_PORTS-1:0][NUM_STREAMS-1:0]                       ej_rd_req;
  logic [NUM_PORTS-1:0][NUM_STREAMS-1:0][DVC_W-1:0]            ej_rd_vc;
  logic [NUM_PORTS-1:0][NUM_STREAMS-1:0]                       ej_rd_grant;
  logic [NUM_PORTS-1:0][NUM_STREAMS-1:0]                       ej_rd_valid;
  rx_meta_t [NUM_PORTS-1:0][NUM_STREAMS-1:0]                   ej_rd_meta;
  logic [NUM_PORTS-1:0][NUM_STREAMS-1:0][FLIT_W-1:0]           ej_rd_data;

  // matching results and deliveries
  logic                           mres_valid;
  mres_t                          mres;
  logic [NUM_STREAMS-1:0]         mdlv_valid;
  mdlv_t [NUM_STREAMS-1:0]        mdlv;
  logic [NUM_STREAMS-1:0]         dlv_valid;
  dlv_ack_t [NUM_STREAMS-1:0]     dlv;
  logic [NUM_STREAMS-1:0]         dlv_ready;
  logic [13:0]                    posted_free;
  logic [13:0]                    unexp_free;

  // per-context counters and context read
  logic                           ctx_cnt_valid;
  ctx_cnt_t                       ctx_cnt;
  logic                           ctx_peek_valid;
  logic [CTX_IDX_W-1:0]           ctx_peek_ctx;
  logic                           ctx_peek_done;
  ctx_peek_t                      ctx_peek;

  // host injection
  brg_host_tx u_host_tx (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_run            (run),
      .i_cfg             (cfg),
      .i_class_wr_valid  (class_wr_valid),
      .i_class_wr_map    (class_wr_map),
      .o_class_wr_done   (class_wr_done),
      .o_class_wr_refused(class_wr_refused),
      .o_class_map       (class_map),
      .o_ord_count       (ord_count),
      .i_inj_tvalid     (i_inj_tvalid),
      .o_inj_tready     (o_inj_tready),
      .i_inj_tdata      (i_inj_tdata),
      .i_inj_tkeep      (i_inj_tkeep),
      .i_inj_tlast      (i_inj_tlast),
      .i_inj_tuser      (i_inj_tuser),
      .o_inj_room       (o_inj_room),
      .i_id_valid       (id_valid),
      .i_id             (id),
      .i_id_gen         (id_gen),
      .o_id_take        (id_take),
      .o_id_rec         (id_rec),
      .o_flow_lk_valid  (flow_lk_valid),
      .o_flow_lk_flow   (flow_lk_flow),
      .i_flow_lk_valid  (flow_res_valid),
      .i_flow_lk_port   (flow_res_port),
      .i_flow_lk_busy   (flow_res_busy),
      .i_flow_lk_frozen (flow_res_frozen),
      .i_flow_dec_valid (flow_dec_valid),
      .i_flow_dec_flow  (flow_dec_flow),
      .i_flow_dec_cls   (flow_dec_cls),
      .o_flow_upd_valid (flow_upd_valid),
      .o_flow_upd_flow  (flow_upd_flow),
      .o_flow_upd_port  (flow_upd_port),
      .o_flow_upd_send  (flow_upd_send),
      .o_flow_upd_freeze(flow_upd_freeze),
      .o_adapt_req_valid(adapt_req_valid),
      .o_adapt_req_vc   (adapt_req_vc),
      .o_adapt_req_flits(adapt_req_flits),
      .i_adapt_valid    (adapt_sel_valid),
      .i_adapt_port     (adapt_sel_port),
      .i_port_down      (port_down),
      .i_egr_room       (egr_room),
      .i_egr_rsp_spare  (egr_rsp_spare),
      .o_egr_alloc_valid(egr_alloc_valid),
      .o_egr_alloc_vc   (egr_alloc_vc),
      .o_egr_alloc_flits(egr_alloc_flits),
      .o_egr_wr_valid   (egr_wr_valid),
      .o_egr_wr_data    (egr_wr_data),
      .o_egr_wr_side    (egr_wr_side),
      .o_evt_valid      (evt_valid[EVT_SRC_HOST_TX]),
      .o_evt            (evt[EVT_SRC_HOST_TX]),
      .i_evt_ready      (evt_ready[EVT_SRC_HOST_TX])
  );

  // ordered flows
  brg_ord_tbl u_ord_tbl (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .o_init_done   (init_done[0]),
      .i_lk_valid    (flow_lk_valid),
      .i_lk_flow     (flow_lk_flow),
      .o_lk_valid    (flow_res_valid),
      .o_lk_port     (flow_res_port),
      .o_lk_busy     (flow_res_busy),
      .o_lk_frozen   (flow_res_frozen),
      .i_upd_valid   (flow_upd_valid),
      .i_upd_flow    (flow_upd_flow),
      .i_upd_port    (flow_upd_port),
      .i_upd_send    (flow_upd_send),
      .i_upd_freeze  (flow_upd_freeze),
      .i_dec_valid   (flow_dec_valid),
      .i_dec_flow    (flow_dec_flow),
      .i_dec_timeout (flow_dec_timeout),
      .i_resume_valid(flow_resume_valid),
      .i_resume_flow (flow_resume_flow),
      .i_resume_repin(flow_resume_repin)
  );

  // port choice
  brg_adapt u_adapt (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg           (cfg),
      .i_link_up       (port_live),
      .i_egr_depth     (egr_depth),
      .i_egr_missing   (egr_missing),
      .i_egr_cr_ready  (egr_cr_ready),
      .i_egr_hint      (egr_hint),
      .i_egr_room      (egr_room),
      .i_egr_ack_room  (egr_ack_room),
      .i_req_valid     (adapt_req_valid),
      .i_req_vc        (adapt_req_vc),
      .i_req_flits     (adapt_req_flits),
      .o_sel_valid     (adapt_sel_valid),
      .o_sel_port      (adapt_sel_port),
      .o_port_down     (port_down),
      .o_ack_port_valid(ack_port_valid),
      .o_ack_port      (ack_port)
  );

  // end-to-end tracking
  brg_e2e u_e2e (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .o_init_done       (init_done[2]),
      .i_run             (run),
      .i_cfg             (cfg),
      .o_id_valid        (id_valid),
      .o_id              (id),
      .o_id_gen          (id_gen),
      .i_id_take         (id_take),
      .i_id_rec          (id_rec),
      .i_ack_valid       (ack_valid),
      .i_ack             (ack),
      .o_ack_ready       (ack_ready),
      .i_dlv_valid       (dlv_valid),
      .i_dlv             (dlv),
      .o_dlv_ready       (dlv_ready),
      .i_ack_port_valid  (ack_port_valid),
      .i_ack_port        (ack_port),
      .o_ackrec_valid    (ackrec_valid),
      .o_ackrec          (ackrec),
      .i_ackrec_ready    (ackrec_ready),
      .o_flow_dec_valid  (flow_dec_valid),
      .o_flow_dec_flow   (flow_dec_flow),
      .o_flow_dec_cls    (flow_dec_cls),
      .o_flow_dec_timeout(flow_dec_timeout),
      .o_evt_valid       (evt_valid[EVT_SRC_E2E]),
      .o_evt             (evt[EVT_SRC_E2E]),
      .i_evt_ready       (evt_ready[EVT_SRC_E2E]),
      .o_ids_free        (ids_free),
      .o_stale_ack       (stale_ack)
  );

  // fabric ports
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    brg_egress u_egress (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_run          (run),
        .i_cfg          (cfg),
        .i_link_now     (port_now[p]),
        .i_link_up      (port_live[p]),
        .i_alloc_valid  (egr_alloc_valid[p]),
        .i_alloc_vc     (egr_alloc_vc[p]),
        .i_alloc_flits  (egr_alloc_flits[p]),
        .i_wr_valid     (egr_wr_valid[p]),
        .i_wr_data      (egr_wr_data[p]),
        .i_wr_side      (egr_wr_side[p]),
        .o_room         (egr_room[p]),
        .o_rsp_spare    (egr_rsp_spare[p]),
        .i_ackrec_valid (ackrec_valid[p]),
        .i_ackrec       (ackrec[p]),
        .o_ackrec_ready (ackrec_ready[p]),
        .i_rx_ctrl_valid(rx_ctrl_valid[p]),
        .i_rx_ctrl      (rx_ctrl[p]),
        .i_cr_due       (cr_due[p]),
        .i_cr           (cr[p]),
        .o_cr_sent      (cr_sent[p]),
        .o_peer_restart (peer_restart[p]),
        .o_tx_valid     (o_tx_valid[p]),
        .o_tx_data      (o_tx_data[p]),
        .o_tx_side      (o_tx_side[p]),
        .i_tx_ready     (i_tx_ready[p]),
        .o_depth        (egr_depth[p]),
        .o_missing      (egr_missing[p]),
        .o_cr_ready     (egr_cr_ready[p]),
        .o_hint         (egr_hint[p]),
        .o_ack_room     (egr_ack_room[p]),
        .o_cnt          (egr_cnt[p])
    );

    brg_ingress #(
        .PORT(PORT_W'(p))
    ) u_ingress (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_run          (run),
        .i_cfg          (cfg),
        .i_link_now     (port_now[p]),
        .i_link_up      (port_live[p]),
        .i_rx_valid     (i_rx_valid[p]),
        .i_rx_data      (i_rx_data[p]),
        .i_rx_side      (i_rx_side[p]),
        .o_rx_ctrl_valid(rx_ctrl_valid[p]),
        .o_rx_ctrl      (rx_ctrl[p]),
        .o_cr_due       (cr_due[p]),
        .o_cr           (cr[p]),
        .i_cr_sent      (cr_sent[p]),
        .i_peer_restart (peer_restart[p]),
        .o_ack_valid    (ack_valid[p]),
        .o_ack          (ack[p]),
        .i_ack_ready    (ack_ready[p]),
        .o_mreq_valid   (mreq_valid[p]),
        .o_mreq         (mreq[p]),
        .i_mreq_ready   (mreq_ready[p]),
        .o_ej_q_valid   (ej_q_valid[p]),
        .o_ej_q_done    (ej_q_done[p]),
        .o_ej_q_meta    (ej_q_meta[p]),
        .o_ej_q_below_reserve(ej_q_below_reserve[p]),
        .o_ej_q_succ_ticket(ej_q_succ_ticket[p]),
        .o_ej_q_head_succ(ej_q_head_succ[p]),
        .o_ej_q_head_app(ej_q_head_app[p]),
        .i_ej_rd_req    (ej_rd_req[p]),
        .i_ej_rd_vc     (ej_rd_vc[p]),
        .o_ej_rd_grant  (ej_rd_grant[p]),
        .o_ej_rd_valid  (ej_rd_valid[p]),
        .o_ej_rd_meta   (ej_rd_meta[p]),
        .o_ej_rd_data   (ej_rd_data[p]),
        .o_evt_valid    (evt_valid[EVT_SRC_INGRESS+p]),
        .o_evt          (evt[EVT_SRC_INGRESS+p]),
        .i_evt_ready    (evt_ready[EVT_SRC_INGRESS+p]),
        .o_cnt          (ing_cnt[p])
    );
  end

  // host ejection
  brg_eject u_eject (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_run       (run),
      .i_cfg       (cfg),
      .i_q_valid   (ej_q_valid),
      .i_q_done    (ej_q_done),
      .i_q_meta    (ej_q_meta),
      .i_q_below_reserve(ej_q_below_reserve),
      .i_q_succ_ticket(ej_q_succ_ticket),
      .i_q_head_succ(ej_q_head_succ),
      .i_q_head_app(ej_q_head_app),
      .o_rd_req    (ej_rd_req),
      .o_rd_vc     (ej_rd_vc),
      .i_rd_grant  (ej_rd_grant),
      .i_rd_valid  (ej_rd_valid),
      .i_rd_meta   (ej_rd_meta),
      .i_rd_data   (ej_rd_data),
      .o_ej_tvalid (o_ej_tvalid),
      .i_ej_tready (i_ej_tready),
      .o_ej_tdata  (o_ej_tdata),
      .o_ej_tkeep  (o_ej_tkeep),
      .o_ej_tlast  (o_ej_tlast),
      .o_ej_tuser  (o_ej_tuser),
      .i_mres_valid(mres_valid),
      .i_mres      (mres),
      .o_mdlv_valid(mdlv_valid),
      .o_mdlv      (mdlv),
      .o_dlv_valid (dlv_valid),
      .o_dlv       (dlv),
      .i_dlv_ready (dlv_ready)
  );

  // tag matching
  brg_match u_match (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_run              (run),
      .i_cfg              (cfg),
      .o_init_done        (init_done[1]),
      .i_mreq_valid       (mreq_valid),
      .i_mreq             (mreq),
      .o_mreq_ready       (mreq_ready),
      .i_cmd_tvalid       (i_cmd_tvalid),
      .o_cmd_tready       (o_cmd_tready),
      .i_cmd_tdata        (i_cmd_tdata),
      .o_mres_valid       (mres_valid),
      .o_mres             (mres),
      .i_mdlv_valid       (mdlv_valid),
      .i_mdlv             (mdlv),
      .o_flow_resume_valid(flow_resume_valid),
      .o_flow_resume_flow (flow_resume_flow),
      .o_flow_resume_repin(flow_resume_repin),
      .o_evt_valid        (evt_valid[EVT_SRC_MATCH]),
      .o_evt              (evt[EVT_SRC_MATCH]),
      .i_evt_ready        (evt_ready[EVT_SRC_MATCH]),
      .o_posted_free      (posted_free),
      .o_unexp_free       (unexp_free),
      .o_ctx_cnt_valid    (ctx_cnt_valid),
      .o_ctx_cnt          (ctx_cnt),
      .i_ctx_peek_valid   (ctx_peek_valid),
      .i_ctx_peek_ctx     (ctx_peek_ctx),
      .o_ctx_peek_done    (ctx_peek_done),
      .o_ctx_peek         (ctx_peek)
  );

  // registers, event merge and interrupt
  brg_csr #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_EVT_SRC(NUM_EVT_SRC),
      .NUM_INIT   (NUM_INIT)
  ) u_csr (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_axil_awvalid  (i_axil_awvalid),
      .o_axil_awready  (o_axil_awready),
      .i_axil_awaddr   (i_axil_awaddr),
      .i_axil_wvalid   (i_axil_wvalid),
      .o_axil_wready   (o_axil_wready),
      .i_axil_wdata    (i_axil_wdata),
      .i_axil_wstrb    (i_axil_wstrb),
      .o_axil_bvalid   (o_axil_bvalid),
      .i_axil_bready   (i_axil_bready),
      .o_axil_bresp    (o_axil_bresp),
      .i_axil_arvalid  (i_axil_arvalid),
      .o_axil_arready  (o_axil_arready),
      .i_axil_araddr   (i_axil_araddr),
      .o_axil_rvalid   (o_axil_rvalid),
      .i_axil_rready   (i_axil_rready),
      .o_axil_rdata    (o_axil_rdata),
      .o_axil_rresp    (o_axil_rresp),
      .o_cfg           (cfg),
      .i_init_done     (init_done),
      .o_run           (run),
      .o_port_now      (port_now),
      .o_port_live     (port_live),
      .o_class_wr_valid  (class_wr_valid),
      .o_class_wr_map    (class_wr_map),
      .i_class_wr_done   (class_wr_done),
      .i_class_wr_refused(class_wr_refused),
      .i_class_map       (class_map),
      .i_ord_count       (ord_count),
      .i_evt_valid     (evt_valid),
      .i_evt           (evt),
      .o_evt_ready     (evt_ready),
      .o_evt_tvalid    (o_evt_tvalid),
      .i_evt_tready    (i_evt_tready),
      .o_evt_tdata     (o_evt_tdata),
      .o_irq           (o_irq),
      .i_link_up       (i_link_up),
      .i_cr_ready      (egr_cr_ready),
      .i_ids_free      (ids_free),
      .i_stale_ack     (stale_ack),
      .i_posted_free   (posted_free),
      .i_unexp_free    (unexp_free),
      .i_ing_cnt       (ing_cnt),
      .i_egr_cnt       (egr_cnt),
      .i_ctx_cnt_valid (ctx_cnt_valid),
      .i_ctx_cnt       (ctx_cnt),
      .i_mdlv_valid    (mdlv_valid),
      .i_mdlv          (mdlv),
      .o_ctx_peek_valid(ctx_peek_valid),
      .o_ctx_peek_ctx  (ctx_peek_ctx),
      .i_ctx_peek_done (ctx_peek_done),
      .i_ctx_peek      (ctx_peek)
  );

endmodule
