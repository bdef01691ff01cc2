// two instances, their hosts and the fabric, stepped once per clock
class brg_top_env;
  virtual brg_top_if vif[2];
  brg_top_sb sb;
  brg_top_fabric fab;
  brg_inj_host inj[2];
  brg_ej_host ej[2];
  brg_cmd_host cmd[2];
  brg_evt_host evt[2];
  brg_axil_host axil[2];

  longint cycle;
  int reset_left[2];
  bit in_reset[2];
  int reset_low_cycles[2];
  longint t_reset_end[2];
  brg_axil_req after_reset[2];
  brg_pkt inj_after_reset[2][$];
  bit [255:0] cmd_after_reset[2][$];
  int raw_port[2];
  bit [511:0] raw_flit[2];
  bit [5:0] raw_side[2];
  int timeout_ticks;
  int quiet_ticks;

  function new(virtual brg_top_if vif_a, virtual brg_top_if vif_b);
    vif[0] = vif_a;
    vif[1] = vif_b;
    sb = new();
    sb.nid[0] = 20'h00A11;
    sb.nid[1] = 20'h00B22;
    fab = new(vif_a, vif_b, sb);
    sb.nid[2] = fab.c_nid;
    for (int i = 0; i < 2; i++) begin
      inj[i]  = new(vif[i], sb, i);
      ej[i]   = new(vif[i], sb, i);
      cmd[i]  = new(vif[i], sb, i);
      evt[i]  = new(vif[i], sb, i);
      axil[i] = new(vif[i], sb, i);
    end
    timeout_ticks = 64;
    quiet_ticks   = 1;
    raw_port = '{-1, -1};
  endfunction

  task run();
    forever begin
      @(posedge vif[0].clk);
      step();
    end
  endtask

  // nothing is accepted or sent while an instance is held in reset
  function void check_reset_quiet(int i);
    if (vif[i].rst_n || reset_low_cycles[i] < 2) return;
    if (vif[i].inj_tready != 0 || vif[i].cmd_tready || vif[i].axil_awready || vif[i].axil_wready ||
        vif[i].axil_arready || vif[i].evt_tvalid || vif[i].ej_tvalid != 0 || vif[i].tx_valid != 0)
      sb.fail($sformatf("inst %0d: a ready or valid is high during reset", i));
    sb.checks++;
  endfunction

  function void step();
    cycle++;
    sb.now = cycle;
    for (int i = 0; i < 2; i++) begin
      reset_low_cycles[i] = vif[i].rst_n ? 0 : reset_low_cycles[i] + 1;
      check_reset_quiet(i);
      if (in_reset[i] || !vif[i].rst_n) begin
        ej[i].held_valid  = '{0, 0};
        evt[i].held_valid = 0;
        continue;
      end
      inj[i].sample(cycle);
      ej[i].sample(cycle);
      cmd[i].sample(cycle);
      evt[i].sample(cycle);
      axil[i].sample(cycle);
      fab.sample(i, cycle);
      sb.on_link(i, vif[i].link_up);
    end
    fab.advance(cycle);
    sb.tick();
    for (int i = 0; i < 2; i++) begin
      if (reset_left[i] > 0) begin
        if (!in_reset[i]) begin
          in_reset[i] = 1;
          inj[i].reset();
          ej[i].reset();
          cmd[i].reset();
          evt[i].reset();
          axil[i].reset();
          sb.on_reset(i);
          fab.on_reset(i);
        end
        reset_left[i]--;
        vif[i].rst_n <= 0;
      end else if (in_reset[i]) begin
        in_reset[i] = 0;
        t_reset_end[i] = cycle;
        vif[i].rst_n <= 1;
        if (after_reset[i] != null) axil[i].queue.push_back(after_reset[i]);
        after_reset[i] = null;
        foreach (inj_after_reset[i][k])
          inj[i].queue[inj_after_reset[i][k].stream].push_back(inj_after_reset[i][k]);
        inj_after_reset[i].delete();
        foreach (cmd_after_reset[i][k]) cmd[i].queue.push_back(cmd_after_reset[i][k]);
        cmd_after_reset[i].delete();
        // the fabric skips this send slot, so the raw flit takes the port for the cycle
        if (raw_port[i] >= 0) fab.link[i][raw_port[i]].rx_acc = -fab.link[i][raw_port[i]].duty;
      end
      inj[i].drive();
      ej[i].drive();
      cmd[i].drive();
      evt[i].drive();
      axil[i].drive();
      fab.drive(i, cycle);
      if (raw_port[i] >= 0 && !in_reset[i] && t_reset_end[i] == cycle) begin
        vif[i].rx_valid[raw_port[i]] <= 1'b1;
        vif[i].rx_data[raw_port[i]*512+:512] <= raw_flit[i];
        vif[i].rx_side[raw_port[i]*6+:6] <= raw_side[i];
        raw_port[i] = -1;
      end
    end
  endfunction

  task wait_cycles(int n);
    repeat (n) @(posedge vif[0].clk);
  endtask

  task reset_inst(int i, int low, brg_axil_req first = null);
    after_reset[i] = first;
    reset_left[i]  = low;
    wait_cycles(low + 2);
  endtask

  function brg_axil_req make_req(bit write, bit [15:0] addr, bit [31:0] data = 0,
                                 bit [3:0] strb = 4'hF);
    brg_axil_req r;
    r = new();
    r.write = write;
    r.addr = addr;
    r.data = data;
    r.strb = strb;
    return r;
  endfunction

  task wait_req(int i, brg_axil_req r, int limit = 20000);
    int n;
    n = 0;
    while (!r.done && n < limit) begin
      wait_cycles(1);
      n++;
    end
    if (!r.done)
      sb.fail($sformatf("inst %0d: AXI access to %h not completed in %0d cycles", i, r.addr, limit
              ));
  endtask

  task write_reg(int i, bit [15:0] addr, bit [31:0] data, output bit [1:0] resp,
                 input bit [3:0] strb = 4'hF);
    brg_axil_req r;
    r = make_req(1, addr, data, strb);
    axil[i].queue.push_back(r);
    wait_req(i, r);
    resp = r.resp;
  endtask

  task read_reg(int i, bit [15:0] addr, output bit [31:0] data, output bit [1:0] resp);
    brg_axil_req r;
    r = make_req(0, addr);
    axil[i].queue.push_back(r);
    wait_req(i, r);
    data = r.data;
    resp = r.resp;
  endtask

  task write_ok(int i, bit [15:0] addr, bit [31:0] data);
    bit [1:0] resp;
    write_reg(i, addr, data, resp);
    if (resp != 2'b00)
      sb.fail($sformatf("inst %0d: write of %h to %h answered %0d", i, data, addr, resp));
  endtask

  task read_ok(int i, bit [15:0] addr, output bit [31:0] data);
    bit [1:0] resp;
    read_reg(i, addr, data, resp);
    if (resp != 2'b00) sb.fail($sformatf("inst %0d: read of %h answered %0d", i, addr, resp));
  endtask

  task configure(int i);
    write_ok(i, R_LOCAL_NID, 32'(sb.nid[i]));
    write_ok(i, R_TIMEOUT, timeout_ticks);
    write_ok(i, R_QUIET, quiet_ticks);
    write_ok(i, R_CONTROL, 1);
  endtask

  task wait_ports(int i, bit [3:0] ports, int limit = 20000);
    bit [31:0] status;
    int n;
    n = 0;
    status = '0;
    while (n < limit) begin
      read_ok(i, R_PORT_STATUS, status);
      if (status[3:0] == ports && status[7:4] == ports) break;
      wait_cycles(64);
      n += 64;
    end
    if (status[3:0] != ports || status[7:4] != ports)
      sb.fail($sformatf("inst %0d: PORT_STATUS %h, ports %h not up with credits", i, status, ports
              ));
  endtask

  // reset, configure, staggered link-up, INIT and the quiet time
  task bringup();
    for (int i = 0; i < 2; i++) reset_left[i] = 16 + 4 * i;
    wait_cycles(30);
    configure(0);
    configure(1);
    for (int k = 0; k < 2 * M_PORTS; k++) begin
      wait_cycles($urandom_range(60));
      fab.set_link(k % 2, k / 2, 1, cycle);
    end
    wait_ports(0, 4'hF);
    wait_ports(1, 4'hF);
    wait_cycles(quiet_ticks * M_TICK_CYCLES + 200);
  endtask

  function send_t cmd_of(int dst, int cls, bit ordered, int len, bit [2:0] opcode = OPC_DATA,
                         bit [15:0] ctx = 0, bit [23:0] rank = 0, bit [31:0] tag = 0);
    send_t c;
    c.dst_nid = sb.nid[dst];
    c.cls = 3'(cls);
    c.ordered = ordered;
    c.ctx = ctx;
    c.rank = rank;
    c.tag = tag;
    c.opcode = opcode;
    c.len = 13'(len);
    c.cookie = 0;
    return c;
  endfunction

  // a DATA packet with its serial number in the tag
  function brg_pkt send(int src, int stream, int dst, int cls, bit ordered, int len,
                        int nbeats = -1);
    send_t  c;
    brg_pkt p;
    c = cmd_of(dst, cls, ordered, len);
    c.tag = 32'(sb.serial_next);
    c.rank = 24'($urandom);
    c.ctx = 16'($urandom);
    p = sb.make_pkt(src, stream, c, nbeats);
    inj[src].queue[stream].push_back(p);
    return p;
  endfunction

  function brg_pkt send_cmd(int src, int stream, send_t c, int nbeats = -1);
    brg_pkt p;
    p = sb.make_pkt(src, stream, c, nbeats);
    inj[src].queue[stream].push_back(p);
    return p;
  endfunction

  function void post_cmd(int i, bit [2:0] op, bit [15:0] ctx, bit [23:0] rank = 0,
                         bit [31:0] tag = 0, bit [31:0] cookie = 0, bit any_src = 0,
                         bit any_tag = 0, bit repin = 0, bit [31:0] mask = 0);
    rcmd_t r;
    r.mask = mask;
    r.op = op;
    r.ctx = ctx;
    r.rank = rank;
    r.tag = tag;
    r.cookie = cookie;
    r.any_src = any_src;
    r.any_tag = any_tag;
    r.repin = repin;
    cmd[i].queue.push_back(rcmd_pack(r));
  endfunction

  function int hosts_busy();
    int n;
    n = 0;
    for (int i = 0; i < 2; i++) for (int s = 0; s < M_STREAMS; s++) n += inj[i].pending(s);
    return n;
  endfunction

  task drain(int limit);
    int n;
    n = 0;
    while (n < limit && (hosts_busy() > 0 || sb.open_count() > 0 || fab.busy() > 0)) begin
      wait_cycles(100);
      n += 100;
    end
    if (n >= limit)
      sb.fail($sformatf(
              "drain: %0d packets open, %0d queued at hosts, %0d in the fabric after %0d cycles",
              sb.open_count(),
              hosts_busy(),
              fab.busy(),
              limit
              ));
    if (n >= limit) sb.list_open(10);
  endtask
endclass
