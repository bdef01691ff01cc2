// link events with the event stream held, and transmit at link down and CONTROL.ENABLE

// ports of one instance watched at every edge
int watch_inst;
longint watch_cycle;
bit watch_enable;
bit watch_live[M_PORTS];
bit [7:0] watch_history[M_PORTS];
int watch_falls[M_PORTS];
int watch_rises[M_PORTS];
longint watch_fall_at[M_PORTS];
longint watch_rise_at[M_PORTS];
int watch_low[M_PORTS];
int watch_before_fall[M_PORTS];
int watch_sent_low[M_PORTS];
int watch_sent_fall[M_PORTS];
string watch_sent_low_first[M_PORTS];
int watch_run[M_PORTS];
int watch_run_at_fall[M_PORTS];
longint watch_init_at[M_PORTS];
longint watch_init_before_fall[M_PORTS];
bit watch_restored[M_PORTS];
bit watch_tracked[M_PORTS];
int watch_first_seen[M_PORTS];
int watch_first_bad[M_PORTS];
string watch_first_text[M_PORTS];
bit [15:0] watch_inits[M_PORTS];
int watch_stale_acks[M_PORTS];
string watch_stale_text[M_PORTS];

// write handshakes of CONTROL
bit watch_aw_pending;
bit [15:0] watch_aw_addr;
bit watch_w_pending;
bit [31:0] watch_w_data;
bit [3:0] watch_w_strb;
longint watch_control_at;

function string flit_text(bit [511:0] flit, bit [5:0] side_bits);
  side_t sd;
  ctrl_t c;
  sd = side_unpack(side_bits);
  if (!sd.ctrl) return $sformatf("data flit VC %0d head %0d tail %0d", sd.vc, sd.head, sd.tail);
  c = ctrl_unpack(flit);
  return $sformatf(
      "control flit init %0d seq %0d init_ack %0d seq %0d",
      c.init,
      c.init_seq,
      c.init_ack,
      c.init_ack_seq
  );
endfunction

function void watch_start(int inst);
  watch_inst = inst;
  watch_cycle = env.cycle;
  watch_enable = 1;
  watch_aw_pending = 0;
  watch_w_pending = 0;
  watch_control_at = -1;
  for (int p = 0; p < M_PORTS; p++) begin
    watch_live[p] = env.vif[inst].link_up[p];
    watch_history[p] = '0;
    watch_falls[p] = 0;
    watch_rises[p] = 0;
    watch_sent_low[p] = 0;
    watch_sent_fall[p] = 0;
    watch_sent_low_first[p] = "none";
    watch_first_text[p] = "none";
    watch_stale_text[p] = "none";
    watch_run[p] = 0;
    watch_run_at_fall[p] = 0;
    watch_init_at[p] = -1;
    watch_restored[p] = 0;
    watch_tracked[p] = 0;
    watch_first_seen[p] = 0;
    watch_first_bad[p] = 0;
    watch_inits[p] = '0;
    watch_stale_acks[p] = 0;
  end
endfunction

task watch_run_ports();
  forever begin
    @(posedge env.vif[0].clk);
    watch_sample();
  end
endtask

