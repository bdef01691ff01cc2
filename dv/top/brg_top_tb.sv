module brg_top_tb;
  import brg_top_env_pkg::*;

  logic clk;
  brg_top_if bus_a (.clk(clk));
  brg_top_if bus_b (.clk(clk));

  initial clk = 1'b0;
  always #1 clk = ~clk;

  brg_top u_top_a (
      .i_clk         (clk),
      .i_rst_n       (bus_a.rst_n),
      .i_inj_tvalid  (bus_a.inj_tvalid),
      .o_inj_tready  (bus_a.inj_tready),
      .i_inj_tdata   (bus_a.inj_tdata),
      .i_inj_tkeep   (bus_a.inj_tkeep),
      .i_inj_tlast   (bus_a.inj_tlast),
      .i_inj_tuser   (bus_a.inj_tuser),
      .o_inj_room    (bus_a.inj_room),
      .o_ej_tvalid   (bus_a.ej_tvalid),
      .i_ej_tready   (bus_a.ej_tready),
      .o_ej_tdata    (bus_a.ej_tdata),
      .o_ej_tkeep    (bus_a.ej_tkeep),
      .o_ej_tlast    (bus_a.ej_tlast),
      .o_ej_tuser    (bus_a.ej_tuser),
      .i_cmd_tvalid  (bus_a.cmd_tvalid),
      .o_cmd_tready  (bus_a.cmd_tready),
      .i_cmd_tdata   (bus_a.cmd_tdata),
      .o_evt_tvalid  (bus_a.evt_tvalid),
      .i_evt_tready  (bus_a.evt_tready),
      .o_evt_tdata   (bus_a.evt_tdata),
      .o_irq         (bus_a.irq),
      .i_axil_awvalid(bus_a.axil_awvalid),
      .o_axil_awready(bus_a.axil_awready),
      .i_axil_awaddr (bus_a.axil_awaddr),
      .i_axil_wvalid (bus_a.axil_wvalid),
      .o_axil_wready (bus_a.axil_wready),
      .i_axil_wdata  (bus_a.axil_wdata),
      .i_axil_wstrb  (bus_a.axil_wstrb),
      .o_axil_bvalid (bus_a.axil_bvalid),
      .i_axil_bready (bus_a.axil_bready),
      .o_axil_bresp  (bus_a.axil_bresp),
      .i_axil_arvalid(bus_a.axil_arvalid),
      .o_axil_arready(bus_a.axil_arready),
      .i_axil_araddr (bus_a.axil_araddr),
      .o_axil_rvalid (bus_a.axil_rvalid),
      .i_axil_rready (bus_a.axil_rready),
      .o_axil_rdata  (bus_a.axil_rdata),
      .o_axil_rresp  (bus_a.axil_rresp),
      .o_tx_valid    (bus_a.tx_valid),
      .o_tx_data     (bus_a.tx_data),
      .o_tx_side     (bus_a.tx_side),
      .i_tx_ready    (bus_a.tx_ready),
      .i_rx_valid    (bus_a.rx_valid),
      .i_rx_data     (bus_a.rx_data),
      .i_rx_side     (bus_a.rx_side),
      .i_link_up     (bus_a.link_up)
  );

  brg_top u_top_b (
      .i_clk         (clk),
      .i_rst_n       (bus_b.rst_n),
      .i_inj_tvalid  (bus_b.inj_tvalid),
      .o_inj_tready  (bus_b.inj_tready),
      .i_inj_tdata   (bus_b.inj_tdata),
      .i_inj_tkeep   (bus_b.inj_tkeep),
      .i_inj_tlast   (bus_b.inj_tlast),
      .i_inj_tuser   (bus_b.inj_tuser),
      .o_inj_room    (bus_b.inj_room),
      .o_ej_tvalid   (bus_b.ej_tvalid),
      .i_ej_tready   (bus_b.ej_tready),
      .o_ej_tdata    (bus_b.ej_tdata),
      .o_ej_tkeep    (bus_b.ej_tkeep),
      .o_ej_tlast    (bus_b.ej_tlast),
      .o_ej_tuser    (bus_b.ej_tuser),
      .i_cmd_tvalid  (bus_b.cmd_tvalid),
      .o_cmd_tready  (bus_b.cmd_tready),
      .i_cmd_tdata   (bus_b.cmd_tdata),
      .o_evt_tvalid  (bus_b.evt_tvalid),
      .i_evt_tready  (bus_b.evt_tready),
      .o_evt_tdata   (bus_b.evt_tdata),
      .o_irq         (bus_b.irq),
      .i_axil_awvalid(bus_b.axil_awvalid),
      .o_axil_awready(bus_b.axil_awready),
      .i_axil_awaddr (bus_b.axil_awaddr),
      .i_axil_wvalid (bus_b.axil_wvalid),
      .o_axil_wready (bus_b.axil_wready),
      .i_axil_wdata  (bus_b.axil_wdata),
      .i_axil_wstrb  (bus_b.axil_wstrb),
      .o_axil_bvalid (bus_b.axil_bvalid),
      .i_axil_bready (bus_b.axil_bready),
      .o_axil_bresp  (bus_b.axil_bresp),
      .i_axil_arvalid(bus_b.axil_arvalid),
      .o_axil_arready(bus_b.axil_arready),
      .i_axil_araddr (bus_b.axil_araddr),
      .o_axil_rvalid (bus_b.axil_rvalid),
      .i_axil_rready (bus_b.axil_rready),
      .o_axil_rdata  (bus_b.axil_rdata),
      .o_axil_rresp  (bus_b.axil_rresp),
      .o_tx_valid    (bus_b.tx_valid),
      .o_tx_data     (bus_b.tx_data),
      .o_tx_side     (bus_b.tx_side),
      .i_tx_ready    (bus_b.tx_ready),
      .i_rx_valid    (bus_b.rx_valid),
      .i_rx_data     (bus_b.rx_data),
      .i_rx_side     (bus_b.rx_side),
      .i_link_up     (bus_b.link_up)
  );

  // inputs start in reset with every valid low
  task automatic quiet_inputs(virtual brg_top_if bus);
    bus.rst_n = 1'b0;
    bus.inj_tvalid = '0;
    bus.inj_tdata = '0;
    bus.inj_tkeep = '0;
    bus.inj_tlast = '0;
    bus.inj_tuser = '0;
    bus.ej_tready = '0;
    bus.cmd_tvalid = 1'b0;
    bus.cmd_tdata = '0;
    bus.evt_tready = 1'b0;
    bus.axil_awvalid = 1'b0;
    bus.axil_awaddr = '0;
    bus.axil_wvalid = 1'b0;
    bus.axil_wdata = '0;
    bus.axil_wstrb = '0;
    bus.axil_bready = 1'b0;
    bus.axil_arvalid = 1'b0;
    bus.axil_araddr = '0;
    bus.axil_rready = 1'b0;
    bus.tx_ready = '0;
    bus.rx_valid = '0;
    bus.rx_data = '0;
    bus.rx_side = '0;
    bus.link_up = '0;
  endtask

  brg_top_env env;
  brg_top_tests tests;
  string test_name;
  int seed;
  longint watchdog;

  initial begin
    quiet_inputs(bus_a);
    quiet_inputs(bus_b);
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 400000;
    void'($urandom(seed));
    $display("test %s seed %0d watchdog %0d cycles", test_name, seed, watchdog);
    env   = new(bus_a, bus_b);
    tests = new(env);
    fork
      env.run();
      tests.run(test_name);
    join_none
  end

  // cycle watchdog
  initial begin
    longint n;
    n = 0;
    #1;
    while (env == null) #1;
    forever begin
      @(posedge clk);
      n++;
      if (n == watchdog) begin
        $display("FAIL %s: watchdog expired after %0d cycles", test_name, watchdog);
        if (env != null) env.sb.summary();
        $fatal(1, "watchdog");
      end
    end
  end

endmodule
