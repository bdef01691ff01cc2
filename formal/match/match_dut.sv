module match_dut
  import brg_pkg::*;
#(
    localparam int PORTS = 2,
    localparam int CONTEXTS = 2,
    localparam int WALK_LIMIT = 2,
    localparam int CTX_SEL_W = 1
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_run,
    output logic                    o_init_done,
    input  logic  [      PORTS-1:0] i_mreq_valid,
    input  mreq_t [      PORTS-1:0] i_mreq,
    output logic  [      PORTS-1:0] o_mreq_ready,
    input  logic                    i_cmd_tvalid,
    output logic                    o_cmd_tready,
    input  logic  [     RCMD_W-1:0] i_cmd_tdata,
    output logic                    o_mres_valid,
    output mres_t                   o_mres,
    input  logic  [NUM_STREAMS-1:0] i_mdlv_valid,
    input  mdlv_t [NUM_STREAMS-1:0] i_mdlv,
    output logic                    o_evt_valid,
    output evt_t                    o_evt,
    input  logic                    i_evt_ready
);

  cfg_t                   cfg;
  logic                   flow_resume_valid;
  logic      [FLOW_W-1:0] flow_resume_flow;
  logic                   flow_resume_repin;
  logic      [      13:0] posted_free;
  logic      [      13:0] unexp_free;
  logic                   ctx_cnt_valid;
  ctx_cnt_t               ctx_cnt;
  logic                   ctx_peek_done;
  ctx_peek_t              ctx_peek;

  assign cfg = '0;

  brg_match #(
      .NUM_PORTS     (PORTS),
      .NUM_CTX       (CONTEXTS),
      .POSTED_ENTRIES(4),
      .UNEXP_ENTRIES (4),
      .MATCH_BINS    (2),
      .CHAIN_LIMIT   (4),
      .AGE_WALK_LIMIT(WALK_LIMIT)
  ) u_match (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_run              (i_run),
      .i_cfg              (cfg),
      .o_init_done        (o_init_done),
      .i_mreq_valid       (i_mreq_valid),
      .i_mreq             (i_mreq),
      .o_mreq_ready       (o_mreq_ready),
      .i_cmd_tvalid       (i_cmd_tvalid),
      .o_cmd_tready       (o_cmd_tready),
      .i_cmd_tdata        (i_cmd_tdata),
      .o_mres_valid       (o_mres_valid),
      .o_mres             (o_mres),
      .i_mdlv_valid       (i_mdlv_valid),
      .i_mdlv             (i_mdlv),
      .o_flow_resume_valid(flow_resume_valid),
      .o_flow_resume_flow (flow_resume_flow),
      .o_flow_resume_repin(flow_resume_repin),
      .o_evt_valid        (o_evt_valid),
      .o_evt              (o_evt),
      .i_evt_ready        (i_evt_ready),
      .o_posted_free      (posted_free),
      .o_unexp_free       (unexp_free),
      .o_ctx_cnt_valid    (ctx_cnt_valid),
      .o_ctx_cnt          (ctx_cnt),
      .i_ctx_peek_valid   (1'b0),
      .i_ctx_peek_ctx     (CTX_SEL_W'(0)),
      .o_ctx_peek_done    (ctx_peek_done),
      .o_ctx_peek         (ctx_peek)
  );

endmodule