// An edge transfers a flit when o_tx_valid and i_tx_ready are high. A port is live while
// i_link_up is high and CONTROL.ENABLE is set, and ENABLE changes in the cycle after the
// write handshake. After every rise the first flit must be the INIT with sequence 0, and an
// INIT_ACK must name an INIT received since the rise.
function void watch_sample();
  virtual brg_top_if v;
  bit enable_next;
  v = env.vif[watch_inst];
  watch_cycle++;
  enable_next = watch_enable;
  if (v.axil_awvalid && v.axil_awready) begin
    watch_aw_pending = 1;
    watch_aw_addr = v.axil_awaddr;
  end
  if (v.axil_wvalid && v.axil_wready) begin
    watch_w_pending = 1;
    watch_w_data = v.axil_wdata;
    watch_w_strb = v.axil_wstrb;
  end
  if (watch_aw_pending && watch_w_pending) begin
    if (watch_aw_addr == R_CONTROL && watch_w_strb[0]) begin
      enable_next = watch_w_data[0];
      watch_control_at = watch_cycle;
      $display("%s: CONTROL write of %0d, handshake at cycle %0d (env cycle %0d)", name,
               watch_w_data[0], watch_cycle, env.cycle);
    end
    watch_aw_pending = 0;
    watch_w_pending  = 0;
  end

  for (int p = 0; p < M_PORTS; p++) begin
    bit live;
    bit xfer;
    side_t sd;
    side_t rx_sd;
    ctrl_t c;
    bit [511:0] flit;
    live = v.link_up[p] && watch_enable;
    xfer = v.tx_valid[p] && v.tx_ready[p];
    flit = v.tx_data[p*512+:512];
    sd   = side_unpack(v.tx_side[p*6+:6]);
    if (!live) begin
      if (watch_live[p]) begin
        watch_falls[p]++;
        watch_fall_at[p] = watch_cycle;
        watch_low[p] = 0;
        watch_before_fall[p] = $countones(watch_history[p][3:0]);
        watch_run_at_fall[p] = watch_run[p];
        watch_init_before_fall[p] = watch_init_at[p];
        watch_sent_low_first[p] = "none";
        watch_sent_fall[p] = 0;
      end
      watch_low[p]++;
      watch_inits[p] = '0;
      if (xfer) begin
        if (watch_sent_fall[p] == 0)
          watch_sent_low_first[p] = $sformatf(
              "%s at cycle t+%0d",
              flit_text(
                  flit, v.tx_side[p*6+:6]
              ),
              watch_cycle - watch_fall_at[p]
          );
        watch_sent_low[p]++;
        watch_sent_fall[p]++;
        $display("%s: inst %0d port %0d %s transferred while down, cycle t+%0d", name, watch_inst,
                 p, flit_text(flit, v.tx_side[p*6+:6]), watch_cycle - watch_fall_at[p]);
      end
    end else begin
      if (!watch_live[p]) begin
        watch_rises[p]++;
        watch_rise_at[p] = watch_cycle;
        watch_restored[p] = 1;
        watch_tracked[p] = 1;
        watch_inits[p] = '0;
      end
      if (xfer) begin
        if (watch_restored[p]) begin
          watch_first_seen[p]++;
          c = ctrl_unpack(flit);
          if (!sd.ctrl || !c.init || c.init_seq != 0) begin
            watch_first_bad[p]++;
            watch_first_text[p] = $sformatf(
                "%s, %0d cycles after the rise",
                flit_text(
                    flit, v.tx_side[p*6+:6]
                ),
                watch_cycle - watch_rise_at[p]
            );
          end
          watch_restored[p] = 0;
        end
        if (sd.ctrl && watch_tracked[p]) begin
          c = ctrl_unpack(flit);
          if (c.init_ack && !watch_inits[p][c.init_ack_seq]) begin
            watch_stale_acks[p]++;
            watch_stale_text[p] = $sformatf(
                "%s, received INITs since the rise %b",
                flit_text(
                    flit, v.tx_side[p*6+:6]
                ),
                watch_inits[p]
            );
          end
        end
      end
      rx_sd = side_unpack(v.rx_side[p*6+:6]);
      if (v.rx_valid[p] && rx_sd.ctrl) begin
        c = ctrl_unpack(v.rx_data[p*512+:512]);
        if (c.init) begin
          watch_inits[p][c.init_seq] = 1;
          watch_init_at[p] = watch_cycle;
        end
      end
    end
    if (xfer && !sd.ctrl && int'(sd.vc) != VC_ACK) watch_run[p] = sd.head ? 1 : watch_run[p] + 1;
    watch_history[p] = {watch_history[p][6:0], xfer};
    watch_live[p] = live;
  end
  watch_enable = enable_next;
endfunction

// the transmit checks of one port after a fall, from the counts before it
function void watch_judge(int p, string what, int sent_low_before, int first_before,
                          int first_bad_before, int stale_before);
  need(watch_before_fall[p] >= 2, $sformatf(
       "%s: port %0d transferred %0d flits in the 4 cycles before the fall, so the case did not hold a flit ready",
       what,
       p,
       watch_before_fall[p]
       ));
  need(watch_sent_low[p] == sent_low_before, $sformatf(
       "%s: port %0d transferred %0d flits while down with i_tx_ready high (first: %s), expected none from cycle t of the fall",
       what,
       p,
       watch_sent_low[p] - sent_low_before,
       watch_sent_low_first[p]
       ));
  need(watch_first_seen[p] > first_before, $sformatf(
       "%s: port %0d sent no flit after it came back up", what, p));
  need(watch_first_bad[p] == first_bad_before, $sformatf(
       "%s: port %0d first flit after it came back up was a %s, expected the INIT with sequence 0",
       what,
       p,
       watch_first_text[p]
       ));
  need(watch_stale_acks[p] == stale_before, $sformatf(
       "%s: port %0d sent an INIT_ACK for no INIT received since it came back up (%s)",
       what,
       p,
       watch_stale_text[p]
       ));
endfunction

// a 4 KiB packet leaves on port p alone and its link falls after 12 data flits, for low cycles
task drop_mid_packet(int p, int low);
  brg_pkt big;
  int n;
  int falls;
  int sent_low;
  int first;
  int first_bad;
  int stale;
  longint repeats;
  string what;
  what = $sformatf("%s: port %0d down for %0d cycles in mid-packet", name, p, low);
  env.write_ok(0, R_PORT_ENABLE, 32'(1 << p));
  env.wait_cycles(20);
  big = env.send(0, p % 2, 1, p % 4, 0, 4096);
  big.expect_timeout = 1;
  n = 0;
  while (n < 3000 && !(big.sent && big.tx_port == p && watch_run[p] >= 12)) begin
    env.wait_cycles(1);
    n++;
  end
  need(big.sent && big.tx_port == p && watch_run[p] >= 12, $sformatf(
       "%s: the 4 KiB packet was never seen in mid-packet on the port", what));
  falls = watch_falls[p];
  sent_low = watch_sent_low[p];
  first = watch_first_seen[p];
  first_bad = watch_first_bad[p];
  stale = watch_stale_acks[p];
  repeats = env.fab.link[0][p].fabric_repeats;
  env.fab.set_link(0, p, 0, env.cycle);
  env.wait_cycles(low);
  env.fab.set_link(0, p, 1, env.cycle);
  env.wait_ports(0, 4'hF);
  env.wait_cycles(50);
  $display("%s: fell at cycle %0d after %0d data flits, low for %0d cycles", what,
           watch_fall_at[p], watch_run_at_fall[p], watch_low[p]);
  need(watch_falls[p] == falls + 1, $sformatf("%s: the link fall was not seen", what));
  if (low == 1)
    need(watch_low[p] == 1, $sformatf("%s: i_link_up was low for %0d cycles", what, watch_low[p]));
  watch_judge(p, what, sent_low, first, first_bad, stale);
  need(env.fab.link[0][p].fabric_repeats == repeats, $sformatf(
       "%s: the fabric repeated its INIT, so the INIT that arrived with the rise was not answered",
       what
       ));
endtask

// the fabric sends a fresh INIT, and delay cycles after it the link drops for one cycle
task drop_after_peer_init(int p, int delay);
  brg_fab_link l;
  int n;
  int sent_low;
  int first;
  int first_bad;
  int stale;
  longint repeats;
  string what;
  what = $sformatf("%s: port %0d down for one cycle %0d cycles after a peer INIT", name, p, delay);
  l = env.fab.link[0][p];
  sent_low = watch_sent_low[p];
  first = watch_first_seen[p];
  first_bad = watch_first_bad[p];
  stale = watch_stale_acks[p];
  l.reinit();
  n = 0;
  while (!l.in_init_out && n < 3000) begin
    env.wait_cycles(1);
    n++;
  end
  need(l.in_init_out, $sformatf("%s: the fabric did not send its INIT", what));
  env.wait_cycles(delay);
  repeats = l.fabric_repeats;
  env.fab.set_link(0, p, 0, env.cycle);
  env.wait_cycles(1);
  env.fab.set_link(0, p, 1, env.cycle);
  env.wait_ports(0, 4'hF);
  env.wait_cycles(50);
  $display("%s: INIT received at cycle %0d, fell at cycle %0d, first flit after the rise: %s",
           what, watch_init_before_fall[p], watch_fall_at[p],
           watch_first_bad[p] == first_bad ? "the INIT with sequence 0" : watch_first_text[p]);
  need(watch_low[p] == 1, $sformatf("%s: i_link_up was low for %0d cycles", what, watch_low[p]));
  need(watch_sent_low[p] == sent_low, $sformatf(
       "%s: %0d flits transferred while down (first: %s)",
       what,
       watch_sent_low[p] - sent_low,
       watch_sent_low_first[p]
       ));
  need(watch_first_seen[p] > first, $sformatf("%s: no flit after the rise", what));
  need(watch_first_bad[p] == first_bad, $sformatf(
       "%s: first flit after the rise was a %s, expected the INIT with sequence 0",
       what,
       watch_first_text[p]
       ));
  need(watch_stale_acks[p] == stale, $sformatf(
       "%s: INIT_ACK for an INIT from before the drop (%s)", what, watch_stale_text[p]));
  need(l.fabric_repeats == repeats, $sformatf(
       "%s: the fabric repeated its INIT, so the INIT that arrived with the rise was not answered",
       what
       ));
endtask

// CONTROL.ENABLE clears while 4 KiB packets leave on several ports
task enable_clear_mid_packet();
  brg_pkt big[$];
  brg_axil_req clear;
  int busy;
  int n;
  int sent_low[M_PORTS];
  int first[M_PORTS];
  int first_bad[M_PORTS];
  int stale[M_PORTS];
  int falls[M_PORTS];
  string what;
  what = $sformatf("%s: CONTROL.ENABLE cleared in mid-packet", name);
  env.write_ok(0, R_PORT_ENABLE, 32'hF);
  env.wait_cycles(20);
  sb.discard_possible[0] = 1;
  for (int k = 0; k < 4; k++) big.push_back(env.send(0, k % 2, 1, k, 0, 4096));
  busy = 0;
  n = 0;
  while (n < 3000 && busy < 2) begin
    env.wait_cycles(1);
    n++;
    busy = 0;
    for (int p = 0; p < M_PORTS; p++) if (watch_run[p] >= 8 && watch_history[p][0]) busy++;
  end
  need(busy >= 2, $sformatf("%s: fewer than two ports were in mid-packet", what));
  for (int p = 0; p < M_PORTS; p++) begin
    sent_low[p] = watch_sent_low[p];
    first[p] = watch_first_seen[p];
    first_bad[p] = watch_first_bad[p];
    stale[p] = watch_stale_acks[p];
    falls[p] = watch_falls[p];
  end
  watch_control_at = -1;
  clear = env.make_req(1, R_CONTROL, 32'h0);
  env.axil[0].queue.push_back(clear);
  env.wait_req(0, clear);
  env.wait_cycles(100);
  need(watch_control_at > 0, $sformatf("%s: the write handshake was not seen", what));
  for (int p = 0; p < M_PORTS; p++) begin
    $display("%s: port %0d, %0d data flits of its packet, %0d flits in the 4 cycles before", what,
             p, watch_run[p], watch_before_fall[p]);
    need(watch_falls[p] == falls[p] + 1 && watch_fall_at[p] == watch_control_at + 1, $sformatf(
         "%s: port %0d not held down from the cycle after the handshake", what, p));
    need(watch_sent_low[p] == sent_low[p], $sformatf(
         "%s: port %0d transferred %0d flits from the cycle after the write handshake (first: %s), expected none",
         what,
         p,
         watch_sent_low[p] - sent_low[p],
         watch_sent_low_first[p]
         ));
  end
  env.write_ok(0, R_CONTROL, 32'h1);
  env.wait_ports(0, 4'hF);
  env.wait_cycles(50);
  for (int p = 0; p < M_PORTS; p++) begin
    need(watch_first_seen[p] > first[p], $sformatf(
         "%s: port %0d sent no flit after ENABLE was set again", what, p));
    need(watch_first_bad[p] == first_bad[p], $sformatf(
         "%s: port %0d first flit after ENABLE was set again was a %s, expected the INIT with sequence 0",
         what,
         p,
         watch_first_text[p]
         ));
    need(watch_stale_acks[p] == stale[p], $sformatf(
         "%s: port %0d sent an INIT_ACK for no INIT received since ENABLE was set (%s)",
         what,
         p,
         watch_stale_text[p]
         ));
  end
endtask

// no transfer from the cycle in which i_link_up falls, or after the CONTROL.ENABLE write
task link_drop_tx();
  env.timeout_ticks = 4;
  env.bringup();
  sb.allow_timeout = 1;
  sb.allow_loss = 1;
  sb.allow_drop = 1;
  env.inj[0].gap_pct = 0;
  for (int p = 0; p < M_PORTS; p++) begin
    env.fab.link[0][p].duty = 2944;
    env.fab.link[0][p].ready_while_down = 1;
  end
  env.wait_cycles(50);
  watch_start(0);
  fork
    watch_run_ports();
  join_none
  for (int p = 0; p < M_PORTS; p++) drop_mid_packet(p, 60);
  drop_mid_packet(2, 1);
  for (int delay = 0; delay < 6; delay++) drop_after_peer_init(delay % 2 == 0 ? 3 : 1, delay);
  enable_clear_mid_packet();
  env.write_ok(0, R_PORT_ENABLE, 32'hF);
  env.drain(40000);
  finish();
endtask

// PORT_UP and PORT_DOWN events of one port since event index start, as a string of U and D
function string port_events(int inst, int p, int start);
  string s;
  s = "";
  for (int k = start; k < sb.ev_log[inst].size(); k++) begin
    bit [127:0] rec;
    rec = sb.ev_log[inst][k];
    if (int'(rec[1:0]) != p) continue;
    if (rec[127:124] == EV_PORT_DOWN) s = {s, "D"};
    if (rec[127:124] == EV_PORT_UP) s = {s, "U"};
  end
  return s;
endfunction

function int events_of(int inst, bit [3:0] kind, int start);
  int n;
  n = 0;
  for (int k = start; k < sb.ev_log[inst].size(); k++) if (sb.ev_log[inst][k][127:124] == kind) n++;
  return n;
endfunction

// POST commands to contexts out of range until the receive command channel stalls on the
// full event queue
task fill_events(int inst, output int posts);
  int still;
  int accepted;
  posts = 0;
  still = 0;
  while (posts < 3000 && still < 100) begin
    if (env.cmd[inst].queue.size() < 16)
      for (int k = 0; k < 16; k++) begin
        env.post_cmd(inst, RC_POST, 16'(256 + posts % 4096), 24'h5, 32'(posts),
                     32'hF1A0_0000 + 32'(posts));
        posts++;
      end
    accepted = env.cmd[inst].accepted;
    env.wait_cycles(1);
    if (env.cmd[inst].accepted == accepted && env.cmd[inst].queue.size() > 0) still++;
    else still = 0;
  end
  $display("%s: %0d POST commands queued, %0d taken when the command channel stalled", name, posts,
           env.cmd[inst].accepted);
  need(still >= 100, "the receive command channel never stalled on the event queue");
endtask

// changes of its link whose events a port holds while the event queue is full (Events)
localparam int CHANGES_HELD = 15;

// events of link changes that all wait for a full event queue, from a link that is up: a
// further change while CHANGES_HELD wait cancels the last waiting one and is lost with it
function string held_events(int changes, output int lost_down, output int lost_up);
  string waiting[$];
  string s;
  lost_down = 0;
  lost_up   = 0;
  for (int c = 0; c < changes; c++) begin
    string kind;
    string cancelled;
    kind = (c % 2 == 0) ? "D" : "U";
    if (waiting.size() < CHANGES_HELD) begin
      waiting.push_back(kind);
    end else begin
      cancelled = waiting.pop_back();
      if (cancelled == "D") lost_down++;
      else lost_up++;
      if (kind == "D") lost_down++;
      else lost_up++;
    end
  end
  s = "";
  foreach (waiting[k]) s = {s, waiting[k]};
  return s;
endfunction

bit [31:0] lost_before[M_PORTS];

task read_lost(int inst);
  for (int p = 0; p < M_PORTS; p++)
    env.read_ok(inst, port_reg(p, int'(PC_EVT_LOST)), lost_before[p]);
endtask

// release the event stream, then every POST_REJECTED, the expected port events in order, and
// EVT_LOST and IRQ_CAUSE bit 15 for the changes lost
task release_events(int inst, int start, int posts, string expected[M_PORTS],
                    int lost_expected[M_PORTS], string what);
  int n;
  int lost_sum;
  bit [31:0] lost;
  bit [31:0] cause;
  env.evt[inst].ready_pct = 100;
  n = 0;
  while (n < 20000 && events_of(
      inst, EV_POST_REJECTED, start
  ) < posts) begin
    env.wait_cycles(50);
    n += 50;
  end
  env.wait_cycles(500);
  need(events_of(inst, EV_POST_REJECTED, start) == posts, $sformatf(
       "%s: %0d POST_REJECTED events for %0d posts",
       what,
       events_of(
           inst, EV_POST_REJECTED, start
       ),
       posts
       ));
  lost_sum = 0;
  for (int p = 0; p < M_PORTS; p++) begin
    string seen;
    seen = port_events(inst, p, start);
    env.read_ok(inst, port_reg(p, int'(PC_EVT_LOST)), lost);
    $display("%s: port %0d events %s, expected %s, EVT_LOST %0d, expected %0d", what, p, seen,
             expected[p], lost - lost_before[p], lost_expected[p]);
    need(seen == expected[p], $sformatf(
         "%s: inst %0d port %0d raised \"%s\", expected \"%s\" (D PORT_DOWN, U PORT_UP)",
         what,
         inst,
         p,
         seen,
         expected[p]
         ));
    need(lost - lost_before[p] == 32'(lost_expected[p]), $sformatf(
         "%s: EVT_LOST of port %0d rose by %0d, expected %0d",
         what,
         p,
         lost - lost_before[p],
         lost_expected[p]
         ));
    lost_sum += lost_expected[p];
  end
  env.read_ok(inst, R_IRQ_CAUSE, cause);
  need(cause[IRQ_EVT_LOST] == (lost_sum > 0), $sformatf(
       "%s: IRQ_CAUSE %h, EVT_LOST bit expected %0d", what, cause, lost_sum > 0));
  need(env.vif[inst].irq == cause[IRQ_EVT_LOST], $sformatf(
       "%s: o_irq %0d with IRQ_ENABLE bit 15 alone and IRQ_CAUSE %h", what, env.vif[inst].irq, cause
       ));
  if (cause[IRQ_EVT_LOST]) begin
    env.write_ok(inst, R_IRQ_CAUSE, 32'(1) << IRQ_EVT_LOST);
    env.read_ok(inst, R_IRQ_CAUSE, cause);
    env.wait_cycles(2);
    need(!cause[IRQ_EVT_LOST] && !env.vif[inst].irq, $sformatf(
         "%s: IRQ_CAUSE %h and o_irq %0d after the EVT_LOST bit was written",
         what,
         cause,
         env.vif[inst].irq
         ));
  end
endtask

// links of B change while its event stream is held and the event queue is full
task held_changes(int ports[$], int changes, string what);
  int inst;
  int start;
  int posts;
  int taken;
  int lost_down;
  int lost_up;
  string events;
  string expected[M_PORTS];
  int lost_expected[M_PORTS];
  inst = 1;
  read_lost(inst);
  start = sb.ev_log[inst].size();
  env.evt[inst].ready_pct = 0;
  env.wait_cycles(20);
  fill_events(inst, posts);
  taken = env.cmd[inst].accepted;
  for (int c = 0; c < changes; c++) begin
    foreach (ports[k]) begin
      env.fab.set_link(inst, ports[k], 1'(c % 2), env.cycle);
      env.wait_cycles(10);
    end
    env.wait_cycles(40 - 10 * ports.size() > 0 ? 40 - 10 * ports.size() : 0);
    if (c % 2 == 1) env.wait_ports(inst, 4'hF);
  end
  env.wait_cycles(200);
  need(env.cmd[inst].accepted == taken, $sformatf(
       "%s: the event queue drained while held (%0d commands taken)",
       what,
       env.cmd[inst].accepted - taken
       ));
  events = held_events(changes, lost_down, lost_up);
  for (int p = 0; p < M_PORTS; p++) begin
    expected[p] = "";
    lost_expected[p] = 0;
  end
  foreach (ports[k]) begin
    expected[ports[k]] = events;
    lost_expected[ports[k]] = lost_down + lost_up;
    changes_lost[inst][ports[k]][0] += lost_down;
    changes_lost[inst][ports[k]][1] += lost_up;
  end
  release_events(inst, start, posts, expected, lost_expected, what);

  // a link left down comes up with the stream running
  if (changes % 2 == 1) begin
    foreach (ports[k]) env.fab.set_link(inst, ports[k], 1, env.cycle);
    env.wait_ports(inst, 4'hF);
    env.wait_cycles(300);
    foreach (ports[k])
    need(port_events(inst, ports[k], start) == {events, "U"}, $sformatf(
         "%s: port %0d raised \"%s\" once up again, expected \"%s\"",
         what,
         ports[k],
         port_events(
             inst, ports[k], start
         ),
         {
           events, "U"
         }
         ));
  end
endtask

// PORT_DOWN and PORT_UP for every change while the event stream is held, up to the bound of
// the Events section
task port_flap_held();
  env.bringup();
  env.write_ok(1, R_IRQ_ENABLE, 32'(1) << IRQ_EVT_LOST);
  held_changes('{2}, 2, "port_flap_held: port 2 down for 40 cycles");
  held_changes('{1}, 6, "port_flap_held: three flaps of port 1");
  held_changes('{3}, CHANGES_HELD, "port_flap_held: as many changes of port 3 as a port holds");
  held_changes('{0}, CHANGES_HELD + 1, "port_flap_held: one change of port 0 beyond those held");
  held_changes('{2}, CHANGES_HELD + 4, "port_flap_held: four changes of port 2 beyond those held");
  held_changes('{0, 1, 2, 3}, 2, "port_flap_held: one flap of every port");
  finish();
endtask

// PORT_DOWN at an ENABLE clear and PORT_UP at the set for every port whose link is up
task port_enable_events();
  int start;
  int posts;
  int taken;
  string expected[M_PORTS];
  int none[M_PORTS];
  env.bringup();
  for (int p = 0; p < M_PORTS; p++) begin
    expected[p] = "DU";
    none[p] = 0;
  end
  env.write_ok(0, R_IRQ_ENABLE, 32'(1) << IRQ_EVT_LOST);

  // events flowing
  read_lost(0);
  start = sb.ev_log[0].size();
  env.write_ok(0, R_CONTROL, 32'h0);
  env.wait_cycles(200);
  env.write_ok(0, R_CONTROL, 32'h1);
  env.wait_ports(0, 4'hF);
  release_events(0, start, 0, expected, none, "port_enable_events: ENABLE cleared and set");

  // port 3 already down at the clear, and port 0 flaps while ENABLE is 0
  read_lost(0);
  start = sb.ev_log[0].size();
  env.fab.set_link(0, 3, 0, env.cycle);
  env.wait_cycles(100);
  env.write_ok(0, R_CONTROL, 32'h0);
  env.wait_cycles(50);
  env.fab.set_link(0, 3, 1, env.cycle);
  env.fab.set_link(0, 0, 0, env.cycle);
  env.wait_cycles(40);
  env.fab.set_link(0, 0, 1, env.cycle);
  env.wait_cycles(100);
  env.write_ok(0, R_CONTROL, 32'h1);
  env.wait_ports(0, 4'hF);
  release_events(0, start, 0, expected, none,
                 "port_enable_events: link changes of ports 0 and 3 while ENABLE is 0");

  // event stream held and the event queue full
  read_lost(0);
  start = sb.ev_log[0].size();
  env.evt[0].ready_pct = 0;
  env.wait_cycles(20);
  fill_events(0, posts);
  taken = env.cmd[0].accepted;
  env.write_ok(0, R_CONTROL, 32'h0);
  env.wait_cycles(100);
  env.write_ok(0, R_CONTROL, 32'h1);
  env.wait_ports(0, 4'hF);
  env.wait_cycles(200);
  need(env.cmd[0].accepted == taken, "port_enable_events: the event queue drained while held");
  release_events(0, start, posts, expected, none,
                 "port_enable_events: ENABLE cleared and set with the event stream held");
  finish();
endtask
