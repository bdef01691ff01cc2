// ack flits beside host reads at full rate, a full ack record queue, and acks
// held across a link restart, included by tb_brg_rx

// all four buffers full of complete packets for both streams while ack flits
// arrive on every port: the host streams take one beat in every cycle, every
// ack reaches brg_e2e once and in order, and every credit comes back
task automatic test_ack_rate();
  longint unsigned idle[S];
  longint unsigned b0[S];
  int acks_sent;
  int both_read;
  int grant_low;
  start();
  m.tready_hold[0] = 1'b1;
  m.tready_hold[1] = 1'b1;
  for (int i = 0; i < 1200; i++)
    m.send_pkt(i % P, $urandom % 2, $urandom % S, 0, 64 * (1 + $urandom % 8));
  wait_cycles(600);
  for (int p = 0; p < P; p++) begin
    if (m.crd_shr[p] != 0) m.fail($sformatf("ack_rate: port %0d buffer not full", p));
  end
  release_host();
  wait_cycles(10);
  for (int s = 0; s < S; s++) begin
    idle[s] = 0;
    b0[s]   = beats_out[s];
  end
  acks_sent = 0;
  both_read = 0;
  grant_low = 0;
  // one ack flit per port every four cycles, a quarter of each link
  for (int c = 0; c < 2000; c++) begin
    for (int p = 0; p < P; p++) begin
      if ((c + p) % 4 == 0) begin
        m.send_ack(p);
        acks_sent++;
      end
    end
    @(posedge clk);
    for (int s = 0; s < S; s++) if (!ej_tvalid[s]) idle[s]++;
    for (int p = 0; p < P; p++) begin
      if (rd_req[p] == '1 && ack_valid[p] && ack_ready[p]) both_read++;
      if (rd_grant[p] != '1) grant_low++;
    end
  end
  $display(
      "ack_rate: %0d and %0d beats in 2,000 cycles, %0d and %0d idle cycles, %0d acks sent, %0d cycles with both engines on a port that passed an ack",
      beats_out[0] - b0[0], beats_out[1] - b0[1], idle[0], idle[1], acks_sent, both_read);
  for (int s = 0; s < S; s++) begin
    if (idle[s] != 0)
      m.fail($sformatf("ack_rate: stream %0d idle in %0d of 2,000 cycles", s, idle[s]));
  end
  if (both_read < 50)
    m.fail($sformatf(
           "ack_rate: only %0d cycles with both engines on a port that passed an ack", both_read));
  if (grant_low != 0) m.fail($sformatf("ack_rate: read grant low in %0d port cycles", grant_low));
  drain(40000);
  for (int p = 0; p < P; p++) check_credits(p, "ack_rate");
  m.final_checks(link_up);
endtask

// brg_e2e holds off the acks of port 1 until the ack reserve and the whole
// shared pool hold ack records, while both streams read data of that port on
// the data reserves; the held records then leave in order
task automatic test_ack_fill();
  int stable;
  int guard;
  int held;
  int first;
  start();
  m.ack_hold[1] = 1'b1;
  for (int i = 0; i < RSV + SHR + 40; i++) m.send_ack(1);
  stable = 0;
  guard  = 0;
  while (stable < 60 && guard < 5000) begin
    @(posedge clk);
    guard++;
    stable = (m.crd_rsv[1][VC_ACK] == 0 && m.crd_shr[1] == 0) ? stable + 1 : 0;
  end
  held = m.exp_ack[1].size();
  if (held != RSV + SHR)
    m.fail($sformatf("ack_fill: %0d ack records held, expected %0d", held, RSV + SHR));
  if (m.vcq[1][VC_ACK].size() != 40)
    m.fail($sformatf("ack_fill: peer holds %0d ack flits, expected 40", m.vcq[1][VC_ACK].size()));
  // data of both streams and VCs on the port while its shared pool is spent
  first = m.n_pkts;
  for (int i = 0; i < 60; i++) m.send_pkt(1, i % 2, (i / 2) % S, 0, 64 * (1 + $urandom % 4));
  guard = 0;
  while (m.undelivered() != 0 || m.vcq[1][VC_REQ].size() != 0 || m.vcq[1][VC_RSP].size() != 0) begin
    @(posedge clk);
    guard++;
    if (guard == 20000) break;
  end
  for (int i = first; i < m.n_pkts; i++) begin
    if (!m.pk[i].delivered)
      m.fail($sformatf("ack_fill: packet %0d not delivered while the acks were held", i));
  end
  if (m.exp_ack[1].size() != RSV + SHR)
    m.fail($sformatf(
           "ack_fill: %0d ack records held after the data, expected %0d",
           m.exp_ack[1].size(),
           RSV + SHR
           ));
  m.ack_hold[1] = 1'b0;
  drain();
  check_credits(1, "ack_fill");
  m.final_checks(link_up);
  $display("ack_fill: %0d ack records held at once, worst ack latency %0d", held,
           m.max_ack_latency);
endtask

// ack records held in the queue across a link drop and restart, with random
// ready of brg_e2e afterwards: the INIT advertises the pools less the held
// records, and every ack and credit comes back once
task automatic test_ack_link_down();
  int stable;
  start();
  m.ack_hold[2] = 1'b1;
  for (int i = 0; i < RSV + 20; i++) m.send_ack(2);
  stable = 0;
  while (stable < 60) begin
    @(posedge clk);
    stable = (m.vcq[2][VC_ACK].size() == 0) ? stable + 1 : 0;
  end
  if (m.exp_ack[2].size() != RSV + 20)
    m.fail($sformatf(
           "ack_link_down: %0d ack records held, expected %0d", m.exp_ack[2].size(), RSV + 20));
  m.link_cmd[2] = 1'b0;
  wait_cycles(40);
  m.link_cmd[2] = 1'b1;
  wait_init(2);
  wait_cycles(40);
  if (m.crd_rsv[2][VC_ACK] != 0 || m.crd_shr[2] != SHR - 20)
    m.fail($sformatf(
           "ack_link_down: INIT gave %0d ack and %0d shared credits, expected 0 and %0d",
           m.crd_rsv[2][VC_ACK],
           m.crd_shr[2],
           SHR - 20
           ));
  m.ack_ready_pct = 40;
  m.ack_hold[2]   = 1'b0;
  for (int round = 0; round < 4; round++) begin
    random_traffic(60, 30);
    wait_cycles(300);
  end
  drain();
  for (int p = 0; p < P; p++) check_credits(p, "ack_link_down");
  m.final_checks(link_up);
endtask

// a reset of one cycle in a cycle in which brg_e2e takes an ack record: no
// credit of the old epoch is returned in the new one, and every credit of the
// new one comes back
task automatic test_ack_reset();
  int guard;
  start();
  for (int i = 0; i < 200; i++) m.send_ack(i % P);
  guard = 0;
  do begin
    @(negedge clk);
    guard++;
  end while ((ack_valid & ack_ready) == '0 && guard < 1000);
  if ((ack_valid & ack_ready) == '0) m.fail("ack_reset: no ack record taken");
  rst_n = 1'b0;
  run   = 1'b0;
  m.reset_model();
  mres_q.delete();
  mres_at.delete();
  for (int s = 0; s < S; s++) cur_pkt[s] = -1;
  @(negedge clk);
  rst_n = 1'b1;
  wait_cycles(20);
  run = 1'b1;
  for (int p = 0; p < P; p++) wait_init(p);
  for (int p = 0; p < P; p++) check_credits(p, "ack_reset");
  for (int round = 0; round < 3; round++) begin
    random_traffic(60, 40);
    wait_cycles(300);
  end
  drain();
  for (int p = 0; p < P; p++) check_credits(p, "ack_reset");
  m.final_checks(link_up);
endtask
