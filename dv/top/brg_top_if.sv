interface brg_top_if (
    input logic clk
);

  logic          rst_n;

  // host injection
  logic [   1:0] inj_tvalid;
  logic [   1:0] inj_tready;
  logic [1023:0] inj_tdata;
  logic [ 127:0] inj_tkeep;
  logic [   1:0] inj_tlast;
  logic [ 255:0] inj_tuser;
  logic [  15:0] inj_room;

  // host ejection
  logic [   1:0] ej_tvalid;
  logic [   1:0] ej_tready;
  logic [1023:0] ej_tdata;
  logic [ 127:0] ej_tkeep;
  logic [   1:0] ej_tlast;
  logic [   1:0] ej_tuser;

  // receive commands, events and interrupt
  logic          cmd_tvalid;
  logic          cmd_tready;
  logic [ 255:0] cmd_tdata;
  logic          evt_tvalid;
  logic          evt_tready;
  logic [ 127:0] evt_tdata;
  logic          irq;

  // registers
  logic          axil_awvalid;
  logic          axil_awready;
  logic [  15:0] axil_awaddr;
  logic          axil_wvalid;
  logic          axil_wready;
  logic [  31:0] axil_wdata;
  logic [   3:0] axil_wstrb;
  logic          axil_bvalid;
  logic          axil_bready;
  logic [   1:0] axil_bresp;
  logic          axil_arvalid;
  logic          axil_arready;
  logic [  15:0] axil_araddr;
  logic          axil_rvalid;
  logic          axil_rready;
  logic [  31:0] axil_rdata;
  logic [   1:0] axil_rresp;

  // fabric ports
  logic [   3:0] tx_valid;
  logic [2047:0] tx_data;
  logic [  23:0] tx_side;
  logic [   3:0] tx_ready;
  logic [   3:0] rx_valid;
  logic [2047:0] rx_data;
  logic [  23:0] rx_side;
  logic [   3:0] link_up;

endinterface
