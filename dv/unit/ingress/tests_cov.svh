// seventeen peer restarts, with the INIT sequence wrapping from 15 to 1
task automatic test_restart_wrap();
  start();
  for (int k = 1; k <= 17; k++) begin
    int expect_seq;
    expect_seq = 1 + (k - 1) % 15;
    m.restart_cmd[1] = 1'b1;
    wait_cycles(5);
    wait_init(1);
    if (32'(m.last_init_seq[1]) != expect_seq)
      m.fail($sformatf("restart_wrap: INIT sequence %0d after restart %0d, expected %0d",
                       m.last_init_seq[1], k, expect_seq));
    for (int i = 0; i < 3; i++) m.send_pkt(1, $urandom % 2, $urandom % S, 1, rand_len());
    drain();
  end
  check_credits(1, "restart_wrap");
  m.final_checks(link_up);
endtask

// an ack flit that claims the exhausted shared pool, one without head and tail, and VC 3
task automatic test_ack_checks();
  tx_flit_t f;
  int stable;
  start();

  // shared pool taken by requests the host does not read
  m.tready_hold[0] = 1'b1;
  m.tready_hold[1] = 1'b1;
  for (int i = 0; i < 4; i++) m.send_pkt(0, VC_REQ, i % 2, 1, MAX_PAYLOAD_BYTES);
  stable = 0;
  while (stable < 60) begin
    @(posedge clk);
    stable = (m.crd_rsv[0][VC_REQ] == 0 && m.crd_shr[0] == 0) ? stable + 1 : 0;
  end
  m.send_ack(0);
  f = m.vcq[0][VC_ACK].pop_back();
  f.overrun = 1'b1;
  m.vcq[0][VC_ACK].push_back(f);
  while (m.vcq[0][VC_ACK].size() != 0) @(posedge clk);
  wait_cycles(50);
  release_host();
  drain();

  // the ack layout without head or tail is dropped and returned with ERROR FRAMING
  for (int k = 0; k < 3; k++) begin
    m.send_ack(2);
    f = m.vcq[2][VC_ACK].pop_back();
    f.side.head = (k == 1);
    f.side.tail = (k == 2);
    m.vcq[2][VC_ACK].push_back(f);
    while (m.vcq[2][VC_ACK].size() != 0) @(posedge clk);
    void'(m.exp_ack[2].pop_back());
    void'(m.ack_sent_at[2].pop_back());
    m.exp_cnt[2][5]--;
    m.exp_evt[2][ERR_FRAMING]++;
    m.exp_cnt[2][4]++;
    wait_cycles(30);
    m.send_ack(2);
    m.send_pkt(2, k % 2, k % 2, 1, rand_len());
    drain();
  end
  check_credits(2, "ack_checks");

  // a flit on VC 3 uses no credit and is dropped with ERROR FRAMING
  f.data = '0;
  f.side = '0;
  f.side.vc = 2'd3;
  f.side.head = 1'b1;
  f.side.tail = 1'b1;
  // a packet record that is never sent; the peer model marks it not for delivery
  f.pkt = m.new_pkt(3, VC_RSP, 0, 0, 0);
  f.ghost = 1'b1;
  f.overrun = 1'b0;
  m.vcq[3][VC_ACK].push_back(f);
  while (m.vcq[3][VC_ACK].size() != 0) @(posedge clk);
  m.exp_evt[3][ERR_FRAMING]++;
  m.exp_cnt[3][4]++;
  wait_cycles(30);
  m.send_pkt(3, VC_RSP, 0, 0, rand_len());
  drain();
  check_credits(3, "ack_checks");
  m.final_checks(link_up);
endtask

// cycles in which the match request queue of port 0 fills its output stage
// from a RAM read and a bypassed push at once
int mreq_pair_fills = 0;

always @(posedge clk) begin
  if (rst_n && g_ingress[0].u_ingress.u_pkt.u_mreq.read_pending_r &&
      g_ingress[0].u_ingress.u_pkt.u_mreq.bypass)
    mreq_pair_fills++;
end

// brg_mctl holds the match requests of port 0 for a while, then takes one in
// every cycle, while single-flit messages keep arriving in about a third of
// the cycles. When the RAM runs empty, a push right behind the last RAM read
// goes to the output stage in the same cycle as that read's data, and must
// leave after it.
task automatic test_mreq_pair();
  start();
  m.send_pct[0] = 35;
  m.mreq_every[0] = 1'b1;
  for (int round = 0; round < 60; round++) begin
    for (int i = 0; i < 30; i++) m.send_pkt(0, VC_REQ, $urandom % S, 1, 0);
    m.mreq_hold[0] = 1'b1;
    wait_cycles(20 + $urandom % 20);
    m.mreq_hold[0] = 1'b0;
    while (!m.sender_idle()) @(posedge clk);
  end
  drain();
  if (mreq_pair_fills == 0)
    m.fail("mreq_pair: no RAM read and bypassed push filled the output stage together");
  $display("mreq_pair: %0d messages, %0d paired fills", m.n_pkts, mreq_pair_fills);
  check_credits(0, "mreq_pair");
  m.final_checks(link_up);
endtask
