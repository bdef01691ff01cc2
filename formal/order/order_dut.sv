module order_dut
  import brg_pkg::*;
#(
    localparam int NUM_FLOWS = 64,
    localparam int FLOW_W = $clog2(NUM_FLOWS)
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    output logic              o_init_done,
    input  logic              i_lk_valid,
    input  logic [FLOW_W-1:0] i_lk_flow,
    output logic              o_lk_valid,
    output logic [PORT_W-1:0] o_lk_port,
    output logic              o_lk_busy,
    output logic              o_lk_frozen,
    input  logic              i_upd_valid,
    input  logic [FLOW_W-1:0] i_upd_flow,
    input  logic [PORT_W-1:0] i_upd_port,
    input  logic              i_upd_send,
    input  logic              i_upd_freeze,
    input  logic              i_dec_valid,
    input  logic [FLOW_W-1:0] i_dec_flow,
    input  logic              i_dec_timeout,
    input  logic              i_resume_valid,
    input  logic [FLOW_W-1:0] i_resume_flow,
    input  logic              i_resume_repin
);

  brg_ord_tbl #(
      .NUM_FLOWS(NUM_FLOWS)
  ) u_ord_tbl (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .o_init_done   (o_init_done),
      .i_lk_valid    (i_lk_valid),
      .i_lk_flow     (i_lk_flow),
      .o_lk_valid    (o_lk_valid),
      .o_lk_port     (o_lk_port),
      .o_lk_busy     (o_lk_busy),
      .o_lk_frozen   (o_lk_frozen),
      .i_upd_valid   (i_upd_valid),
      .i_upd_flow    (i_upd_flow),
      .i_upd_port    (i_upd_port),
      .i_upd_send    (i_upd_send),
      .i_upd_freeze  (i_upd_freeze),
      .i_dec_valid   (i_dec_valid),
      .i_dec_flow    (i_dec_flow),
      .i_dec_timeout (i_dec_timeout),
      .i_resume_valid(i_resume_valid),
      .i_resume_flow (i_resume_flow),
      .i_resume_repin(i_resume_repin)
  );

endmodule
