module eject_dut
  import brg_pkg::*;
  import brg_rx_pkg::*;
#(
    localparam int NUM_PORTS = 2
) (
    input  logic                                                          i_clk,
    input  logic                                                          i_rst_n,
    input  logic     [  NUM_PORTS-1:0][NUM_DATA_VCS-1:0][NUM_STREAMS-1:0] i_q_valid,
    input  logic     [  NUM_PORTS-1:0][NUM_DATA_VCS-1:0][NUM_STREAMS-1:0] i_q_done,
    input  rx_meta_t [  NUM_PORTS-1:0][NUM_DATA_VCS-1:0][NUM_STREAMS-1:0] i_q_meta,
    output logic     [  NUM_PORTS-1:0][ NUM_STREAMS-1:0]                  o_rd_req,
    output logic     [  NUM_PORTS-1:0][ NUM_STREAMS-1:0][      DVC_W-1:0] o_rd_vc,
    input  logic     [  NUM_PORTS-1:0][ NUM_STREAMS-1:0]                  i_rd_grant,
    input  logic     [  NUM_PORTS-1:0][ NUM_STREAMS-1:0]                  i_rd_valid,
    input  rx_meta_t [  NUM_PORTS-1:0][ NUM_STREAMS-1:0]                  i_rd_meta,
    input  logic     [  NUM_PORTS-1:0][ NUM_STREAMS-1:0]                  i_rd_tag,
    output logic     [NUM_STREAMS-1:0]                                    o_ej_tvalid,
    input  logic     [NUM_STREAMS-1:0]                                    i_ej_tready,
    output logic     [NUM_STREAMS-1:0]                                    o_ej_tlast,
    output logic     [NUM_STREAMS-1:0]                                    o_dlv_valid,
    output logic     [NUM_STREAMS-1:0]                                    o_dlv_tag,
    input  logic     [NUM_STREAMS-1:0]                                    i_dlv_ready
);

  // flit data is zero except pkt_id bit 0 of a tagged header
  localparam int TAG_BIT = GEN_W;

  logic     [  NUM_PORTS-1:0][NUM_STREAMS-1:0][FLIT_W-1:0] rd_data;
  dlv_ack_t [NUM_STREAMS-1:0]                              dlv;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        rd_data[p][s] = FLIT_W'(i_rd_tag[p][s]) << TAG_BIT;
      end
    end
    for (int s = 0; s < NUM_STREAMS; s++) begin
      o_dlv_tag[s] = dlv[s].pkt_id[0];
    end
  end

  brg_eject #(
      .NUM_PORTS(NUM_PORTS)
  ) u_eject (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_run       (1'b1),
      .i_cfg       ('0),
      .i_q_valid   (i_q_valid),
      .i_q_done    (i_q_done),
      .i_q_meta    (i_q_meta),
      .i_q_below_reserve('0),
      .i_q_succ_ticket('0),
      .i_q_head_succ('0),
      .i_q_head_app('0),
      .o_rd_req    (o_rd_req),
      .o_rd_vc     (o_rd_vc),
      .i_rd_grant  (i_rd_grant),
      .i_rd_valid  (i_rd_valid),
      .i_rd_meta   (i_rd_meta),
      .i_rd_data   (rd_data),
      .o_ej_tvalid (o_ej_tvalid),
      .i_ej_tready (i_ej_tready),
      .o_ej_tdata  (),
      .o_ej_tkeep  (),
      .o_ej_tlast  (o_ej_tlast),
      .o_ej_tuser  (),
      .i_mres_valid(1'b0),
      .i_mres      ('0),
      .o_mdlv_valid(),
      .o_mdlv      (),
      .o_dlv_valid (o_dlv_valid),
      .o_dlv       (dlv),
      .i_dlv_ready (i_dlv_ready)
  );

endmodule
