
module tb_csr;
  import brg_pkg::*;

  localparam int PORTS = 4;
  localparam int WATCHDOG = 200000;

  // expected register table of the specification
  typedef struct {
    logic [15:0] addr;
    logic [31:0] reset;
    logic [31:0] writable;
    string       name;
  } reg_t;

  reg_t regs[$];

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic          awvalid, awready, wvalid, wready, bvalid, bready;
  logic   [15:0] awaddr, araddr;
  logic   [31:0] wdata, rdata;
  logic   [ 3:0] wstrb;
  logic   [ 1:0] bresp, rresp;
  logic          arvalid, arready, rvalid, rready;
  logic          evt_tvalid, evt_tready, irq;
  logic [127:0] evt_tdata;
  logic [PORTS-1:0] link_up;
  logic         cmd_tvalid = 1'b0;
  logic         cmd_tready;
  logic [255:0] cmd_tdata = '0;
  logic [PORTS-1:0] tx_valid;
  logic [PORTS-1:0][FLIT_W-1:0] tx_data;
  side_t [PORTS-1:0] tx_side;
  logic [PORTS-1:0] tx_ready = '1;
  logic [PORTS-1:0] rx_valid = '0;
  logic [PORTS-1:0][FLIT_W-1:0] rx_data = '0;
  side_t [PORTS-1:0] rx_side = '0;

  int errors = 0;
  int checks = 0;
  int cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  brg_top u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_inj_tvalid  ('0),
      .o_inj_tready  (),
      .i_inj_tdata   ('0),
      .i_inj_tkeep   ('0),
      .i_inj_tlast   ('0),
      .i_inj_tuser   ('0),
      .o_inj_room    (),
      .o_ej_tvalid   (),
      .i_ej_tready   ('1),
      .o_ej_tdata    (),
      .o_ej_tkeep    (),
      .o_ej_tlast    (),
      .o_ej_tuser    (),
      .i_cmd_tvalid  (cmd_tvalid),
      .o_cmd_tready  (cmd_tready),
      .i_cmd_tdata   (cmd_tdata),
      .o_evt_tvalid  (evt_tvalid),
      .i_evt_tready  (evt_tready),
      .o_evt_tdata   (evt_tdata),
      .o_irq         (irq),
      .i_axil_awvalid(awvalid),
      .o_axil_awready(awready),
      .i_axil_awaddr (awaddr),
      .i_axil_wvalid (wvalid),
      .o_axil_wready (wready),
      .i_axil_wdata  (wdata),
      .i_axil_wstrb  (wstrb),
      .o_axil_bvalid (bvalid),
      .i_axil_bready (bready),
      .o_axil_bresp  (bresp),
      .i_axil_arvalid(arvalid),
      .o_axil_arready(arready),
      .i_axil_araddr (araddr),
      .o_axil_rvalid (rvalid),
      .i_axil_rready (rready),
      .o_axil_rdata  (rdata),
      .o_axil_rresp  (rresp),
      .o_tx_valid    (tx_valid),
      .o_tx_data     (tx_data),
      .o_tx_side     (tx_side),
      .i_tx_ready    (tx_ready),
      .i_rx_valid    (rx_valid),
      .i_rx_data     (rx_data),
      .i_rx_side     (rx_side),
      .i_link_up     (link_up)
  );

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("FAIL %s", what);
    end
  endtask

  task automatic write(input logic [15:0] addr, input logic [31:0] data, input logic [3:0] strb,
                       output logic [1:0] resp);
    awvalid <= 1'b1;
    awaddr  <= addr;
    wvalid  <= 1'b1;
    wdata   <= data;
    wstrb   <= strb;
    do @(posedge clk); while (!(awready && wready));
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    bready  <= 1'b1;
    do @(posedge clk); while (!bvalid);
    resp = bresp;
    bready <= 1'b0;
    @(posedge clk);
  endtask

  task automatic read(input logic [15:0] addr, output logic [31:0] data, output logic [1:0] resp);
    arvalid <= 1'b1;
    araddr  <= addr;
    do @(posedge clk); while (!arready);
    arvalid <= 1'b0;
    rready  <= 1'b1;
    do @(posedge clk); while (!rvalid);
    data = rdata;
    resp = rresp;
    rready <= 1'b0;
    @(posedge clk);
  endtask

  task automatic reset_block();
    rst_n   <= 1'b0;
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    bready  <= 1'b0;
    arvalid <= 1'b0;
    rready  <= 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // an access presented in the first cycle after reset ends
  task automatic test_first_cycle();
    logic [31:0] data;
    logic [ 1:0] resp;
    rst_n   <= 1'b0;
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    arvalid <= 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    read(16'h0000, data, resp);
    check(data == 32'h4252_4754 && resp == 2'b00, $sformatf("first-cycle read of ID gave %h/%0d", data, resp));
    reset_block();
    write(16'h000C, 32'h000A_BCDE, 4'hF, resp);
    check(resp == 2'b00, "first-cycle write response");
    read(16'h000C, data, resp);
    check(data == 32'h000A_BCDE, $sformatf("first-cycle write of LOCAL_NID read back %h", data));
  endtask

  task automatic test_regs();
    logic [31:0] data;
    logic [ 1:0] resp;
    reset_block();
    foreach (regs[i]) begin
      read(regs[i].addr, data, resp);
      check(data == regs[i].reset && resp == 2'b00,
            $sformatf("%s reset %h, expected %h", regs[i].name, data, regs[i].reset));
    end
    foreach (regs[i]) begin
      logic [31:0] value;
      value = $urandom();
      write(regs[i].addr, value, 4'hF, resp);
      check(resp == 2'b00, $sformatf("%s write response %0d", regs[i].name, resp));
      read(regs[i].addr, data, resp);
      check(data == ((value & regs[i].writable) | (regs[i].reset & ~regs[i].writable)),
            $sformatf("%s wrote %h read %h", regs[i].name, value, data));
      write(regs[i].addr, regs[i].reset, 4'hF, resp);
    end
    // byte strobes
    write(16'h0020, 32'h0000_1234, 4'hF, resp);
    write(16'h0020, 32'h0000_AB00, 4'b0010, resp);
    read(16'h0020, data, resp);
    check(data == 32'h0000_AB34, $sformatf("TIMEOUT after byte write %h", data));
    // unlisted addresses
    read(16'h0048, data, resp);
    check(resp == 2'b10 && data == 0, $sformatf("unlisted read gave %h/%0d", data, resp));
    read(16'h00A0, data, resp);
    check(resp == 2'b10, "past the last ordered count is unlisted");
    write(16'h4000, 32'hFFFF_FFFF, 4'hF, resp);
    check(resp == 2'b10, "unlisted write response");
    read(16'h0124, data, resp);
    check(resp == 2'b00 && data == 0, "port 0 DISCARD counter readable and zero");
    read(16'h0128, data, resp);
    check(resp == 2'b00 && data == 0, "port 0 EVT_LOST counter readable and zero");
    read(16'h012C, data, resp);
    check(resp == 2'b10, "past the last port counter is unlisted");
    // context window after reset: context 0 disabled, counters zero
    write(16'h0300, 32'h0, 4'hF, resp);
    for (int k = 0; k < 9; k++) begin
      read(16'h0320 + 16'(4 * k), data, resp);
      check(resp == 2'b00 && data == 0, $sformatf("context 0 counter %0d read %h/%0d", k, data, resp));
    end
    read(16'h0344, data, resp);
    check(resp == 2'b10, "past the last context counter is unlisted");
    read(16'h0304, data, resp);
    check(resp == 2'b00 && data == 0, $sformatf("context 0 state %h/%0d, expected DISABLED", data, resp));
    read(16'h021C, data, resp);
    check(resp == 2'b00 && data == 0, "ERR_LAST3 readable and zero");
    read(16'h0200, data, resp);
    check(resp == 2'b00 && data == 0, "ERR_COUNT zero");
  endtask

  // a read and a write arriving in one cycle: the write goes first
  // a reset while a CLASS_VC write waits for its decision, then an access in
  // the first cycle after the reset ends
  task automatic test_reset_write();
    logic [31:0] data;
    logic [ 1:0] resp;
    reset_block();
    awvalid <= 1'b1;
    awaddr  <= 16'h0010;
    wvalid  <= 1'b1;
    wdata   <= 32'h0F;
    wstrb   <= 4'hF;
    do @(posedge clk); while (!(awready && wready));
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    rst_n   <= 1'b0;
    repeat (5) @(posedge clk);
    check(!bvalid, "write response during reset");
    rst_n <= 1'b1;
    read(16'h0010, data, resp);
    check(data == 32'hF0 && resp == 2'b00, $sformatf("CLASS_VC after a reset in a write read %h/%0d", data, resp));
    read(16'h0044, data, resp);
    check(data == 32'h0 && resp == 2'b00, $sformatf("CLASS_BUSY after the reset read %h/%0d", data, resp));
    for (int c = 0; c < 8; c++) begin
      read(16'h0080 + 16'(4 * c), data, resp);
      check(data == 32'h0 && resp == 2'b00, $sformatf("ORD_COUNT%0d after the reset read %h/%0d", c, data, resp));
    end
    write(16'h0010, 32'h0F, 4'hF, resp);
    check(resp == 2'b00, "CLASS_VC write response after the reset");
    read(16'h0010, data, resp);
    check(data == 32'h0F, $sformatf("CLASS_VC written with every class idle read %h", data));
    write(16'h0010, 32'hF0, 4'hF, resp);
  endtask

  task automatic test_same_cycle();
    logic [31:0] data;
    reset_block();
    @(posedge clk);
    awvalid <= 1'b1;
    awaddr  <= 16'h0028;
    wvalid  <= 1'b1;
    wdata   <= 32'h0000_0077;
    wstrb   <= 4'hF;
    arvalid <= 1'b1;
    araddr  <= 16'h0028;
    bready  <= 1'b1;
    rready  <= 1'b1;
    fork
      begin
        do @(posedge clk); while (!(awready && wready));
        awvalid <= 1'b0;
        wvalid  <= 1'b0;
      end
      begin
        do @(posedge clk); while (!arready);
        arvalid <= 1'b0;
        do @(posedge clk); while (!rvalid);
        data = rdata;
      end
    join
    bready <= 1'b0;
    rready <= 1'b0;
    repeat (3) @(posedge clk);
    check(data == 32'h77, $sformatf("same-cycle read saw %h, write first expects 77", data));
  endtask

  // port up events, interrupt cause and enable
  task automatic test_events();
    logic [31:0] data;
    logic [ 1:0] resp;
    int seen[PORTS];
    reset_block();
    link_up <= 4'b0101;
    evt_tready <= 1'b0;
    write(16'h000C, 32'h1, 4'hF, resp);
    write(16'h0034, 32'h0000_0800, 4'hF, resp);
    repeat (20) @(posedge clk);
    check(!evt_tvalid, "no event before ENABLE");
    check(!irq, "no interrupt before ENABLE");
    write(16'h0008, 32'h1, 4'hF, resp);
    repeat (20) @(posedge clk);
    read(16'h0030, data, resp);
    check(data == 32'h0000_0800, $sformatf("IRQ_CAUSE after port up %h", data));
    check(irq, "interrupt with PORT_UP enabled");
    read(16'h001C, data, resp);
    check(data[3:0] == 4'b0101, $sformatf("PORT_STATUS link bits %h", data));
    evt_tready <= 1'b1;
    foreach (seen[p]) seen[p] = 0;
    for (int n = 0; n < 50; n++) begin
      @(posedge clk);
      if (evt_tvalid) begin
        check(evt_tdata[127:124] == 4'd11, $sformatf("event type %0d, expected PORT_UP", evt_tdata[127:124]));
        seen[evt_tdata[1:0]]++;
      end
    end
    check(seen[0] == 1 && seen[2] == 1 && seen[1] == 0 && seen[3] == 0, "one PORT_UP for ports 0 and 2");
    write(16'h0030, 32'h0000_0800, 4'hF, resp);
    read(16'h0030, data, resp);
    check(data == 0, $sformatf("IRQ_CAUSE after write one to clear %h", data));
    repeat (3) @(posedge clk);
    check(!irq, "interrupt low after clear");
    // link down of port 2, with the event type disabled: nothing sent, no cause
    write(16'h002C, 32'h0000_1BFF, 4'hF, resp);
    link_up <= 4'b0001;
    repeat (20) @(posedge clk);
    check(!evt_tvalid, "disabled PORT_DOWN not sent");
    read(16'h0030, data, resp);
    check(data == 0, "disabled event sets no cause");
    write(16'h002C, 32'h0000_1FFF, 4'hF, resp);
    link_up <= 4'b0000;
    for (int n = 0; n < 30 && !evt_tvalid; n++) @(posedge clk);
    check(evt_tvalid && evt_tdata[127:124] == 4'd10 && evt_tdata[1:0] == 2'd0, "PORT_DOWN of port 0");
  endtask

  // receive command: any_src 108, any_tag 107, ctx 106:91, rank 90:67, tag 66:35,
  // cookie 34:3, op 2:0
  task automatic send_cmd(input logic [2:0] op, input logic [15:0] ctx, input logic [23:0] rank,
                          input logic [31:0] tag, input logic [31:0] cookie);
    cmd_tvalid <= 1'b1;
    cmd_tdata  <= {128'b0, 19'b0, 2'b00, ctx, rank, tag, cookie, op};
    do @(posedge clk); while (!cmd_tready);
    cmd_tvalid <= 1'b0;
    @(posedge clk);
  endtask

  task automatic expect_ctx(input int ctx, input int k, input int want);
    logic [31:0] data;
    logic [ 1:0] resp;
    write(16'h0300, 32'(ctx), 4'hF, resp);
    read(16'h0320 + 16'(4 * k), data, resp);
    check(resp == 2'b00 && data == 32'(want),
          $sformatf("context %0d counter %0d read %0d/%0d, expected %0d", ctx, k, data, resp, want));
  endtask

  // context counters and state fed by the matching engine through the top level
  task automatic test_ctx();
    logic [31:0] data;
    logic [ 1:0] resp;
    logic [31:0] first_seq;
    first_seq = 32'hFFFF_FFFE;
    reset_block();
    evt_tready <= 1'b1;
    send_cmd(3'd2, 16'd5, '0, '0, first_seq);
    for (int n = 0; n < 3; n++) send_cmd(3'd0, 16'd5, 24'd7, 32'(100 + n), 32'(n));
    send_cmd(3'd1, 16'd5, 24'd7, 32'd101, 32'd1);
    send_cmd(3'd2, 16'd5, '0, '0, '0);
    send_cmd(3'd0, 16'd6, 24'd7, 32'd100, 32'd9);
    repeat (300) @(posedge clk);
    expect_ctx(5, 0, 3);
    expect_ctx(5, 1, 0);
    expect_ctx(5, 5, 0);
    expect_ctx(5, 7, 1);
    expect_ctx(5, 8, 1);
    expect_ctx(6, 8, 1);
    write(16'h0300, 32'd5, 4'hF, resp);
    read(16'h0304, data, resp);
    check(resp == 2'b00 && data == 32'd1, $sformatf("context 5 state %0d, expected ACTIVE", data));
    read(16'h0308, data, resp);
    check(resp == 2'b00 && data == first_seq + 3,
          $sformatf("context 5 next sequence %h, expected %h", data, first_seq + 3));
    write(16'h0300, 32'h8000_0005, 4'hF, resp);
    for (int k = 0; k < 9; k++) expect_ctx(5, k, 0);
    read(16'h0304, data, resp);
    check(data == 32'd1, "context 5 still ACTIVE after its counters were cleared");
  endtask


  // events as they leave the event stream
  typedef struct {
    logic [127:0] data;
    int           at;
  } evt_rec_t;
  evt_rec_t evt_log[$];

  always @(posedge clk) begin
    if (rst_n && evt_tvalid && evt_tready) evt_log.push_back('{data: evt_tdata, at: cycle});
  end

  localparam logic [3:0] EV_POST_REJECTED = 4'd7;
  localparam logic [3:0] EV_PORT_DOWN = 4'd10;
  localparam logic [3:0] EV_PORT_UP = 4'd11;

  function automatic string port_events(input int port);
    string out;
    out = "";
    foreach (evt_log[i]) begin
      if (evt_log[i].data[1:0] == 2'(port)) begin
        if (evt_log[i].data[127:124] == EV_PORT_DOWN) out = {out, "D"};
        if (evt_log[i].data[127:124] == EV_PORT_UP) out = {out, "U"};
      end
    end
    return out;
  endfunction

  // posts to contexts out of range, each answered by POST_REJECTED with its cookie
  int posts_sent = 0;
  task automatic send_rejected_posts(input int count, input int first_cookie);
    for (int n = 0; n < count; n++) begin
      send_cmd(3'd0, 16'(300 + n % 100), '0, '0, 32'(first_cookie + n));
      posts_sent++;
    end
  endtask

  // the rejected posts from first_cookie on, each once and in order
  task automatic check_rejected(input int count, input int first_cookie);
    int next;
    next = first_cookie;
    foreach (evt_log[i]) begin
      if (evt_log[i].data[127:124] == EV_POST_REJECTED) begin
        check(evt_log[i].data[47:16] == 32'(next),
              $sformatf("POST_REJECTED cookie %0d, expected %0d", evt_log[i].data[47:16], next));
        next++;
      end
    end
    check(next == first_cookie + count,
          $sformatf("%0d POST_REJECTED events, expected %0d", next - first_cookie, count));
  endtask

  task automatic wait_events(input int count, input int limit);
    for (int n = 0; n < limit && evt_log.size() < count; n++) @(posedge clk);
    repeat (50) @(posedge clk);
  endtask

  // enable with every link in link_mask up, and take the PORT_UP events
  task automatic bring_up(input logic [PORTS-1:0] link_mask);
    logic [1:0] resp;
    reset_block();
    link_up <= link_mask;
    evt_tready <= 1'b1;
    write(16'h000C, 32'h1, 4'hF, resp);
    write(16'h0008, 32'h1, 4'hF, resp);
    wait_events($countones(link_mask), 200);
    for (int p = 0; p < PORTS; p++) begin
      check(port_events(p) == (link_mask[p] ? "U" : ""),
            $sformatf("port %0d events after enable %s", p, port_events(p)));
    end
    evt_log.delete();
  endtask

  // hold the event stream and fill the event queue with rejected posts
  task automatic hold_events(input int posts);
    evt_tready <= 1'b0;
    posts_sent = 0;
    fork
      send_rejected_posts(posts, 0);
    join_none
    repeat (300) @(posedge clk);
    check(evt_tvalid, "event stream holds events");
  endtask

  // a flap of port 2 while the event stream is held
  task automatic test_port_flap();
    bring_up(4'b1111);
    hold_events(300);
    link_up[2] <= 1'b0;
    repeat (40) @(posedge clk);
    link_up[2] <= 1'b1;
    repeat (20) @(posedge clk);
    evt_tready <= 1'b1;
    wait_events(302, 20000);
    check(posts_sent == 300, $sformatf("%0d of 300 posts sent", posts_sent));
    check_rejected(300, 0);
    check(port_events(2) == "DU", $sformatf("port 2 events %s, expected DU", port_events(2)));
    for (int p = 0; p < PORTS; p++) begin
      if (p != 2) check(port_events(p) == "", $sformatf("port %0d events %s", p, port_events(p)));
    end
    // the same flap left down
    evt_log.delete();
    hold_events(40);
    link_up[2] <= 1'b0;
    repeat (40) @(posedge clk);
    evt_tready <= 1'b1;
    wait_events(41, 5000);
    check_rejected(40, 0);
    check(port_events(2) == "D", $sformatf("port 2 left down: events %s, expected D", port_events(2)));
  endtask

  // Several flaps per port while the stream is held. Up to fifteen changes
  // wait, and each change after that cancels the last waiting one or waits in
  // its place, with the events of a cancelled pair counted in EVT_LOST.
  localparam int PEND_MAX = 15;

  function automatic string held_events(input int changes, output int lost);
    int waiting;
    string out;
    waiting = 0;
    lost = 0;
    for (int k = 0; k < changes; k++) begin
      if (waiting == PEND_MAX) begin
        waiting--;
        lost += 2;
      end else begin
        waiting++;
      end
    end
    out = "";
    for (int k = 0; k < waiting; k++) out = {out, (k % 2 == 0) ? "D" : "U"};
    return out;
  endfunction

  task automatic test_port_flaps();
    logic [31:0] data;
    logic [1:0] resp;
    int changes[PORTS] = '{2, 15, 16, 19};
    string expect_events[PORTS];
    int expect_lost[PORTS];
    int total;
    total = 40;
    for (int p = 0; p < PORTS; p++) begin
      expect_events[p] = held_events(changes[p], expect_lost[p]);
      total += expect_events[p].len();
    end
    bring_up(4'b1111);
    write(16'h0034, 32'h0000_8000, 4'hF, resp);
    read(16'h0030, data, resp);
    check(data[15] == 1'b0, "EVT_LOST cause clear before the flaps");
    hold_events(40);
    for (int k = 0; k < 19; k++) begin
      for (int p = 0; p < PORTS; p++) begin
        if (k < changes[p]) link_up[p] <= ~link_up[p];
      end
      repeat (3 + k % 4) @(posedge clk);
    end
    repeat (20) @(posedge clk);
    evt_tready <= 1'b1;
    wait_events(total, 5000);
    check_rejected(40, 0);
    for (int p = 0; p < PORTS; p++) begin
      check(port_events(p) == expect_events[p],
            $sformatf("port %0d after %0d changes: events %s, expected %s", p, changes[p],
                      port_events(p), expect_events[p]));
      read(16'h0128 + 16'(64 * p), data, resp);
      check(data == 32'(expect_lost[p]),
            $sformatf("port %0d EVT_LOST %0d, expected %0d", p, data, expect_lost[p]));
    end
    read(16'h0030, data, resp);
    check(data[15] == 1'b1, "IRQ_CAUSE bit 15 after lost port events");
    check(irq, "interrupt with EVT_LOST enabled");
    // with the stream running, each change raises its event
    evt_log.delete();
    link_up <= 4'b1111;
    repeat (10) @(posedge clk);
    link_up <= 4'b0000;
    repeat (30) @(posedge clk);
    check(port_events(0) == "D" && port_events(1) == "UD" && port_events(2) == "D" &&
          port_events(3) == "UD", $sformatf("events with the stream running %s %s %s %s",
          port_events(0), port_events(1), port_events(2), port_events(3)));
  endtask

  // port events follow the links as gated by CONTROL.ENABLE
  task automatic test_enable_events();
    logic [1:0] resp;
    bring_up(4'b0101);
    write(16'h0008, 32'h0, 4'hF, resp);
    wait_events(2, 200);
    check(port_events(0) == "D" && port_events(2) == "D" && port_events(1) == "" &&
          port_events(3) == "", "PORT_DOWN of the live ports when ENABLE clears");
    evt_log.delete();
    link_up <= 4'b0011;
    repeat (60) @(posedge clk);
    check(evt_log.size() == 0, "link changes while ENABLE is 0 raise no event");
    write(16'h0008, 32'h1, 4'hF, resp);
    wait_events(2, 200);
    check(port_events(0) == "U" && port_events(1) == "U" && port_events(2) == "" &&
          port_events(3) == "", "PORT_UP of the live ports when ENABLE is set");
    // clear and set while the event stream is held
    evt_log.delete();
    hold_events(40);
    write(16'h0008, 32'h0, 4'hF, resp);
    write(16'h0008, 32'h1, 4'hF, resp);
    repeat (20) @(posedge clk);
    evt_tready <= 1'b1;
    wait_events(44, 5000);
    check_rejected(40, 0);
    for (int p = 0; p < PORTS; p++) begin
      check(port_events(p) == ((p < 2) ? "DU" : ""),
            $sformatf("port %0d events for ENABLE cleared and set while held: %s", p,
                      port_events(p)));
    end
  endtask

  // flits taken by the fabric on port 2
  typedef struct {
    logic [FLIT_W-1:0] data;
    side_t side;
    int at;
    bit link;
  } tx_rec_t;
  tx_rec_t tx_log[$];
  localparam int TX_PORT = 2;
  bit enabled = 1'b0;
  int valid_down = 0;

  // CONTROL.ENABLE as written, from the cycle after the write handshake
  always @(posedge clk) begin
    if (!rst_n) begin
      enabled <= 1'b0;
    end else if (awvalid && awready && wvalid && wready && awaddr == 16'h0008 && wstrb[0]) begin
      enabled <= wdata[0];
    end
  end

  always @(posedge clk) begin
    if (rst_n && tx_valid[TX_PORT] && !(link_up[TX_PORT] && enabled)) valid_down++;
    if (rst_n && tx_valid[TX_PORT] && tx_ready[TX_PORT]) begin
      tx_log.push_back('{data: tx_data[TX_PORT], side: tx_side[TX_PORT], at: cycle,
                         link: link_up[TX_PORT] && enabled});
    end
  end

  // the first flit taken at or after cycle from: INIT with sequence 0, and no
  // INIT_ACK for the INIT the peer sent before
  task automatic check_first_flit(input int from, input string when);
    ctrl_t c;
    int k;
    k = -1;
    foreach (tx_log[i]) begin
      if (k < 0 && tx_log[i].at >= from) k = i;
    end
    if (k < 0) begin
      check(0, $sformatf("%s: no flit sent", when));
      return;
    end
    c = tx_log[k].data[$bits(ctrl_t)-1:0];
    check(tx_log[k].side.ctrl && c.init && c.init_seq == '0 && !c.init_ack,
          $sformatf("%s: first flit ctrl %0d init %0d seq %0d init_ack %0d, expected INIT 0",
                    when, tx_log[k].side.ctrl, c.init, c.init_seq, c.init_ack));
    for (int i = k; i < tx_log.size(); i++) begin
      c = tx_log[i].data[$bits(ctrl_t)-1:0];
      check(!tx_log[i].side.ctrl || !c.init_ack,
            $sformatf("%s: INIT_ACK in cycle %0d for an INIT from before", when, tx_log[i].at));
    end
  endtask

  task automatic check_no_flit_down();
    foreach (tx_log[i]) begin
      check(tx_log[i].link, $sformatf("flit taken in cycle %0d with the port down", tx_log[i].at));
    end
    check(valid_down == 0, $sformatf("o_tx_valid high in %0d cycles with the port down", valid_down));
  endtask

  // the peer's INIT, with sequence 5 so that it is not a restart
  task automatic peer_init(input int seq);
    ctrl_t c;
    c = '0;
    c.init = 1'b1;
    c.init_seq = 4'(seq);
    c.ret_shared = 9'd100;
    for (int v = 0; v < NUM_VCS; v++) c.ret_rsv[v] = CREDIT_W'(8);
    rx_data[TX_PORT] <= FLIT_W'(c);
    rx_side[TX_PORT] <= '0;
    rx_side[TX_PORT].ctrl <= 1'b1;
    rx_valid[TX_PORT] <= 1'b1;
    @(posedge clk);
    rx_valid[TX_PORT] <= 1'b0;
  endtask

  // control flits held on port 2 when its link drops for one cycle, and when
  // ENABLE clears: nothing is taken from that cycle on, and the first flit
  // afterwards is the new INIT
  task automatic test_link_tx();
    logic [1:0] resp;
    int t;
    tx_ready <= '1;
    tx_ready[TX_PORT] <= 1'b0;
    bring_up(4'b0100);
    for (int n = 0; n < 200 && !tx_valid[TX_PORT]; n++) @(posedge clk);
    check(tx_valid[TX_PORT], "port 2 offers its INIT");
    peer_init(5);
    repeat (20) @(posedge clk);
    tx_log.delete();
    // a drop of one cycle, with the fabric taking flits from that cycle on
    @(negedge clk);
    link_up[TX_PORT] = 1'b0;
    tx_ready[TX_PORT] = 1'b1;
    t = cycle;
    @(negedge clk);
    link_up[TX_PORT] = 1'b1;
    repeat (50) @(posedge clk);
    check_no_flit_down();
    check_first_flit(t, "after a drop of one cycle");
    // ENABLE clears while a repeat of the INIT is held
    tx_ready[TX_PORT] <= 1'b0;
    for (int n = 0; n < 1200 && !tx_valid[TX_PORT]; n++) @(posedge clk);
    check(tx_valid[TX_PORT], "port 2 offers the repeat of its INIT");
    peer_init(6);
    repeat (20) @(posedge clk);
    tx_log.delete();
    awvalid <= 1'b1;
    awaddr  <= 16'h0008;
    wvalid  <= 1'b1;
    wdata   <= 32'h0;
    wstrb   <= 4'hF;
    do @(posedge clk); while (!(awready && wready));
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    tx_ready[TX_PORT] <= 1'b1;
    t = cycle;
    bready <= 1'b1;
    do @(posedge clk); while (!bvalid);
    bready <= 1'b0;
    repeat (20) @(posedge clk);
    check_no_flit_down();
    check(tx_log.size() == 0, $sformatf("%0d flits taken after ENABLE cleared", tx_log.size()));
    write(16'h0008, 32'h1, 4'hF, resp);
    t = cycle;
    repeat (50) @(posedge clk);
    check_no_flit_down();
    check_first_flit(t, "after ENABLE is set again");
  endtask

  initial begin
    string test;
    regs = '{
        '{16'h0000, 32'h4252_4754, 32'h0, "ID"},
        '{16'h0004, 32'h0001_0001, 32'h0, "VERSION"},
        '{16'h0008, 32'h0, 32'h1, "CONTROL"},
        '{16'h000C, 32'h0, 32'h000F_FFFF, "LOCAL_NID"},
        '{16'h0010, 32'hF0, 32'hFF, "CLASS_VC"},
        '{16'h0014, 32'h201, 32'hFFF, "ADAPT_WEIGHT"},
        '{16'h0018, 32'hF, 32'hF, "PORT_ENABLE"},
        '{16'h001C, 32'h0, 32'h0, "PORT_STATUS"},
        '{16'h0020, 32'h800, 32'hFFFF, "TIMEOUT"},
        '{16'h0024, 32'h800, 32'hFFFF, "QUIET"},
        '{16'h0028, 32'h40, 32'hFFFF, "ACK_TIMER"},
        '{16'h002C, 32'h1FFF, 32'h1FFF, "EVENT_ENABLE"},
        '{16'h0034, 32'h0, 32'h9FFF, "IRQ_ENABLE"},
        '{16'h0038, 32'h1000, 32'h0, "ID_STATUS"},
        '{16'h003C, 32'h2000_2000, 32'h0, "STORE_STATUS"},
        '{16'h0040, 32'h0, 32'h0, "STALE_ACK"},
        '{16'h0044, 32'h0, 32'h0, "CLASS_BUSY"},
        '{16'h0080, 32'h0, 32'h0, "ORD_COUNT0"},
        '{16'h0084, 32'h0, 32'h0, "ORD_COUNT1"},
        '{16'h0088, 32'h0, 32'h0, "ORD_COUNT2"},
        '{16'h008C, 32'h0, 32'h0, "ORD_COUNT3"},
        '{16'h0090, 32'h0, 32'h0, "ORD_COUNT4"},
        '{16'h0094, 32'h0, 32'h0, "ORD_COUNT5"},
        '{16'h0098, 32'h0, 32'h0, "ORD_COUNT6"},
        '{16'h009C, 32'h0, 32'h0, "ORD_COUNT7"},
        '{16'h0300, 32'h0, 32'hFF, "CTX_SELECT"}
    };
    link_up = '0;
    evt_tready = 1'b1;
    if (!$value$plusargs("test=%s", test)) test = "csr_regs";
    fork
      begin
        case (test)
          "csr_regs": begin
            test_first_cycle();
            test_regs();
            test_same_cycle();
          end
          "csr_reset_write": test_reset_write();
          "csr_events": test_events();
          "csr_ctx_top": test_ctx();
          "csr_port_flap": test_port_flap();
          "csr_port_flaps": test_port_flaps();
          "csr_enable_events": test_enable_events();
          "csr_link_tx": test_link_tx();
          default: check(0, {"unknown test ", test});
        endcase
      end
      begin
        while (cycle < WATCHDOG) @(posedge clk);
        check(0, "cycle watchdog");
      end
    join_any
    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 10) $display("TEST PASSED");
    else $display("FAIL %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
