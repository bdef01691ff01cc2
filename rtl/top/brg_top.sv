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

  cfg_t                 cfg;
  logic                 run;
  logic [NUM_PORTS-1:0] port_live;
  logic                 evt_ready_unused;

  // register block, event merge and interrupt
  brg_csr #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_EVT_SRC(1),
      .NUM_INIT   (1)
  ) u_csr (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_axil_awvalid(i_axil_awvalid),
      .o_axil_awready(o_axil_awready),
      .i_axil_awaddr (i_axil_awaddr),
      .i_axil_wvalid (i_axil_wvalid),
      .o_axil_wready (o_axil_wready),
      .i_axil_wdata  (i_axil_wdata),
      .i_axil_wstrb  (i_axil_wstrb),
      .o_axil_bvalid (o_axil_bvalid),
      .i_axil_bready (i_axil_bready),
      .o_axil_bresp  (o_axil_bresp),
      .i_axil_arvalid(i_axil_arvalid),
      .o_axil_arready(o_axil_arready),
      .i_axil_araddr (i_axil_araddr),
      .o_axil_rvalid (o_axil_rvalid),
      .i_axil_rready (i_axil_rready),
      .o_axil_rdata  (o_axil_rdata),
      .o_axil_rresp  (o_axil_rresp),
      .o_cfg         (cfg),
      .i_init_done   (1'b1),
      .o_run         (run),
      .o_port_live   (port_live),
      .i_evt_valid   (1'b0),
      .i_evt         ('0),
      .o_evt_ready   (evt_ready_unused),
      .o_evt_tvalid  (o_evt_tvalid),
      .i_evt_tready  (i_evt_tready),
      .o_evt_tdata   (o_evt_tdata),
      .o_irq         (o_irq),
      .i_link_up     (i_link_up),
      .i_cr_ready    ('0),
      .i_ids_free    ('0),
      .i_posted_free ('0),
      .i_unexp_free  ('0),
      .i_ing_cnt     ('0),
      .i_egr_cnt     ('0)
  );

  // datapath units not yet part of this build: outputs held idle
  assign o_inj_tready = '0;
  assign o_inj_room   = '0;
  assign o_ej_tvalid  = '0;
  assign o_ej_tdata   = '0;
  assign o_ej_tkeep   = '0;
  assign o_ej_tlast   = '0;
  assign o_ej_tuser   = '0;
  assign o_cmd_tready = 1'b0;
  assign o_tx_valid   = '0;
  assign o_tx_data    = '0;
  assign o_tx_side    = '0;

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{i_inj_tvalid, i_inj_tdata, i_inj_tkeep, i_inj_tlast, i_inj_tuser,
                           i_ej_tready, i_cmd_tvalid, i_cmd_tdata, i_tx_ready, i_rx_valid,
                           i_rx_data, i_rx_side, cfg, run, port_live, evt_ready_unused};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
