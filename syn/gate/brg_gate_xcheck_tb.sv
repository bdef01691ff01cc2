`timescale 1ns / 1ps

module brg_gate_xcheck_tb;

  // Icarus cannot read brg_pkg, so the widths are repeated here. The build fails on
  // any port width that differs from the netlist.
  localparam int NUM_PORTS = 4;
  localparam int NUM_STREAMS = 2;
  localparam int NUM_CLASSES = 8;
  localparam int FLIT_W = 512;
  localparam int KEEP_W = FLIT_W / 8;
  localparam int CMD_W = 128;
  localparam int RCMD_W = 256;
  localparam int EVT_W = 128;
  localparam int SIDE_W = 6;

  localparam int RESET_CYCLES = 64;
  localparam int RESET_CHECK_CYCLES = 16;
  localparam int MAX_REPORTS = 40;

  logic                               clk;
  logic                               rst_n;
  logic [            NUM_STREAMS-1:0] inj_tready;
  logic [NUM_STREAMS*NUM_CLASSES-1:0] inj_room;
  logic [            NUM_STREAMS-1:0] ej_tvalid;
  logic [     NUM_STREAMS*FLIT_W-1:0] ej_tdata;
  logic [     NUM_STREAMS*KEEP_W-1:0] ej_tkeep;
  logic [            NUM_STREAMS-1:0] ej_tlast;
  logic [            NUM_STREAMS-1:0] ej_tuser;
  logic                               cmd_tready;
  logic                               evt_tvalid;
  logic [                  EVT_W-1:0] evt_tdata;
  logic                               irq;
  logic                               axil_awready;
  logic                               axil_wready;
  logic                               axil_bvalid;
  logic [                        1:0] axil_bresp;
  logic                               axil_arready;
  logic                               axil_rvalid;
  logic [                       31:0] axil_rdata;
  logic [                        1:0] axil_rresp;
  logic [              NUM_PORTS-1:0] tx_valid;
  logic [       NUM_PORTS*FLIT_W-1:0] tx_data;
  logic [       NUM_PORTS*SIDE_W-1:0] tx_side;

  // idle inputs
  // The host and the MACs are ready and every link is up, so that reset is checked
  // with the ports trying to start.
  brg_top u_top (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_inj_tvalid  ({NUM_STREAMS{1'b0}}),
      .o_inj_tready  (inj_tready),
      .i_inj_tdata   ({(NUM_STREAMS * FLIT_W) {1'b0}}),
      .i_inj_tkeep   ({(NUM_STREAMS * KEEP_W) {1'b0}}),
      .i_inj_tlast   ({NUM_STREAMS{1'b0}}),
      .i_inj_tuser   ({(NUM_STREAMS * CMD_W) {1'b0}}),
      .o_inj_room    (inj_room),
      .o_ej_tvalid   (ej_tvalid),
      .i_ej_tready   ({NUM_STREAMS{1'b1}}),
      .o_ej_tdata    (ej_tdata),
      .o_ej_tkeep    (ej_tkeep),
      .o_ej_tlast    (ej_tlast),
      .o_ej_tuser    (ej_tuser),
      .i_cmd_tvalid  (1'b0),
      .o_cmd_tready  (cmd_tready),
      .i_cmd_tdata   ({RCMD_W{1'b0}}),
      .o_evt_tvalid  (evt_tvalid),
      .i_evt_tready  (1'b1),
      .o_evt_tdata   (evt_tdata),
      .o_irq         (irq),
      .i_axil_awvalid(1'b0),
      .o_axil_awready(axil_awready),
      .i_axil_awaddr (16'd0),
      .i_axil_wvalid (1'b0),
      .o_axil_wready (axil_wready),
      .i_axil_wdata  (32'd0),
      .i_axil_wstrb  (4'd0),
      .o_axil_bvalid (axil_bvalid),
      .i_axil_bready (1'b1),
      .o_axil_bresp  (axil_bresp),
      .i_axil_arvalid(1'b0),
      .o_axil_arready(axil_arready),
      .i_axil_araddr (16'd0),
      .o_axil_rvalid (axil_rvalid),
      .i_axil_rready (1'b1),
      .o_axil_rdata  (axil_rdata),
      .o_axil_rresp  (axil_rresp),
      .o_tx_valid    (tx_valid),
      .o_tx_data     (tx_data),
      .o_tx_side     (tx_side),
      .i_tx_ready    ({NUM_PORTS{1'b1}}),
      .i_rx_valid    ({NUM_PORTS{1'b0}}),
      .i_rx_data     ({(NUM_PORTS * FLIT_W) {1'b0}}),
      .i_rx_side     ({(NUM_PORTS * SIDE_W) {1'b0}}),
      .i_link_up     ({NUM_PORTS{1'b1}})
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  int errors;
  int unknown;
  int reports;

  // count the unknown bits of one output, and name it
  task automatic check(input string name, input logic [63:0] value, input int width,
                       input string phase, input int cycle);
    for (int b = 0; b < width; b++) begin
      if (value[b] !== 1'b0 && value[b] !== 1'b1) begin
        unknown++;
        if (phase != "start") begin
          errors++;
          if (reports < MAX_REPORTS) begin
            $display("FAIL %s[%0d] is %b in %s cycle %0d", name, b, value[b], phase, cycle);
            reports++;
          end
        end
      end
    end
  endtask

  task automatic check_all(input string phase, input int cycle);
    check("o_inj_tready", 64'(inj_tready), NUM_STREAMS, phase, cycle);
    check("o_inj_room", 64'(inj_room), NUM_STREAMS * NUM_CLASSES, phase, cycle);
    check("o_ej_tvalid", 64'(ej_tvalid), NUM_STREAMS, phase, cycle);
    check("o_cmd_tready", 64'(cmd_tready), 1, phase, cycle);
    check("o_evt_tvalid", 64'(evt_tvalid), 1, phase, cycle);
    check("o_irq", 64'(irq), 1, phase, cycle);
    check("o_axil_awready", 64'(axil_awready), 1, phase, cycle);
    check("o_axil_wready", 64'(axil_wready), 1, phase, cycle);
    check("o_axil_bvalid", 64'(axil_bvalid), 1, phase, cycle);
    check("o_axil_arready", 64'(axil_arready), 1, phase, cycle);
    check("o_axil_rvalid", 64'(axil_rvalid), 1, phase, cycle);
    check("o_tx_valid", 64'(tx_valid), NUM_PORTS, phase, cycle);
  endtask

  int run_cycles;
  int busy;

  initial begin
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 400;
    errors = 0;
    reports = 0;
    busy = 0;
    rst_n = 1'b0;

    // Before the first edge every flop and macro output is unknown, which shows that
    // the simulation starts from X.
    #0.5;
    unknown = 0;
    check_all("start", 0);
    $display("start: %0d control output bits unknown before the first clock edge", unknown);
    if (unknown == 0) begin
      $display("FAIL no control output is unknown before the first clock edge");
      errors++;
    end

    // reset, checked in its last cycles
    for (int cycle = 0; cycle < RESET_CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle >= RESET_CYCLES - RESET_CHECK_CYCLES) check_all("reset", cycle);
    end
    @(posedge clk);
    #0.1 rst_n = 1'b1;

    // idle after reset
    for (int cycle = 0; cycle < run_cycles; cycle++) begin
      @(negedge clk);
      check_all("run", cycle);
      if (tx_valid !== '0 || ej_tvalid !== '0 || evt_tvalid !== 1'b0 || axil_bvalid !== 1'b0 ||
          axil_rvalid !== 1'b0)
        busy++;
      if (cycle % 1000 == 999)
        $display("run: cycle %0d, %0d unknown bits so far", cycle + 1, errors);
    end

    $display("checked %0d reset and %0d idle cycles, %0d unknown control output bits",
             RESET_CHECK_CYCLES, run_cycles, errors);
    $display("idle cycles with a valid output high: %0d", busy);
    if (errors == 0) $display("TEST PASSED");
    else $display("FAIL %0d unknown control output bits", errors);
    $finish;
  end

endmodule
