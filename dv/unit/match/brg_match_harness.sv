module brg_match_harness
  import brg_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_run,
    input  cfg_t                          i_cfg,
    output logic                          o_init_done,
    input  logic    [    NUM_PORTS-1:0]   i_mreq_valid,
    input  mreq_t   [    NUM_PORTS-1:0]   i_mreq,
    output logic    [    NUM_PORTS-1:0]   o_mreq_ready,
    input  logic                          i_cmd_tvalid,
    output logic                          o_cmd_tready,
    input  logic    [       RCMD_W-1:0]   i_cmd_tdata,
    output logic                          o_mres_valid,
    output mres_t                         o_mres,
    input  logic    [  NUM_STREAMS-1:0]   i_mdlv_valid,
    input  mdlv_t   [  NUM_STREAMS-1:0]   i_mdlv,
    output logic                          o_flow_resume_valid,
    output logic    [       FLOW_W-1:0]   o_flow_resume_flow,
    output logic                          o_flow_resume_repin,
    output logic                          o_evt_valid,
    output evt_t                          o_evt,
    input  logic                          i_evt_ready,
    output logic    [             13:0]   o_posted_free,
    output logic    [             13:0]   o_unexp_free
);

  brg_match u_match (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_run              (i_run),
      .i_cfg              (i_cfg),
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
      .o_flow_resume_valid(o_flow_resume_valid),
      .o_flow_resume_flow (o_flow_resume_flow),
      .o_flow_resume_repin(o_flow_resume_repin),
      .o_evt_valid        (o_evt_valid),
      .o_evt              (o_evt),
      .i_evt_ready        (i_evt_ready),
      .o_posted_free      (o_posted_free),
      .o_unexp_free       (o_unexp_free)
  );

endmodule
