module brg_flow_pair
  import brg_pkg::*;
  import brg_host_tx_pkg::*;
#(
    parameter int NUM_PORTS = brg_pkg::NUM_PORTS,
    parameter int FLOW_W    = brg_pkg::FLOW_W,
    parameter int NUM_FLOWS = 1 << FLOW_W
) (
    input  logic                                              i_clk,
    input  logic                                              i_rst_n,
    input  logic                                              i_run,
    input  logic                                              i_class_wr_valid,
    input  logic     [NUM_CLASSES-1:0]                        i_class_wr_map,
    output logic                                              o_class_wr_done,
    output logic     [NUM_CLASSES-1:0]                        o_class_wr_refused,
    output logic     [NUM_CLASSES-1:0]                        o_class_map,
    output logic     [NUM_CLASSES-1:0][ ORD_COUNT_W-1:0]      o_ord_count,
    input  logic     [NUM_STREAMS-1:0]                        i_ord_valid,
    input  logic     [NUM_STREAMS-1:0][     CLASS_W-1:0]      i_ord_cls,
    output logic     [NUM_STREAMS-1:0][   ORD_SEQ_W-1:0]      o_ord_seq,
    input  logic     [NUM_STREAMS-1:0][ NUM_CLASSES-1:0]      i_head_valid,
    input  desc_t    [NUM_STREAMS-1:0][ NUM_CLASSES-1:0]      i_head_desc,
    input  desc_t    [NUM_STREAMS-1:0][ NUM_CLASSES-1:0]      i_next_desc,
    output logic     [NUM_STREAMS-1:0]                        o_pop_valid,
    output logic     [    CLASS_W-1:0]                        o_pop_cls,
    output logic     [NUM_STREAMS-1:0]                        o_commit_valid,
    output logic     [    CLASS_W-1:0]                        o_commit_cls,
    output logic     [NUM_STREAMS-1:0]                        o_rewind_valid,
    output logic     [    CLASS_W-1:0]                        o_rewind_cls,
    output logic     [NUM_STREAMS-1:0][      SLOT_W-1:0]      o_rewind_hdr,
    input  logic     [NUM_STREAMS-1:0][     FLITS_W-1:0]      i_eng_rem,
    input  logic     [NUM_STREAMS-1:0]                        i_eng_go,
    input  logic     [NUM_STREAMS-1:0]                        i_eng_drop,
    input  logic     [NUM_STREAMS-1:0][      PORT_W-1:0]      i_eng_port,
    output logic     [NUM_STREAMS-1:0]                        o_start_valid,
    output start_t                                            o_start,
    input  logic                                              i_id_valid,
    input  logic     [   PKT_ID_W-1:0]                        i_id,
    input  logic     [      GEN_W-1:0]                        i_id_gen,
    output logic                                              o_id_take,
    output trk_rec_t                                          o_id_rec,
    input  logic                                              i_flow_dec_valid,
    input  logic     [     FLOW_W-1:0]                        i_flow_dec_flow,
    input  logic     [    CLASS_W-1:0]                        i_flow_dec_cls,
    output logic                                              o_adapt_req_valid,
    output logic     [       VC_W-1:0]                        o_adapt_req_vc,
    output logic     [            6:0]                        o_adapt_req_flits,
    input  logic                                              i_adapt_valid,
    input  logic     [     PORT_W-1:0]                        i_adapt_port,
    input  logic     [  NUM_PORTS-1:0]                        i_port_down,
    input  logic     [  NUM_PORTS-1:0][NUM_DATA_VCS-1:0][7:0] i_egr_room,
    input  logic     [  NUM_PORTS-1:0][             7:0]      i_egr_rsp_spare,
    input  logic     [  NUM_PORTS-1:0][MERGE_COUNT_W-1:0]     i_merge_count,
    output logic     [  NUM_PORTS-1:0]                        o_egr_alloc_valid,
    output logic     [  NUM_PORTS-1:0][        VC_W-1:0]      o_egr_alloc_vc,
    output logic     [  NUM_PORTS-1:0][             6:0]      o_egr_alloc_flits,
    output logic                                              o_evt_valid,
    output logic     [   STREAM_W-1:0]                        o_evt_stream,
    output evt_t                                              o_evt,
    input  logic                                              i_evt_ready,
    output logic                                              o_init_done,
    input  logic                                              i_dec_timeout,
    input  logic                                              i_resume_valid,
    input  logic     [     FLOW_W-1:0]                        i_resume_flow,
    input  logic                                              i_resume_repin
);

  // flow lookup and update, wired between these two units only, as in brg_top
  logic              lk_valid;
  logic [FLOW_W-1:0] lk_flow;
  logic              res_valid;
  logic [PORT_W-1:0] res_port;
  logic              res_busy;
  logic              res_frozen;
  logic              upd_valid;
  logic [FLOW_W-1:0] upd_flow;
  logic [PORT_W-1:0] upd_port;
  logic              upd_send;
  logic              upd_freeze;

  brg_host_tx_dispatch #(
      .NUM_PORTS(NUM_PORTS),
      .FLOW_W   (FLOW_W)
  ) u_dispatch (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_run             (i_run),
      .i_class_wr_valid  (i_class_wr_valid),
      .i_class_wr_map    (i_class_wr_map),
      .o_class_wr_done   (o_class_wr_done),
      .o_class_wr_refused(o_class_wr_refused),
      .o_class_map       (o_class_map),
      .o_ord_count       (o_ord_count),
      .i_ord_valid       (i_ord_valid),
      .i_ord_cls         (i_ord_cls),
      .o_ord_seq         (o_ord_seq),
      .i_head_valid      (i_head_valid),
      .i_head_desc       (i_head_desc),
      .i_next_desc       (i_next_desc),
      .o_pop_valid       (o_pop_valid),
      .o_pop_cls         (o_pop_cls),
      .o_commit_valid    (o_commit_valid),
      .o_commit_cls      (o_commit_cls),
      .o_rewind_valid    (o_rewind_valid),
      .o_rewind_cls      (o_rewind_cls),
      .o_rewind_hdr      (o_rewind_hdr),
      .i_eng_rem         (i_eng_rem),
      .i_eng_go          (i_eng_go),
      .i_eng_drop        (i_eng_drop),
      .i_eng_port        (i_eng_port),
      .o_start_valid     (o_start_valid),
      .o_start           (o_start),
      .i_id_valid        (i_id_valid),
      .i_id              (i_id),
      .i_id_gen          (i_id_gen),
      .o_id_take         (o_id_take),
      .o_id_rec          (o_id_rec),
      .o_flow_lk_valid   (lk_valid),
      .o_flow_lk_flow    (lk_flow),
      .i_flow_lk_valid   (res_valid),
      .i_flow_lk_port    (res_port),
      .i_flow_lk_busy    (res_busy),
      .i_flow_lk_frozen  (res_frozen),
      .i_flow_dec_valid  (i_flow_dec_valid),
      .i_flow_dec_flow   (i_flow_dec_flow),
      .i_flow_dec_cls    (i_flow_dec_cls),
      .o_flow_upd_valid  (upd_valid),
      .o_flow_upd_flow   (upd_flow),
      .o_flow_upd_port   (upd_port),
      .o_flow_upd_send   (upd_send),
      .o_flow_upd_freeze (upd_freeze),
      .o_adapt_req_valid (o_adapt_req_valid),
      .o_adapt_req_vc    (o_adapt_req_vc),
      .o_adapt_req_flits (o_adapt_req_flits),
      .i_adapt_valid     (i_adapt_valid),
      .i_adapt_port      (i_adapt_port),
      .i_port_down       (i_port_down),
      .i_egr_room        (i_egr_room),
      .i_egr_rsp_spare   (i_egr_rsp_spare),
      .i_merge_count     (i_merge_count),
      .o_egr_alloc_valid (o_egr_alloc_valid),
      .o_egr_alloc_vc    (o_egr_alloc_vc),
      .o_egr_alloc_flits (o_egr_alloc_flits),
      .o_evt_valid       (o_evt_valid),
      .o_evt_stream      (o_evt_stream),
      .o_evt             (o_evt),
      .i_evt_ready       (i_evt_ready)
  );

  brg_ord_tbl #(
      .NUM_FLOWS(NUM_FLOWS),
      .FLOW_W   (FLOW_W)
  ) u_ord_tbl (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .o_init_done   (o_init_done),
      .i_lk_valid    (lk_valid),
      .i_lk_flow     (lk_flow),
      .o_lk_valid    (res_valid),
      .o_lk_port     (res_port),
      .o_lk_busy     (res_busy),
      .o_lk_frozen   (res_frozen),
      .i_upd_valid   (upd_valid),
      .i_upd_flow    (upd_flow),
      .i_upd_port    (upd_port),
      .i_upd_send    (upd_send),
      .i_upd_freeze  (upd_freeze),
      .i_dec_valid   (i_flow_dec_valid),
      .i_dec_flow    (i_flow_dec_flow),
      .i_dec_timeout (i_dec_timeout),
      .i_resume_valid(i_resume_valid),
      .i_resume_flow (i_resume_flow),
      .i_resume_repin(i_resume_repin)
  );

endmodule
