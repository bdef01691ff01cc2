// ejection rate of short packets, included by tb_brg_rx

function automatic bit mreq_open();
  for (int p = 0; p < P; p++) if (m.exp_mreq[p].size() != 0) return 1'b1;
  return 1'b0;
endfunction

// Packets of BEATS flits on the first PORTS ports, complete in the buffers and
// with their results present before the host streams are released. They take
// either data VC, and half the requests are messages, or with MESSAGES all are
// request-VC messages, so that every packet waits for its result. With
// PENDING, each stream also has a message whose result is held back at the
// tail of a request queue, on port 1 when one port carries the traffic and on
// the last port otherwise. A stream must show a beat in every cycle with tready
// high until its measured packets are out, and tready is held high.
task automatic rate_run(string name, int ports, int beats, bit pending, bit messages = 0);
  int per_queue;
  int measured[S][$];
  int held[S];
  int held_port;
  longint unsigned cycles[S];
  longint unsigned idle[S];
  longint unsigned got[S];
  int left[S];
  int guard;
  start();
  m.tready_hold[0] = 1'b1;
  m.tready_hold[1] = 1'b1;
  m.mres_delay_max = 4;
  per_queue = (ports == 1) ? 200 / beats / S : 100 / beats / S;
  for (int i = 0; i < per_queue; i++) begin
    for (int p = 0; p < ports; p++) begin
      for (int s = 0; s < S; s++) begin
        int vc;
        int idx;
        vc = messages ? VC_REQ : $urandom % NUM_DATA_VCS;
        idx = m.new_pkt(p, vc, s, vc == VC_REQ && (messages || ($urandom % 2) != 0),
                        (beats - 1) * 64);
        m.push_flits(idx);
        measured[s].push_back(idx);
      end
    end
  end

  // every measured packet stored complete and its result back
  guard = 0;
  while ((!m.sender_idle() || mres_q.size() != 0 || mreq_open()) && guard < 5000) begin
    @(posedge clk);
    guard++;
  end
  wait_cycles(20);
  if (!m.sender_idle()) m.fail($sformatf("%s: packets not stored before the release", name));

  // messages whose results stay back during the measurement
  held_port = (ports == 1) ? 1 : ports - 1;
  for (int s = 0; s < S; s++) held[s] = -1;
  if (pending) begin
    m.mres_delay_max = 1000;
    for (int s = 0; s < S; s++) begin
      held[s] = m.new_pkt(held_port, VC_REQ, s, 1, 0);
      m.push_flits(held[s]);
    end
    guard = 0;
    while ((!m.sender_idle() || m.exp_mreq[held_port].size() != 0) && guard < 5000) begin
      @(negedge clk);
      guard++;
      foreach (mres_at[i]) mres_at[i] = cycle + 1000000;
    end
    wait_cycles(20);
  end

  // release both streams and count idle cycles while measured packets remain
  for (int s = 0; s < S; s++) begin
    cycles[s] = 0;
    idle[s] = 0;
    got[s] = 0;
    left[s] = measured[s].size();
  end
  m.tready_hold[0] = 1'b0;
  m.tready_hold[1] = 1'b0;
  guard = 0;
  while ((left[0] != 0 || left[1] != 0) && guard < 5000) begin
    @(negedge clk);
    guard++;
    for (int s = 0; s < S; s++) begin
      if (left[s] != 0 && ej_tready[s]) begin
        cycles[s]++;
        if (!ej_tvalid[s]) idle[s]++;
      end
      if (left[s] != 0 && ej_tvalid[s] && ej_tready[s]) begin
        got[s]++;
        if (ej_tlast[s]) left[s]--;
      end
    end
  end
  for (int s = 0; s < S; s++) begin
    $display(
        "%s: stream %0d, %0d beats in %0d cycles with tready high, %0d idle, %0d.%03d beats per cycle",
        name, s, got[s], cycles[s], idle[s], got[s] / cycles[s],
        (got[s] * 1000 / cycles[s]) % 1000);
    if (left[s] != 0)
      m.fail($sformatf("%s: stream %0d, %0d packets not delivered", name, s, left[s]));
    if (got[s] != longint'(measured[s].size() * beats))
      m.fail($sformatf(
             "%s: stream %0d, %0d beats, expected %0d", name, s, got[s], measured[s].size() * beats
             ));
    if (idle[s] != 0)
      m.fail($sformatf("%s: stream %0d idle in %0d of %0d cycles", name, s, idle[s], cycles[s]));
    if (pending && m.pk[held[s]].delivered)
      m.fail($sformatf("%s: stream %0d, held message delivered during the measurement", name, s));
  end

  // held results released
  if (pending) begin
    @(negedge clk);
    foreach (mres_at[i]) mres_at[i] = cycle;
  end
  drain();
  m.final_checks(link_up);
endtask

// Two-beat requests for stream 0 on all four ports at full link rate, which
// builds a backlog on every port. Requests start round-robin over the ports,
// so past the first and before the last few, each request's port follows the
// one before.
task automatic rr_order();
  int starts[$];
  int per_port;
  start();
  per_port = 24;
  for (int i = 0; i < per_port; i++) begin
    for (int p = 0; p < P; p++) m.send_pkt(p, VC_REQ, 0, 0, 64);
  end
  while (starts.size() < per_port * P) begin
    @(negedge clk);
    if (ej_tvalid[0] && ej_tready[0] && cur_pkt[0] < 0) begin
      eject_hdr_t h;
      h = eject_hdr_t'(ej_tdata[0]);
      starts.push_back(m.pk[32'(h.hdr.pkt_id)].port);
    end
  end
  for (int i = 2 * P; i < (per_port - 2) * P; i++) begin
    if (starts[i] != (starts[i-1] + 1) % P)
      m.fail(
          $sformatf(
          "rr_order: request %0d from port %0d after one from port %0d", i, starts[i], starts[i-1]
          ));
  end
  drain();
  m.final_checks(link_up);
endtask

// A complete request goes ahead of a response still arriving. Stream 0 is held
// inside a long packet of port 2 while a slow response for it starts to arrive
// on port 0 and a one-beat request arrives complete on port 1.
task automatic tier_order();
  int lead;
  int rsp;
  int req;
  int guard;
  start();
  m.tready_hold[0] = 1'b1;
  lead = m.new_pkt(2, VC_REQ, 0, 0, 20 * 64);
  m.push_flits(lead);
  guard = 0;
  while (m.pk[lead].n_sent < 8 && guard < 2000) begin
    @(posedge clk);
    guard++;
  end
  wait_cycles(10);
  m.send_pct[0] = 5;
  rsp = m.new_pkt(0, VC_RSP, 0, 0, 40 * 64);
  m.push_flits(rsp);
  req = m.new_pkt(1, VC_REQ, 0, 0, 0);
  m.push_flits(req);
  guard = 0;
  while ((m.pk[rsp].n_sent < 2 || m.pk[req].n_sent == 0) && guard < 2000) begin
    @(posedge clk);
    guard++;
  end
  wait_cycles(10);
  if (m.pk[rsp].n_sent >= m.pk[rsp].nflits)
    m.fail("tier_order: the response arrived complete before the release");
  m.tready_hold[0] = 1'b0;
  drain(40000);
  if (m.pk[req].t_hdr_beat > m.pk[rsp].t_hdr_beat)
    m.fail($sformatf(
           "tier_order: request header beat in cycle %0d after the response's in %0d",
           m.pk[req].t_hdr_beat,
           m.pk[rsp].t_hdr_beat
           ));
  m.final_checks(link_up);
endtask

// every queued flit sent to the buffers
task automatic drain_peer();
  int guard;
  guard = 0;
  while (!m.sender_idle() && guard < 5000) begin
    @(posedge clk);
    guard++;
  end
  wait_cycles(20);
  if (!m.sender_idle()) m.fail("flits not sent before the release");
endtask

task automatic run_rate_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "rate_1beat_port1": rate_run(name, 1, 1, 0);
    "rate_1beat_port4": rate_run(name, P, 1, 0);
    "rate_2beat_port1": rate_run(name, 1, 2, 0);
    "rate_2beat_port4": rate_run(name, P, 2, 0);
    "rate_1beat_port1_pending": rate_run(name, 1, 1, 1);
    "rate_1beat_port4_pending": rate_run(name, P, 1, 1);
    "rate_2beat_port4_pending": rate_run(name, P, 2, 1);
    "rate_msg_port1": rate_run(name, 1, 1, 0, 1);
    "rate_msg_port4_pending": rate_run(name, P, 1, 1, 1);
    "rr_order": rr_order();
    "tier_order": tier_order();
    default: found = 1'b0;
  endcase
endtask
