module tb_brg_adapt_check (
    input  logic i_clk,
    output logic o_done,
    output int   o_errors
);
  import brg_pkg::*;

  localparam int PORTS = 4;
  localparam int DOWN_LIMIT = 8;

  logic rst_n;
  cfg_t cfg;
  logic [PORTS-1:0] link_up;
  logic [PORTS-1:0][7:0] egr_depth;
  logic [PORTS-1:0][CREDIT_W+1:0] egr_missing;
  logic [PORTS-1:0] egr_cr_ready;
  logic [PORTS-1:0][HINT_W-1:0] egr_hint;
  logic [PORTS-1:0][NUM_DATA_VCS-1:0][7:0] egr_room;
  logic [PORTS-1:0] egr_ack_room;
  logic req_valid;
  logic [VC_W-1:0] req_vc;
  logic [6:0] req_flits;
  logic sel_valid;
  logic [PORT_W-1:0] sel_port;
  logic [PORTS-1:0] port_down;
  logic [1:0] ack_port_valid;
  logic [1:0][PORT_W-1:0] ack_port;

  brg_adapt #(
      .NUM_PORTS(PORTS)
  ) u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_cfg           (cfg),
      .i_link_up       (link_up),
      .i_egr_depth     (egr_depth),
      .i_egr_missing   (egr_missing),
      .i_egr_cr_ready  (egr_cr_ready),
      .i_egr_hint      (egr_hint),
      .i_egr_room      (egr_room),
      .i_egr_ack_room  (egr_ack_room),
      .i_req_valid     (req_valid),
      .i_req_vc        (req_vc),
      .i_req_flits     (req_flits),
      .o_sel_valid     (sel_valid),
      .o_sel_port      (sel_port),
      .o_port_down     (port_down),
      .o_ack_port_valid(ack_port_valid),
      .o_ack_port      (ack_port)
  );

  int errors = 0;
  int model_ptr = 0;
  int choices = 0;
  int ack_checks = 0;
  int ack_second_checks = 0;

  task automatic fail(input string msg);
    errors++;
    if (errors <= 20) $display("FAIL adapt: %s", msg);
  endtask

  function automatic longint cost_of(input int p);
    return (longint'(egr_depth[p]) << cfg.weight_queue) +
        (longint'(egr_missing[p]) << cfg.weight_credit) + (longint'(egr_hint[p]) << cfg.weight_hint);
  endfunction

  function automatic bit usable(input int p);
    return link_up[p] && cfg.port_enable[p] && egr_cr_ready[p];
  endfunction

  // cheapest allowed port, ties to the first at or after the pointer
  function automatic int model_pick(input bit allowed[PORTS], input int ptr);
    int best;
    best = -1;
    for (int k = 0; k < PORTS; k++) begin
      int p;
      p = (ptr + k) % PORTS;
      if (allowed[p] && (best < 0 || cost_of(p) < cost_of(best))) best = p;
    end
    return best;
  endfunction

  function automatic int expect_sel(input int vc, input int flits);
    bit allowed[PORTS];
    for (int p = 0; p < PORTS; p++) begin
      allowed[p] = usable(p) && (int'(egr_room[p][vc]) >= flits);
    end
    return model_pick(allowed, model_ptr);
  endfunction

  function automatic void ack_allowed(output bit allowed[PORTS]);
    for (int p = 0; p < PORTS; p++) allowed[p] = usable(p) && egr_ack_room[p];
  endfunction

  // one request with settled inputs; result read one cycle later
  task automatic request(input int vc, input int flits);
    int exp_port;
    exp_port = expect_sel(vc, flits);
    req_valid = 1'b1;
    req_vc = VC_W'(vc);
    req_flits = 7'(flits);
    @(negedge i_clk);
    req_valid = 1'b0;
    if (exp_port < 0) begin
      if (sel_valid) fail($sformatf("port %0d chosen while every port is masked", sel_port));
    end else begin
      if (!sel_valid || int'(sel_port) != exp_port) begin
        fail($sformatf("chose %0d/%0d, expected port %0d", sel_valid, sel_port, exp_port));
      end
      model_ptr = (exp_port + 1) % PORTS;
      choices++;
    end
  endtask

  task automatic settle();
    repeat (6) @(negedge i_clk);
  endtask

  // Both ack ports of four cycles with settled inputs. The pointer of each
  // choice is the port after the first port of the cycle before, so the first
  // choice is exact from the second cycle on, and the second is the model's
  // pick with the first port taken out.
  task automatic check_ack_port();
    bit allowed[PORTS];
    int ptr;
    int first;
    int second;
    ptr = -1;
    for (int c = 0; c < 4; c++) begin
      ack_allowed(allowed);
      if (ack_port_valid[0]) begin
        if (!allowed[ack_port[0]]) fail($sformatf("ack port %0d not allowed", ack_port[0]));
        first = model_pick(allowed, 0);
        if (cost_of(int'(ack_port[0])) != cost_of(first))
          fail($sformatf("ack port %0d, expected one as cheap as %0d", ack_port[0], first));
        if (ptr >= 0) begin
          first = model_pick(allowed, ptr);
          if (int'(ack_port[0]) != first)
            fail($sformatf("ack port %0d, expected %0d with the pointer at %0d", ack_port[0],
                           first, ptr));
          ack_checks++;
        end
        allowed[ack_port[0]] = 1'b0;
        second = model_pick(allowed, ptr >= 0 ? ptr : 0);
        if (second < 0) begin
          if (ack_port_valid[1])
            fail($sformatf("second ack port %0d offered with one port allowed", ack_port[1]));
        end else if (!ack_port_valid[1]) begin
          fail($sformatf("no second ack port, expected %0d", second));
        end else if (!allowed[ack_port[1]] || cost_of(int'(ack_port[1])) != cost_of(second)) begin
          fail($sformatf("second ack port %0d, expected one as cheap as %0d", ack_port[1], second));
        end else if (ptr >= 0 && int'(ack_port[1]) != second) begin
          fail($sformatf("second ack port %0d, expected %0d with the pointer at %0d",
                         ack_port[1], second, ptr));
        end else if (ptr >= 0) begin
          ack_second_checks++;
        end
        ptr = (int'(ack_port[0]) + 1) % PORTS;
      end else begin
        if (model_pick(allowed, 0) >= 0) fail("no ack port while a port is allowed");
        if (ack_port_valid[1]) fail("second ack port without a first");
      end
      @(negedge i_clk);
    end
  endtask

  task automatic set_all(input int depth, input int miss, input int hint_value);
    for (int p = 0; p < PORTS; p++) begin
      egr_depth[p] = 8'(depth);
      egr_missing[p] = 11'(miss);
      egr_hint[p] = 8'(hint_value);
      egr_room[p][0] = 8'd127;
      egr_room[p][1] = 8'd192;
      egr_ack_room[p] = 1'b1;
      egr_cr_ready[p] = 1'b1;
    end
    link_up = '1;
    cfg.port_enable = '1;
  endtask

  initial begin
    o_done = 1'b0;
    rst_n = 1'b0;
    cfg = '0;
    req_valid = 1'b0;
    req_vc = '0;
    req_flits = '0;
    set_all(0, 0, 0);
    repeat (4) @(negedge i_clk);
    rst_n = 1'b1;
    settle();

    // equal costs rotate
    for (int i = 0; i < 8; i++) request(0, 2);
    // lowest cost wins under each weight
    cfg.weight_queue = 4'd1;
    cfg.weight_credit = 4'd2;
    cfg.weight_hint = 4'd0;
    egr_depth[0] = 8'd10;
    egr_depth[1] = 8'd20;
    egr_depth[2] = 8'd5;
    egr_missing[2] = 11'd3;
    egr_depth[3] = 8'd7;
    egr_hint[3] = 8'd9;
    settle();
    for (int i = 0; i < 4; i++) request(1, 65);
    cfg.weight_hint = 4'd4;
    settle();
    for (int i = 0; i < 4; i++) request(0, 1);
    cfg.weight_queue = 4'd15;
    cfg.weight_credit = 4'd15;
    cfg.weight_hint = 4'd15;
    egr_depth = '{8'd192, 8'd192, 8'd192, 8'd192};
    egr_missing = '{11'd2047, 11'd0, 11'd2047, 11'd5};
    egr_hint = '{8'd255, 8'd255, 8'd0, 8'd255};
    settle();
    for (int i = 0; i < 4; i++) request(1, 3);
    check_ack_port();

    // ties among two cheapest ports keep rotating between them
    cfg.weight_queue  = 4'd0;
    cfg.weight_credit = 4'd0;
    cfg.weight_hint   = 4'd0;
    set_all(4, 0, 0);
    egr_depth[1] = 8'd3;
    egr_depth[3] = 8'd3;
    settle();
    for (int i = 0; i < 6; i++) request(0, 8);

    // masks: link, enable, credits, room
    set_all(10, 0, 0);
    egr_depth[2] = 8'd1;
    settle();
    request(0, 4);
    link_up[2] = 1'b0;
    settle();
    request(0, 4);
    link_up[2] = 1'b1;
    cfg.port_enable[2] = 1'b0;
    settle();
    request(0, 4);
    if (!port_down[2]) fail("disabled port not reported down");
    cfg.port_enable[2] = 1'b1;
    egr_cr_ready[2] = 1'b0;
    settle();
    request(0, 4);
    if (port_down[2]) fail("port without credits reported down");
    egr_cr_ready[2] = 1'b1;
    egr_room[2][0]  = 8'd3;
    settle();
    request(0, 4);
    request(0, 3);
    request(1, 65);
    // a slow port with a large deficit is still chosen when it is the only one
    set_all(50, 0, 0);
    cfg.weight_credit = 4'd3;
    egr_missing[1] = 11'd200;
    for (int p = 0; p < PORTS; p++) egr_room[p][1] = (p == 1) ? 8'd192 : 8'd10;
    settle();
    request(1, 40);
    // nothing qualifies
    egr_cr_ready = '0;
    settle();
    request(1, 1);
    check_ack_port();

    // ack port choice follows its own mask
    set_all(10, 0, 0);
    egr_depth[0] = 8'd2;
    egr_ack_room[0] = 1'b0;
    egr_depth[3] = 8'd4;
    settle();
    check_ack_port();
    if (int'(ack_port[0]) != 3) fail($sformatf("ack port %0d, expected 3", ack_port[0]));
    if (!ack_port_valid[1] || int'(ack_port[1]) == 0)
      fail($sformatf("second ack port %0d/%0d, port 0 has no room", ack_port_valid[1], ack_port[1]));
    egr_ack_room = 4'b0100;
    settle();
    check_ack_port();
    if (ack_port_valid != 2'b01 || int'(ack_port[0]) != 2)
      fail($sformatf("ack ports %0b %0d, only port 2 has room", ack_port_valid, ack_port[0]));

    // a falling link is masked within the limit while requests run every cycle
    set_all(10, 0, 0);
    egr_depth[1] = 8'd0;
    settle();
    begin
      int since;
      link_up[1] = 1'b0;
      since = 0;
      for (int i = 0; i < 20; i++) begin
        req_valid = 1'b1;
        req_vc = '0;
        req_flits = 7'd2;
        @(negedge i_clk);
        since++;
        if (since >= DOWN_LIMIT) begin
          if (sel_valid && sel_port == 2'd1) fail("down port chosen past the limit");
          if (!port_down[1]) fail("port down not reported within the limit");
        end
      end
      req_valid  = 1'b0;
      link_up[1] = 1'b1;
    end
    // the pointer moved without the model: start again from reset
    rst_n = 1'b0;
    @(negedge i_clk);
    rst_n = 1'b1;
    model_ptr = 0;

    // random settled inputs against the model
    for (int r = 0; r < 300; r++) begin
      cfg.weight_queue  = 4'($urandom_range(3));
      cfg.weight_credit = 4'($urandom_range(3));
      cfg.weight_hint   = 4'($urandom_range(3));
      for (int p = 0; p < PORTS; p++) begin
        egr_depth[p] = 8'($urandom_range(8));
        egr_missing[p] = 11'($urandom_range(4));
        egr_hint[p] = 8'($urandom_range(4));
        egr_room[p][0] = 8'($urandom_range(127));
        egr_room[p][1] = 8'($urandom_range(192));
        egr_ack_room[p] = ($urandom_range(4) != 0);
        egr_cr_ready[p] = ($urandom_range(6) != 0);
        link_up[p] = ($urandom_range(6) != 0);
        cfg.port_enable[p] = ($urandom_range(8) != 0);
      end
      settle();
      check_ack_port();
      for (int i = 0; i < 3; i++) request($urandom_range(1), $urandom_range(65, 1));
    end

    if (choices < 300) fail($sformatf("only %0d choices checked", choices));
    if (ack_second_checks < 300)
      fail($sformatf("only %0d second ack ports checked", ack_second_checks));
    $display("adapt: %0d choices, %0d first and %0d second ack ports checked", choices, ack_checks,
             ack_second_checks);
    o_errors = errors;
    o_done   = 1'b1;
  end

endmodule
