// directed and random tests of the receive path, included by tb_brg_rx

function automatic int rand_len();
  case ($urandom % 6)
    0: return 0;
    1: return 64 * (1 + $urandom % 4);
    2: return 1 + $urandom % 63;
    3: return 1 + $urandom % 512;
    4: return MAX_PAYLOAD_BYTES;
    default: return 1 + $urandom % MAX_PAYLOAD_BYTES;
  endcase
endfunction

function automatic void random_traffic(int n, int ack_pct, int port_mask = '1);
  for (int i = 0; i < n; i++) begin
    int p;
    do p = $urandom % P; while (!port_mask[p]);
    if (($urandom % 100) < ack_pct) begin
      m.send_ack(p);
    end else begin
      m.send_pkt(p, $urandom % NUM_DATA_VCS, $urandom % S, ($urandom % 2) != 0, rand_len());
    end
  end
endfunction

// random traffic with backpressure everywhere
task automatic test_basic();
  start();
  for (int p = 0; p < P; p++) m.send_pct[p] = 70;
  m.tready_pct[0] = 80;
  m.tready_pct[1] = 60;
  m.dlv_pct = 80;
  m.cr_gate_pct = 60;
  for (int round = 0; round < 6; round++) begin
    random_traffic(60, 15);
    wait_cycles(400);
  end
  drain();
  m.final_checks(link_up);
  $display("basic: %0d packets, beats %0d %0d, worst ack latency %0d", m.n_pkts, beats_out[0],
           beats_out[1], m.max_ack_latency);
endtask

// corrupted header CRC and wrong destination, on packets and ack flits
task automatic test_crc_nid();
  start();
  for (int i = 0; i < 200; i++) begin
    int p;
    int kind;
    p = $urandom % P;
    kind = $urandom % 10;
    if (kind == 0) m.send_pkt(p, $urandom % 2, $urandom % S, ($urandom % 2) != 0, rand_len(), 1, 0);
    else if (kind == 1)
      m.send_pkt(p, $urandom % 2, $urandom % S, ($urandom % 2) != 0, rand_len(), 0, 1);
    else if (kind == 2) m.send_ack(p, 1, 0);
    else if (kind == 3) m.send_ack(p, 0, 1);
    else if (kind == 4) m.send_ack(p);
    else m.send_pkt(p, $urandom % 2, $urandom % S, ($urandom % 2) != 0, rand_len());
  end
  drain();
  m.final_checks(link_up);
endtask

// a flit beyond the credits, in the middle of an open packet
task automatic test_overrun();
  int a;
  int b;
  int stable;
  tx_flit_t f;
  start();
  m.tready_hold[0] = 1'b1;
  m.tready_hold[1] = 1'b1;
  for (int i = 0; i < 3; i++) m.send_pkt(0, VC_REQ, 0, 1, MAX_PAYLOAD_BYTES);
  b = m.new_pkt(0, VC_REQ, 0, 0, MAX_PAYLOAD_BYTES);
  m.push_flits(b);
  stable = 0;
  while (stable < 60) begin
    @(posedge clk);
    stable = (m.crd_rsv[0][VC_REQ] == 0 && m.crd_shr[0] == 0) ? stable + 1 : 0;
  end
  if (m.vcq[0][VC_REQ].size() == 0) m.fail("overrun: the request VC ran dry before its credits");
  f = m.vcq[0][VC_REQ][0];
  f.overrun = 1'b1;
  m.vcq[0][VC_REQ].push_front(f);
  wait_cycles(50);
  if (!m.pk[b].framing) m.fail("overrun: packet not closed by the overrun");
  // an overrun head is dropped together with its packet
  a = m.new_pkt(0, VC_RSP, 1, 0, 200);
  for (int i = 0; i < 12; i++) m.send_pkt(0, VC_RSP, 1, 0, 64);
  stable = 0;
  while (stable < 60) begin
    @(posedge clk);
    stable = (m.crd_rsv[0][VC_RSP] == 0 && m.crd_shr[0] == 0) ? stable + 1 : 0;
  end
  begin
    tx_flit_t h;
    h.data = m.pk[a].flit[0];
    h.side = '0;
    h.side.vc = VC_RSP;
    h.side.head = 1'b1;
    h.pkt = a;
    h.ghost = 1'b0;
    h.overrun = 1'b1;
    m.vcq[0][VC_RSP].push_front(h);
  end
  wait_cycles(50);
  m.tready_hold[0] = 1'b0;
  m.tready_hold[1] = 1'b0;
  drain();
  m.final_checks(link_up);
endtask

// the shared pool is taken by stalled requests; responses still flow on their reserve
task automatic test_shared_exhaust();
  int first;
  int got;
  start();
  m.tready_hold[0] = 1'b1;
  for (int i = 0; i < 4; i++) m.send_pkt(1, VC_REQ, 0, 0, MAX_PAYLOAD_BYTES);
  wait_cycles(400);
  if (m.crd_shr[1] != 0 || m.crd_rsv[1][VC_REQ] != 0)
    m.fail($sformatf("shared_exhaust: requests left %0d shared credits", m.crd_shr[1]));
  first = m.n_pkts;
  for (int i = 0; i < 10; i++) m.send_pkt(1, VC_RSP, 1, 0, 8 * 64);
  wait_cycles(600);
  got = 0;
  for (int i = first; i < m.n_pkts; i++) got += m.pk[i].delivered;
  if (got != 10)
    m.fail($sformatf("shared_exhaust: %0d of 10 responses delivered on the reserve", got));
  if (m.crd_shr[1] != 0)
    m.fail("shared_exhaust: a shared credit came back while the requests stall");
  m.tready_hold[0] = 1'b0;
  drain();
  m.final_checks(link_up);
endtask

// returns of a short-packet load, checked against the bound every cycle
task automatic test_credit_bound();
  start();
  for (int p = 0; p < P; p++) m.send_pct[p] = 40 + 15 * p;
  m.tready_pct[0] = 90;
  m.tready_pct[1] = 50;
  for (int i = 0; i < 600; i++) begin
    int p;
    p = $urandom % P;
    if ($urandom % 4 == 0) m.send_ack(p);
    else m.send_pkt(p, $urandom % 2, $urandom % S, 0, 64 * ($urandom % 3));
  end
  drain();
  m.final_checks(link_up);
endtask

// INIT is repeated until acknowledged, and data before the acknowledge is dropped
task automatic test_init_repeat();
  longint unsigned t1;
  logic [INIT_SEQ_W-1:0] seq1;
  int g;
  m.ignore_init[0] = 1'b1;
  m.peer_init0[0]  = 1'b0;
  for (int p = 0; p < P; p++) m.link_cmd[p] = 1'b1;
  wait_cycles(5);
  rst_n = 1'b1;
  wait_cycles(3);
  run = 1'b1;
  for (int p = 1; p < P; p++) wait_init(p);
  while (m.init_count[0] == 0) @(posedge clk);
  t1 = m.last_init_at[0];
  seq1 = m.last_init_seq[0];
  // stale flits: a body, then whole packets
  g = m.new_pkt(0, VC_REQ, 0, 1, 300);
  m.push_flits(g, 2, -1, 1);
  for (int i = 0; i < 5; i++) begin
    g = m.new_pkt(0, $urandom % 2, $urandom % S, 1, rand_len());
    m.push_flits(g, 0, -1, 1);
  end
  while (m.init_count[0] == 1) begin
    @(posedge clk);
    if (cycle > t1 + INIT_REPEAT_CYCLES + 10) break;
  end
  if (m.init_count[0] != 2) m.fail("init_repeat: INIT not repeated");
  else begin
    if (m.last_init_at[0] - t1 != INIT_REPEAT_CYCLES)
      m.fail($sformatf("init_repeat: INIT repeated after %0d cycles", m.last_init_at[0] - t1));
    if (m.last_init_seq[0] != seq1)
      m.fail("init_repeat: repeated INIT changed its sequence number");
  end
  // the repeat is still on its way to the peer, which loses it as well
  wait_cycles(m.fly_delay + 1);
  m.ignore_init[0] = 1'b0;
  while (m.init_count[0] < 3) @(posedge clk);
  if (m.last_init_at[0] - t1 != 2 * INIT_REPEAT_CYCLES)
    m.fail("init_repeat: third INIT off its period");
  // a stale packet between the INIT and its acknowledge
  g = m.new_pkt(0, VC_RSP, 1, 0, 100);
  m.push_flits(g, 0, -1, 1);
  wait_init(0);
  if (m.init_count[0] != 3) m.fail("init_repeat: INIT sent again after the acknowledge");
  for (int i = 0; i < 20; i++)
    m.send_pkt(0, $urandom % 2, $urandom % S, ($urandom % 2) != 0, rand_len());
  drain();
  wait_cycles(3 * INIT_REPEAT_CYCLES);
  if (m.init_count[0] != 3) m.fail("init_repeat: INIT repeated after the acknowledge");
  m.final_checks(link_up);
endtask

// link down with a request in the middle of ejection and responses fully buffered
task automatic test_link_down();
  int r;
  int rsp[3];
  int first;
  start();
  m.tready_hold[1] = 1'b1;
  for (int i = 0; i < 3; i++) begin
    rsp[i] = m.new_pkt(2, VC_RSP, 1, 0, 3 * 64);
    m.push_flits(rsp[i]);
  end
  wait_cycles(50);
  m.send_pct[2] = 40;
  r = m.new_pkt(2, VC_REQ, 0, 1, MAX_PAYLOAD_BYTES);
  m.push_flits(r);
  while (m.pk[r].n_sent < 12) @(posedge clk);
  m.link_cmd[2] = 1'b0;
  wait_cycles(60);
  if (m.pk[r].trunc >= m.pk[r].nflits) m.fail("link_down: request not truncated");
  m.tready_hold[1] = 1'b0;
  wait_cycles(200);
  for (int i = 0; i < 3; i++) begin
    if (!m.pk[rsp[i]].delivered)
      m.fail($sformatf("link_down: buffered response %0d not delivered", i));
  end
  if (!m.pk[r].delivered) m.fail("link_down: truncated request not delivered");
  m.send_pct[2] = 100;
  m.link_cmd[2] = 1'b1;
  wait_init(2);
  first = m.n_pkts;
  for (int i = 0; i < 10; i++) m.send_pkt(2, $urandom % 2, $urandom % S, 1, rand_len());
  // a link that drops with a header alone, during the handshake of another port
  r = m.new_pkt(3, VC_RSP, 0, 0, 640);
  m.push_flits(r, 0, 1);
  while (m.pk[r].n_sent < 1) @(posedge clk);
  wait_cycles(20);
  m.link_cmd[3] = 1'b0;
  wait_cycles(20);
  m.link_cmd[3] = 1'b1;
  wait_init(3);
  drain();
  m.final_checks(link_up);
endtask

// peer restart in the middle of a packet on each data VC
task automatic test_peer_restart();
  int r;
  int s;
  start();
  m.send_pct[1] = 50;
  r = m.new_pkt(1, VC_REQ, 1, 1, 2000);
  s = m.new_pkt(1, VC_RSP, 0, 0, 3000);
  m.push_flits(r);
  m.push_flits(s);
  while (m.pk[r].n_sent < 5 || m.pk[s].n_sent < 5) @(posedge clk);
  m.restart_cmd[1] = 1'b1;
  wait_cycles(5);
  wait_init(1);
  for (int i = 0; i < 10; i++) m.send_pkt(1, $urandom % 2, $urandom % S, 1, rand_len());
  drain();
  if (!m.pk[r].framing || !m.pk[s].framing) m.fail("peer_restart: open packets not closed");
  m.final_checks(link_up);
endtask

// ack flits keep their priority on the read port while both engines read the port
task automatic test_ack_prio();
  start();
  for (int i = 0; i < 40; i++) begin
    m.send_pkt(3, $urandom % 2, i % 2, 0, MAX_PAYLOAD_BYTES);
    if (i % 2 == 1) begin
      for (int k = 0; k < 3; k++) m.send_ack(3);
    end
  end
  drain();
  m.final_checks(link_up);
  if (m.max_ack_latency > 6)
    m.fail($sformatf("ack_prio: ack flit waited %0d cycles", m.max_ack_latency));
  $display("ack_prio: worst ack latency %0d cycles", m.max_ack_latency);
endtask

// a packet starts before its tail only if its port and VC hold nothing for the other stream
task automatic test_deadlock_rule();
  int a;
  int b;
  int c;
  start();
  m.tready_hold[1] = 1'b1;
  a = m.new_pkt(0, VC_REQ, 1, 0, 20 * 64);
  m.push_flits(a);
  wait_cycles(60);
  if (!q_valid[0][VC_REQ][1]) m.fail("deadlock_rule: stream 1 holds no queued flits on port 0");
  b = m.new_pkt(0, VC_REQ, 0, 0, 10 * 64);
  m.push_flits(b, 0, 6);
  wait_cycles(100);
  if (beats_out[0] != 0)
    m.fail("deadlock_rule: packet started before its tail with the other stream queued");
  m.push_flits(b, 6);
  wait_cycles(100);
  if (!m.pk[b].delivered) m.fail("deadlock_rule: complete packet not delivered");
  // with nothing queued for the other stream, cut-through is allowed
  c = m.new_pkt(1, VC_REQ, 0, 0, 10 * 64);
  m.push_flits(c, 0, 6);
  wait_cycles(100);
  if (cur_pkt[0] != c)
    m.fail("deadlock_rule: packet did not cut through with the other stream empty");
  m.push_flits(c, 6);
  m.tready_hold[1] = 1'b0;
  drain();
  m.final_checks(link_up);
endtask

// Stream 0 is held, its responses fill port 0's response reserve and its requests leave about
// 30 shared credits. A 4 KiB response for stream 1 on port 0 then competes for shared credits
// with more stalled requests and cannot complete. It must not hold engine 1 inside it, so a
// response for stream 1 on port 1 is still delivered.
task automatic test_rsp_cut_rule();
  int r;
  int q;
  int need;
  start();
  m.tready_hold[0] = 1'b1;
  for (int i = 0; i < 12; i++) m.send_pkt(0, VC_RSP, 0, 0, 64);
  wait_cycles(300);
  if (m.crd_rsv[0][VC_RSP] != 0)
    m.fail($sformatf("rsp_cut_rule: stream 0 left %0d response credits", m.crd_rsv[0][VC_RSP]));
  need = m.crd_shr[0] + m.crd_rsv[0][VC_REQ] - 30;
  while (need > 0) begin
    int n;
    n = (need > 65) ? 65 : need;
    m.send_pkt(0, VC_REQ, 0, 0, (n - 1) * 64);
    need -= n;
  end
  wait_cycles(400);
  if (m.crd_shr[0] > 34 || m.crd_shr[0] < 20)
    m.fail($sformatf("rsp_cut_rule: %0d shared credits left, expected about 30", m.crd_shr[0]));

  // the long response and more stalled requests share what is left
  r = m.new_pkt(0, VC_RSP, 1, 0, MAX_PAYLOAD_BYTES);
  m.push_flits(r);
  for (int i = 0; i < 4; i++) m.send_pkt(0, VC_REQ, 0, 0, MAX_PAYLOAD_BYTES);
  wait_cycles(1000);
  q = m.new_pkt(1, VC_RSP, 1, 0, 128);
  m.push_flits(q);
  wait_cycles(300);
  $display("rsp_cut_rule: long response delivered %0d, shared credits %0d", m.pk[r].delivered,
           m.crd_shr[0]);
  if (!m.pk[q].delivered)
    m.fail("rsp_cut_rule: response on port 1 waited behind a response that cannot complete");
  m.tready_hold[0] = 1'b0;
  drain();
  m.final_checks(link_up);
endtask

// a response passes a request stalled on host ejection, on the same port
task automatic test_rsp_pass();
  int r;
  int s;
  start();
  r = m.new_pkt(0, VC_REQ, 0, 0, 40 * 64);
  m.push_flits(r);
  while (cur_pkt[0] != r) @(posedge clk);
  wait_cycles(3);
  m.tready_hold[0] = 1'b1;
  wait_cycles(30);
  s = m.new_pkt(0, VC_RSP, 1, 0, 5 * 64);
  m.push_flits(s);
  wait_cycles(100);
  if (!m.pk[s].delivered) m.fail("rsp_pass: response waited behind the stalled request");
  if (m.pk[r].delivered) m.fail("rsp_pass: request was not stalled");
  // an ack and a request for the free stream pass as well
  m.send_ack(0);
  s = m.new_pkt(0, VC_REQ, 1, 1, 64);
  wait_cycles(2);
  m.push_flits(s);
  wait_cycles(100);
  if (m.exp_ack[0].size() != 0) m.fail("rsp_pass: ack flit waited behind the stalled request");
  m.tready_hold[0] = 1'b0;
  // at a packet boundary a waiting response goes ahead of a waiting request
  begin
    int x;
    int q;
    int y;
    m.tready_hold[1] = 1'b1;
    x = m.new_pkt(3, VC_REQ, 1, 0, MAX_PAYLOAD_BYTES);
    m.push_flits(x);
    wait_cycles(150);
    q = m.new_pkt(1, VC_REQ, 1, 0, 128);
    m.push_flits(q);
    wait_cycles(20);
    y = m.new_pkt(2, VC_RSP, 1, 0, 128);
    m.push_flits(y);
    wait_cycles(50);
    m.tready_hold[1] = 1'b0;
    wait_cycles(200);
    if (!m.pk[q].delivered || !m.pk[y].delivered)
      m.fail("rsp_pass: packets behind the long request not delivered");
    else if (m.pk[y].t_hdr_beat > m.pk[q].t_hdr_beat)
      m.fail("rsp_pass: request went ahead of a waiting response");
  end
  drain();
  m.final_checks(link_up);
endtask

// idle latency from the first flit at the port to the header beat
task automatic test_latency();
  int worst;
  int worst_readable;
  start();
  worst = 0;
  worst_readable = 0;
  m.mres_delay_max = 0;
  for (int i = 0; i < 16; i++) begin
    int idx;
    int p;
    int vc;
    int s;
    longint unsigned t0;
    int readable;
    p   = i % P;
    vc  = (i / P) % 2;
    s   = (i / 8) % 2;
    idx = m.new_pkt(p, vc, s, 0, (i % 3) * 64 + 5);
    m.push_flits(idx);
    while (m.pk[idx].n_sent == 0) @(posedge clk);
    t0 = m.pk[idx].t_head;
    readable = -1;
    while (!m.pk[idx].delivered) begin
      @(posedge clk);
      if (readable < 0 && q_valid[p][vc][s]) readable = int'(cycle - t0) - 1;
    end
    if (readable > worst_readable) worst_readable = readable;
    if (int'(m.pk[idx].t_hdr_beat - t0) - 1 > worst) worst = int'(m.pk[idx].t_hdr_beat - t0) - 1;
    wait_cycles(20);
  end
  $display("latency: first flit to readable %0d cycles, to header beat %0d cycles", worst_readable,
           worst);
  if (worst_readable > 4)
    m.fail($sformatf("latency: readable after %0d cycles, budget 4", worst_readable));
  if (worst > 10) m.fail($sformatf("latency: header beat after %0d cycles, target 10", worst));
  drain();
  m.final_checks(link_up);
endtask

// full rate: back-to-back packets keep the host stream busy
task automatic test_throughput();
  longint unsigned t0;
  longint unsigned b0;
  start();
  for (int i = 0; i < 120; i++) m.send_pkt(i % 2, VC_RSP, 0, 0, 4 * 64);
  for (int i = 0; i < 300; i++) m.send_pkt(2 + i % 2, VC_REQ, 1, 0, 64);
  wait_cycles(60);
  t0 = cycle;
  b0 = beats_out[0] + beats_out[1];
  wait_cycles(100);
  $display("throughput: %0d beats in 100 cycles on two streams", beats_out[0] + beats_out[1] - b0);
  if (beats_out[0] + beats_out[1] - b0 < 180)
    m.fail("throughput: host streams idle while flits are present");
  drain();
  m.final_checks(link_up);
endtask

// lost heads and lost tails inside the link stream
task automatic test_framing();
  int a;
  int b;
  int c;
  start();
  for (int round = 0; round < 20; round++) begin
    int p;
    int vc;
    p  = $urandom % P;
    vc = $urandom % NUM_DATA_VCS;
    // a head where a body was expected, to the same or the other stream
    a  = m.new_pkt(p, vc, $urandom % S, ($urandom % 2) != 0, 64 * (2 + $urandom % 20));
    m.push_flits(a, 0, 1 + $urandom % (m.pk[a].nflits - 1));
    b = m.new_pkt(p, vc, $urandom % S, ($urandom % 2) != 0, rand_len());
    m.push_flits(b);
    // a body with no packet open, then a good packet
    c = m.new_pkt(p, vc, $urandom % S, 0, 64 * (2 + $urandom % 5));
    m.push_flits(c, 1 + $urandom % (m.pk[c].nflits - 1));
    m.send_pkt(p, vc, $urandom % S, ($urandom % 2) != 0, rand_len());
    // closed packets hold a phantom until ejected; keep within the eight
    while (!m.pk[a].delivered && m.pk[a].deliver) @(posedge clk);
  end
  random_traffic(100, 10);
  drain();
  m.final_checks(link_up);
endtask

// reset in mid-traffic, a flit in the first cycle after reset, then traffic again
task automatic test_reset();
  int g;
  start();
  for (int p = 0; p < P; p++) m.send_pct[p] = 70;
  m.tready_pct[0] = 70;
  m.tready_pct[1] = 70;
  random_traffic(120, 10);
  wait_cycles(200 + $urandom % 200);
  @(negedge clk);
  rst_n = 1'b0;
  run   = 1'b0;
  m.reset_model();
  mres_q.delete();
  mres_at.delete();
  for (int s = 0; s < S; s++) cur_pkt[s] = -1;
  wait_cycles(10);
  // stale flits arrive in the first cycles after reset, before run
  for (int p = 0; p < P; p++) begin
    g = m.new_pkt(p, p % 2, 0, 1, 200);
    m.push_flits(g, 0, -1, 1);
  end
  @(negedge clk);
  rst_n = 1'b1;
  wait_cycles(20);
  for (int s = 0; s < S; s++) begin
    if (beats_out[s] != 0 && cur_pkt[s] >= 0) m.fail("reset: host beat after reset");
  end
  run = 1'b1;
  for (int p = 0; p < P; p++) wait_init(p);
  random_traffic(120, 10);
  drain();
  m.final_checks(link_up);
endtask

// more closed packets waiting for ejection than there are phantom slots
task automatic test_phantoms();
  int x;
  int a [10];
  start();
  m.tready_hold[1] = 1'b1;
  x = m.new_pkt(0, VC_RSP, 1, 0, MAX_PAYLOAD_BYTES);
  m.push_flits(x);
  wait_cycles(100);
  for (int i = 0; i < 9; i++) begin
    a[i] = m.new_pkt(0, VC_RSP, 1, 0, 64);
    m.push_flits(a[i], 0, 1);
  end
  // the ninth close finds no phantom: the head that caused it is lost and
  // reported, the close waits
  a[9] = m.new_pkt(0, VC_RSP, 1, 0, 0);
  m.pk[a[9]].deliver = 1'b0;
  m.exp_evt[0][ERR_FRAMING]++;
  m.exp_cnt[0][4]++;
  m.push_flits(a[9]);
  wait_cycles(100);
  if (got_cnt_framing(0) != 9)
    m.fail($sformatf("phantoms: %0d packets closed before ejection, expected 9", got_cnt_framing(0)
           ));
  m.tready_hold[1] = 1'b0;
  wait_cycles(300);
  for (int i = 0; i < 9; i++) begin
    if (!m.pk[a[i]].delivered) m.fail($sformatf("phantoms: closed packet %0d not delivered", i));
  end
  for (int i = 0; i < 10; i++) m.send_pkt(0, VC_RSP, $urandom % S, 0, rand_len());
  drain();
  m.final_checks(link_up);
endtask

function automatic int got_cnt_framing(int p);
  return m.got_cnt[p][4];
endfunction

// random traffic with checks failing, link flaps and peer restarts
task automatic test_chaos();
  start();
  for (int p = 0; p < P; p++) m.send_pct[p] = 60 + 10 * p;
  m.tready_pct[0] = 75;
  m.tready_pct[1] = 85;
  m.dlv_pct = 80;
  m.cr_gate_pct = 70;
  for (int round = 0; round < 10; round++) begin
    int p;
    for (int i = 0; i < 50; i++) begin
      int q;
      int kind;
      q = $urandom % P;
      kind = $urandom % 20;
      if (kind == 0) m.send_pkt(q, $urandom % 2, $urandom % S, 1, rand_len(), 1, 0);
      else if (kind == 1) m.send_pkt(q, $urandom % 2, $urandom % S, 1, rand_len(), 0, 1);
      else if (kind < 4) m.send_ack(q);
      else m.send_pkt(q, $urandom % 2, $urandom % S, ($urandom % 2) != 0, rand_len());
    end
    wait_cycles(100 + $urandom % 300);
    p = $urandom % P;
    case ($urandom % 3)
      0: begin
        m.link_cmd[p] = 1'b0;
        wait_cycles(10 + $urandom % 40);
        m.link_cmd[p] = 1'b1;
      end
      1: begin
        m.restart_cmd[p] = 1'b1;
      end
      default: begin
      end
    endcase
  end
  for (int p = 0; p < P; p++) wait_init(p);
  drain(40000);
  m.final_checks(link_up);
endtask

// every credit of a port is back at the peer once its buffer has drained
task automatic check_credits(int p, string name);
  int guard;
  guard = 0;
  while (guard < 2000 && !(m.peer_init[p] && m.crd_shr[p] == SHR && m.crd_rsv[p][VC_REQ] == RSV &&
                           m.crd_rsv[p][VC_RSP] == RSV && m.crd_rsv[p][VC_ACK] == RSV)) begin
    @(posedge clk);
    guard++;
  end
  if (!m.peer_init[p]) m.fail($sformatf("%s: port %0d not confirmed", name, p));
  for (int v = 0; v < NUM_VCS; v++) begin
    if (m.crd_rsv[p][v] != RSV)
      m.fail($sformatf("%s: port %0d VC %0d holds %0d reserved credits", name, p, v, m.crd_rsv[p][v]
             ));
  end
  if (m.crd_shr[p] != SHR)
    m.fail($sformatf("%s: port %0d holds %0d shared credits", name, p, m.crd_shr[p]));
endtask

// hold some flits in the buffer so that an INIT advertises less than the whole pool
task automatic fill_some(int p);
  m.tready_hold[0] = 1'b1;
  m.tready_hold[1] = 1'b1;
  for (int i = 0; i < 4; i++) m.send_pkt(p, i % 2, i / 2, 0, 64 * (1 + $urandom % 20));
  m.send_ack(p);
  wait_cycles(150);
endtask

task automatic release_host();
  m.tready_hold[0] = 1'b0;
  m.tready_hold[1] = 1'b0;
endtask

// the peer's link comes up 2,500 cycles after this end's: INIT 0 is repeated
// every 1,024 cycles into the void, then travels with the INIT_ACK of the
// peer's own INIT 0, which is not answered with a fresh INIT
task automatic test_init_stagger();
  longint unsigned t_up;
  int n0;
  m.peer_up[0] = 1'b0;
  m.fly_delay = 12;
  m.init_ack_delay = 40;
  for (int p = 0; p < P; p++) m.link_cmd[p] = 1'b1;
  wait_cycles(5);
  rst_n = 1'b1;
  wait_cycles(3);
  run = 1'b1;
  for (int p = 1; p < P; p++) wait_init(p);
  wait_cycles(2500);
  if (m.init_count[0] != 3)
    m.fail($sformatf("init_stagger: %0d INITs before the peer is up, expected 3", m.init_count[0]));
  if (m.last_init_seq[0] != '0) m.fail("init_stagger: a repeat changed its sequence number");
  n0 = m.init_count[0];
  m.peer_up[0] = 1'b1;
  t_up = cycle;
  wait_init(0);
  $display("init_stagger: confirmed %0d cycles after the peer came up, %0d INIT copies",
           cycle - t_up, m.init_count[0]);
  if (cycle - t_up > 200)
    m.fail($sformatf(
           "init_stagger: handshake took %0d cycles, the INIT did not ride on the INIT_ACK",
           cycle - t_up
           ));
  if (m.init_count[0] != n0 + 1)
    m.fail($sformatf(
           "init_stagger: %0d INIT copies after the peer came up, expected 1", m.init_count[0] - n0
           ));
  if (m.fresh_count[0] != 0 || m.last_init_seq[0] != '0)
    m.fail("init_stagger: fresh INIT while this end was waiting");
  for (int i = 0; i < 40; i++) m.send_pkt(0, $urandom % 2, $urandom % S, 1, rand_len());
  drain();
  check_credits(0, "init_stagger");
  wait_cycles(2 * INIT_REPEAT_CYCLES);
  if (m.init_count[0] != n0 + 1) m.fail("init_stagger: INIT repeated after the handshake");
  m.final_checks(link_up);
endtask

// the peer restarts while this end still waits for its own INIT_ACK: no
// fresh INIT, the waiting INIT 0 goes with the INIT_ACK and completes
task automatic test_restart_wait();
  longint unsigned t_rs;
  int n0;
  m.ignore_init[1] = 1'b1;
  m.peer_init0[1] = 1'b0;
  m.fly_delay = 6;
  for (int p = 0; p < P; p++) m.link_cmd[p] = 1'b1;
  wait_cycles(5);
  rst_n = 1'b1;
  wait_cycles(3);
  run = 1'b1;
  for (int p = 0; p < P; p++) if (p != 1) wait_init(p);
  while (m.init_count[1] == 0) @(posedge clk);
  wait_cycles(300);
  m.ignore_init[1] = 1'b0;
  m.peer_init0[1] = 1'b1;
  n0 = m.init_count[1];
  m.restart_cmd[1] = 1'b1;
  t_rs = cycle;
  wait_init(1);
  $display("restart_wait: confirmed %0d cycles after the restart", cycle - t_rs);
  if (cycle - t_rs > 200)
    m.fail($sformatf("restart_wait: handshake took %0d cycles after the restart", cycle - t_rs));
  if (m.fresh_count[1] != 0 || m.last_init_seq[1] != '0)
    m.fail($sformatf("restart_wait: INIT %0d sent, expected only sequence 0", m.last_init_seq[1]));
  if (m.init_count[1] != n0 + 1)
    m.fail($sformatf(
           "restart_wait: %0d INIT copies after the restart, expected 1", m.init_count[1] - n0));
  // again while the INIT itself is still on its way
  m.restart_cmd[1] = 1'b0;
  m.link_cmd[1] = 1'b0;
  wait_cycles(20);
  m.link_cmd[1] = 1'b1;
  while (!m.dut_sent[1]) @(posedge clk);
  m.restart_cmd[1] = 1'b1;
  wait_init(1);
  if (m.last_init_seq[1] != '0) m.fail("restart_wait: fresh INIT after a restart during INIT");
  for (int i = 0; i < 40; i++) m.send_pkt(1, $urandom % 2, $urandom % S, 1, rand_len());
  drain();
  check_credits(1, "restart_wait");
  m.final_checks(link_up);
endtask

// the peer restarts while this end runs with open packets and a part-full
// buffer: packets closed, fresh INIT 1, 2, 3 in turn, credits conserved
task automatic test_restart_run();
  start();
  m.fly_delay = 8;
  for (int k = 1; k <= 3; k++) begin
    int r;
    int q;
    int n0;
    fill_some(2);
    m.send_pct[2] = 50;
    r = m.new_pkt(2, VC_REQ, 0, 1, 1500);
    q = m.new_pkt(2, VC_RSP, 1, 0, 2500);
    m.push_flits(r);
    m.push_flits(q);
    while (m.pk[r].n_sent < 4 || m.pk[q].n_sent < 4) @(posedge clk);
    n0 = m.init_count[2];
    m.restart_cmd[2] = 1'b1;
    wait_cycles(5);
    wait_init(2);
    if (m.fresh_count[2] != k)
      m.fail($sformatf("restart_run: %0d fresh INITs expected %0d", m.fresh_count[2], k));
    if (m.init_count[2] != n0 + 1)
      m.fail($sformatf("restart_run: %0d INITs after restart %0d", m.init_count[2] - n0, k));
    if (32'(m.last_init_seq[2]) != k)
      m.fail($sformatf("restart_run: fresh INIT %0d, expected %0d", m.last_init_seq[2], k));
    if (!m.pk[r].framing || !m.pk[q].framing) m.fail("restart_run: open packets not closed");
    m.send_pct[2] = 100;
    release_host();
    for (int i = 0; i < 10; i++) m.send_pkt(2, $urandom % 2, $urandom % S, 1, rand_len());
    drain();
    check_credits(2, "restart_run");
  end
  m.final_checks(link_up);
endtask

// link drops while the INIT, and then while its INIT_ACK, is on the link,
// with flits held in the buffer each time
task automatic test_drop_in_flight();
  start();
  m.fly_delay = 30;
  m.init_ack_delay = 60;
  // INIT in flight
  fill_some(3);
  m.link_cmd[3] = 1'b0;
  wait_cycles(20);
  m.link_cmd[3] = 1'b1;
  while (!m.dut_sent[3]) @(posedge clk);
  wait_cycles(5);
  if (m.applied[3]) m.fail("drop_in_flight: INIT arrived earlier than planned");
  m.link_cmd[3] = 1'b0;
  wait_cycles(15);
  if (m.applied[3]) m.fail("drop_in_flight: INIT survived the link drop");
  m.link_cmd[3] = 1'b1;
  wait_init(3);
  release_host();
  drain();
  check_credits(3, "drop_in_flight INIT");
  // INIT_ACK in flight
  fill_some(3);
  m.link_cmd[3] = 1'b0;
  wait_cycles(20);
  m.link_cmd[3] = 1'b1;
  while (!m.applied[3]) @(posedge clk);
  wait_cycles(10);
  if (m.peer_init[3]) m.fail("drop_in_flight: confirmed before the INIT_ACK arrived");
  m.link_cmd[3] = 1'b0;
  wait_cycles(15);
  m.link_cmd[3] = 1'b1;
  wait_init(3);
  release_host();
  for (int i = 0; i < 10; i++) m.send_pkt(3, $urandom % 2, $urandom % S, 1, rand_len());
  drain();
  check_credits(3, "drop_in_flight INIT_ACK");
  m.final_checks(link_up);
endtask

// heads lost behind a close that waits for a phantom each count as framing;
// the bodies behind them are dropped quietly
task automatic test_close_wait();
  int x;
  int a [9];
  int h [3];
  start();
  m.tready_hold[1] = 1'b1;
  x = m.new_pkt(2, VC_REQ, 1, 0, MAX_PAYLOAD_BYTES);
  m.push_flits(x);
  wait_cycles(100);
  for (int i = 0; i < 9; i++) begin
    a[i] = m.new_pkt(2, VC_REQ, 1, 0, 64);
    m.push_flits(a[i], 0, 1);
  end
  wait_cycles(60);
  if (m.got_cnt[2][4] != 8)
    m.fail($sformatf(
           "close_wait: %0d closes before the phantoms ran out, expected 8", m.got_cnt[2][4]));
  // the first head finds no phantom and leaves the close pending, the next
  // two arrive while it waits; the third has body flits
  h[0] = m.new_pkt(2, VC_REQ, 1, 0, 0);
  h[1] = m.new_pkt(2, VC_REQ, 0, 0, 0);
  h[2] = m.new_pkt(2, VC_REQ, 1, 0, 3 * 64);
  for (int i = 0; i < 3; i++) begin
    m.pk[h[i]].deliver = 1'b0;
    m.pk[h[i]].lost = 1'b1;
    m.push_flits(h[i]);
  end
  wait_cycles(100);
  if (m.got_cnt[2][4] != 11)
    m.fail(
        $sformatf(
        "close_wait: framing counted %0d times, expected 8 closes and 3 lost heads", m.got_cnt[2][4]
        ));
  if (m.got_evt[2][ERR_FRAMING] != 11)
    m.fail($sformatf("close_wait: %0d FRAMING events, expected 11", m.got_evt[2][ERR_FRAMING]));
  m.tready_hold[1] = 1'b0;
  wait_cycles(300);
  if (m.got_cnt[2][4] != 12) m.fail("close_wait: the pending close did not fire after ejection");
  for (int i = 0; i < 9; i++) begin
    if (!m.pk[a[i]].delivered) m.fail($sformatf("close_wait: closed packet %0d not delivered", i));
  end
  for (int i = 0; i < 10; i++) m.send_pkt(2, $urandom % 2, $urandom % S, 0, rand_len());
  drain();
  m.final_checks(link_up);
endtask

// link down with both data VCs in mid-packet closes the request VC first
task automatic test_close_order();
  int r;
  int q;
  int n0;
  int seen;
  start();
  m.send_pct[1] = 50;
  r = m.new_pkt(1, VC_REQ, 1, 0, 2000);
  q = m.new_pkt(1, VC_RSP, 0, 0, 3000);
  m.push_flits(r);
  m.push_flits(q);
  while (m.pk[r].n_sent < 5 || m.pk[q].n_sent < 5) @(posedge clk);
  n0 = m.evt_log_code[1].size();
  m.link_cmd[1] = 1'b0;
  wait_cycles(40);
  seen = 0;
  for (int i = n0; i < m.evt_log_code[1].size(); i++) begin
    if (m.evt_log_code[1][i] == ERR_FRAMING) begin
      if (m.evt_log_detail[1][i] != seen)
        m.fail($sformatf(
               "close_order: close event %0d is for VC %0d, expected VC %0d",
               seen,
               m.evt_log_detail[1][i],
               seen
               ));
      seen++;
    end
  end
  if (seen != 2) m.fail($sformatf("close_order: %0d close events, expected 2", seen));
  m.send_pct[1] = 100;
  m.link_cmd[1] = 1'b1;
  wait_init(1);
  for (int i = 0; i < 10; i++) m.send_pkt(1, $urandom % 2, $urandom % S, 1, rand_len());
  drain();
  m.final_checks(link_up);
endtask

// ERROR events against a stopped event queue: each one lost is counted once
task automatic test_evt_storm();
  int lost0;
  int framing0;
  int a;
  int b;
  start();
  m.evt_lossy   = 1'b1;
  m.evt_hold[0] = 1'b1;
  // flit errors of every kind, far more than the queue holds
  for (int i = 0; i < 60; i++) begin
    case ($urandom % 5)
      0: m.send_pkt(0, $urandom % 2, $urandom % S, 0, rand_len(), 1, 0);
      1: m.send_pkt(0, $urandom % 2, $urandom % S, 0, rand_len(), 0, 1);
      2: m.send_ack(0, 1, 0);
      3: begin
        a = m.new_pkt(0, $urandom % 2, $urandom % S, 0, 64 * (2 + $urandom % 4));
        m.push_flits(a, 1 + $urandom % (m.pk[a].nflits - 1));
      end
      default: m.send_pkt(0, $urandom % 2, $urandom % S, 0, rand_len());
    endcase
  end
  drain();
  if (m.got_cnt[0][6] == 0) m.fail("evt_storm: no event was lost to the full queue");
  // closes only: eight close events of the response VC wait, the ninth and
  // tenth are lost
  lost0 = m.got_cnt[0][6];
  for (int i = 0; i < 10; i++) begin
    a = m.new_pkt(0, VC_RSP, i % S, 0, 64 * 4);
    m.push_flits(a, 0, 2);
    b = m.new_pkt(0, VC_RSP, i % S, 0, 64);
    m.push_flits(b);
    while (m.pk[b].n_sent == 0) @(posedge clk);
  end
  drain();
  if (m.got_cnt[0][6] - lost0 != 2)
    m.fail($sformatf("evt_storm: %0d close events lost, expected 2", m.got_cnt[0][6] - lost0));
  framing0 = m.got_evt[0][ERR_FRAMING];
  m.evt_hold[0] = 1'b0;
  wait_cycles(50);
  if (m.got_evt[0][ERR_FRAMING] - framing0 < 8)
    m.fail($sformatf(
           "evt_storm: %0d FRAMING events after the queue resumed, expected the 8 waiting",
           m.got_evt[0][ERR_FRAMING] - framing0
           ));
  for (int i = 0; i < 20; i++) m.send_pkt(0, $urandom % 2, $urandom % S, 0, rand_len(), 1, 0);
  drain();
  $display("evt_storm: %0d events lost and counted", m.got_cnt[0][6]);
  m.final_checks(link_up);
endtask

// all four buffers full of complete packets for both streams: the host streams
// take one beat in every cycle
task automatic test_eject_rate();
  longint unsigned idle[S];
  longint unsigned b0  [S];
  start();
  m.tready_hold[0] = 1'b1;
  m.tready_hold[1] = 1'b1;
  for (int i = 0; i < 1200; i++)
    m.send_pkt(i % P, $urandom % 2, $urandom % S, 0, 64 * (1 + $urandom % 8));
  wait_cycles(600);
  for (int p = 0; p < P; p++) begin
    if (m.crd_shr[p] != 0) m.fail($sformatf("eject_rate: port %0d buffer not full", p));
  end
  m.tready_hold[0] = 1'b0;
  m.tready_hold[1] = 1'b0;
  wait_cycles(10);
  for (int s = 0; s < S; s++) begin
    idle[s] = 0;
    b0[s]   = beats_out[s];
  end
  for (int c = 0; c < 2000; c++) begin
    @(posedge clk);
    for (int s = 0; s < S; s++) if (!ej_tvalid[s]) idle[s]++;
  end
  $display("eject_rate: %0d and %0d beats in 2,000 cycles, %0d and %0d idle cycles",
           beats_out[0] - b0[0], beats_out[1] - b0[1], idle[0], idle[1]);
  for (int s = 0; s < S; s++) begin
    if (idle[s] != 0)
      m.fail($sformatf("eject_rate: stream %0d idle in %0d of 2,000 cycles", s, idle[s]));
  end
  drain(40000);
  m.final_checks(link_up);
endtask

// The request on a port of its own starts after at most REQ_WAIT responses
// started while it waits complete at its queue head, and its header beat
// follows at most those and the packets already started. Reads and header
// beats are sampled at the falling edge, as they fire at the next rising one.
localparam int REQ_WAIT = 4;

task automatic watch_req_wait(int r, string name);
  int p;
  int s;
  int guard;
  int in_engine;
  int pending;
  int ahead;
  int beats_ahead;
  bit complete;
  bit started;
  bit hdr_seen;
  p = m.pk[r].port;
  s = m.pk[r].stream;
  guard = 0;
  in_engine = 0;
  pending = 0;
  ahead = 0;
  beats_ahead = 0;
  complete = 1'b0;
  started = 1'b0;
  hdr_seen = 1'b0;
  while (!hdr_seen && guard < 20000) begin
    @(negedge clk);
    guard++;
    if (!complete && q_valid[p][VC_REQ][s] && q_done[p][VC_REQ][s] &&
        q_meta[p][VC_REQ][s].head) begin
      complete = 1'b1;
      pending  = in_engine;
    end
    if (ej_tvalid[s] && ej_tready[s] && cur_pkt[s] < 0) begin
      eject_hdr_t h;
      h = eject_hdr_t'(ej_tdata[s]);
      if (32'(h.hdr.pkt_id) == r) hdr_seen = 1'b1;
      else if (complete) beats_ahead++;
      in_engine--;
    end
    for (int q = 0; q < P; q++) begin
      if (rd_req[q][s] && rd_grant[q][s] && q_meta[q][rd_vc[q][s]][s].head) begin
        if (q == p && rd_vc[q][s] == VC_REQ) started = 1'b1;
        else if (complete && !started) ahead++;
        in_engine++;
      end
    end
  end
  $display("%s: %0d responses started past the request, %0d header beats ahead, %0d started before",
           name, ahead, beats_ahead, pending);
  if (!complete) m.fail($sformatf("%s: request never complete at its queue head", name));
  if (!started || !hdr_seen) m.fail($sformatf("%s: request not ejected", name));
  if (ahead > REQ_WAIT)
    m.fail($sformatf(
           "%s: %0d responses started past the waiting request, bound %0d", name, ahead, REQ_WAIT));
  if (beats_ahead > pending + REQ_WAIT)
    m.fail($sformatf(
           "%s: %0d header beats ahead of the request, bound %0d",
           name,
           beats_ahead,
           pending + REQ_WAIT
           ));
endtask

// three ports keep complete responses coming for stream 0 while the fourth
// holds a complete request for it
task automatic test_req_wait();
  int r;
  start();

  // backlog built with the stream held, then released
  m.tready_hold[0] = 1'b1;
  for (int i = 0; i < 20; i++) begin
    for (int p = 0; p < 3; p++) m.send_pkt(p, VC_RSP, 0, 0, 64 * (1 + $urandom % 3));
  end
  r = m.new_pkt(3, VC_REQ, 0, 0, 128);
  m.push_flits(r);
  fork
    watch_req_wait(r, "req_wait held");
    begin
      wait_cycles(300);
      m.tready_hold[0] = 1'b0;
    end
  join
  drain();

  // steady responses at link rate, request sent into the backlog
  for (int i = 0; i < 60; i++) begin
    for (int p = 0; p < 3; p++) m.send_pkt(p, VC_RSP, 0, 0, 64 * ($urandom % 4));
  end
  r = m.new_pkt(3, VC_REQ, 0, 0, 64 * ($urandom % 3));
  fork
    watch_req_wait(r, "req_wait steady");
    begin
      wait_cycles(150);
      m.push_flits(r);
    end
  join
  drain();
  m.final_checks(link_up);
endtask

// A response that can only complete by being read starts after at most
// ARRIVE_WAIT packet starts, counted from the first cycle in which it is stuck:
// at its queue head, incomplete, its own response queue at or above the
// reserve, and the other stream with no response flits on its port.
localparam int ARRIVE_WAIT = 4;

task automatic watch_arrive_wait(int r, string name);
  int p;
  int s;
  int guard;
  int ahead;
  bit stuck;
  bit started;
  p = m.pk[r].port;
  s = m.pk[r].stream;
  guard = 0;
  ahead = 0;
  stuck = 1'b0;
  started = 1'b0;
  while (!started && guard < 20000) begin
    @(negedge clk);
    guard++;
    if (!stuck && q_valid[p][VC_RSP][s] && q_meta[p][VC_RSP][s].head &&
        !q_done[p][VC_RSP][s] && !q_below_reserve[p][s] && !q_valid[p][VC_RSP][1-s])
      stuck = 1'b1;
    for (int q = 0; q < P; q++) begin
      if (rd_req[q][s] && rd_grant[q][s] && q_meta[q][rd_vc[q][s]][s].head) begin
        if (q == p && rd_vc[q][s] == VC_RSP) started = 1'b1;
        else if (stuck) ahead++;
      end
    end
  end
  $display("%s: %0d packets started past the stuck response", name, ahead);
  if (!stuck) m.fail($sformatf("%s: response never stuck at its queue head", name));
  if (!started) m.fail($sformatf("%s: response never started", name));
  if (ahead > ARRIVE_WAIT)
    m.fail($sformatf("%s: %0d packets started past the stuck response, bound %0d", name, ahead,
                     ARRIVE_WAIT));
endtask

// Stream 0 is held and its requests take every shared credit of port 0. A
// 4 KiB response for stream 1 on port 0 fills the response reserve while a
// backlog of complete responses on ports 1 to 3 drains to stream 1.
task automatic test_arrive_wait();
  int r;
  int stable;
  start();
  m.tready_hold[0] = 1'b1;
  m.tready_hold[1] = 1'b1;
  for (int i = 0; i < 5; i++) m.send_pkt(0, VC_REQ, 0, 0, MAX_PAYLOAD_BYTES);
  for (int i = 0; i < 30; i++) begin
    for (int p = 1; p < P; p++) m.send_pkt(p, VC_RSP, 1, 0, 64 * (1 + $urandom % 3));
  end
  stable = 0;
  while (stable < 60) begin
    @(posedge clk);
    stable = (m.crd_rsv[0][VC_REQ] == 0 && m.crd_shr[0] == 0) ? stable + 1 : 0;
  end

  m.tready_hold[1] = 1'b0;
  wait_cycles(20);
  r = m.new_pkt(0, VC_RSP, 1, 0, MAX_PAYLOAD_BYTES);
  m.push_flits(r);
  watch_arrive_wait(r, "arrive_wait");
  m.tready_hold[0] = 1'b0;
  drain(40000);
  m.final_checks(link_up);
endtask

// brg_mctl holds off the match requests of port 0 while 200 single-flit
// messages arrive, in two rounds: the requests wait in the RAM of the match
// request queue, its pointers wrap, and every request leaves once, in order
// and with its fields
task automatic test_mreq_hold();
  start();
  for (int round = 0; round < 2; round++) begin
    m.mreq_hold[0] = 1'b1;
    for (int i = 0; i < 200; i++) m.send_pkt(0, VC_REQ, $urandom % S, 1, 0);
    wait_cycles(800);
    if (m.exp_mreq[0].size() < 190)
      m.fail($sformatf("mreq_hold: round %0d, only %0d match requests held", round,
                       m.exp_mreq[0].size()));
    m.mreq_hold[0] = 1'b0;
    drain(40000);
  end
  check_credits(0, "mreq_hold");
  m.final_checks(link_up);
endtask

task automatic run_test(string name);
  case (name)
    "basic": test_basic();
    "crc_nid": test_crc_nid();
    "overrun": test_overrun();
    "shared_exhaust": test_shared_exhaust();
    "credit_bound": test_credit_bound();
    "init_repeat": test_init_repeat();
    "link_down": test_link_down();
    "peer_restart": test_peer_restart();
    "ack_prio": test_ack_prio();
    "deadlock_rule": test_deadlock_rule();
    "rsp_pass": test_rsp_pass();
    "rsp_cut_rule": test_rsp_cut_rule();
    "latency": test_latency();
    "throughput": test_throughput();
    "framing": test_framing();
    "reset": test_reset();
    "phantoms": test_phantoms();
    "chaos": test_chaos();
    "init_stagger": test_init_stagger();
    "restart_wait": test_restart_wait();
    "restart_run": test_restart_run();
    "drop_in_flight": test_drop_in_flight();
    "close_wait": test_close_wait();
    "close_order": test_close_order();
    "evt_storm": test_evt_storm();
    "eject_rate": test_eject_rate();
    "restart_wrap": test_restart_wrap();
    "ack_checks": test_ack_checks();
    "req_wait": test_req_wait();
    "arrive_wait": test_arrive_wait();
    "mreq_hold": test_mreq_hold();
    "mreq_pair": test_mreq_pair();
    "ack_rate": test_ack_rate();
    "ack_fill": test_ack_fill();
    "ack_link_down": test_ack_link_down();
    "ack_reset": test_ack_reset();
    "ack_err_detail": test_ack_err_detail();
    "link_fall_rx": test_link_fall_rx();
    "result_wait": test_result_wait();
    "result_hold": test_result_hold();
    default: begin
      bit found;
      run_rate_test(name, found);
      if (!found) m.fail($sformatf("unknown test %s", name));
    end
  endcase
endtask
