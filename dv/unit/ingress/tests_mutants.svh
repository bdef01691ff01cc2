// a message waiting at its queue head is picked in the cycle after its result
// arrives, so its header beat follows the result by 4 cycles
localparam int RESULT_TO_BEAT = 4;

longint unsigned res_seen_at[P][int];

always @(posedge clk) begin
  if (rst_n && mres_valid) res_seen_at[32'(mres.port)][32'(mres.ticket)] = cycle;
end

task automatic test_result_wait();
  int worst;
  start();
  worst = 0;
  for (int round = 0; round < 2 * P * S; round++) begin
    int p;
    int s;
    int idx;
    int guard;
    longint unsigned lag;
    p = round % P;
    s = (round / P) % S;

    // one-beat message, complete at its queue head, result held back
    m.mres_delay_max = 1000;
    idx = m.new_pkt(p, VC_REQ, s, 1, 0);
    m.push_flits(idx);
    guard = 0;
    while ((!m.sender_idle() || m.exp_mreq[p].size() != 0) && guard < 5000) begin
      @(negedge clk);
      guard++;
      foreach (mres_at[i]) mres_at[i] = cycle + 1000000;
    end
    wait_cycles(20 + $urandom % 8);
    if (m.pk[idx].delivered)
      m.fail($sformatf("result_wait: packet %0d left without its result", idx));

    // release the result and wait for the header beat
    @(negedge clk);
    foreach (mres_at[i]) mres_at[i] = cycle;
    drain();
    if (!res_seen_at[p].exists(32'(m.pk[idx].ticket))) begin
      m.fail($sformatf("result_wait: no result seen for packet %0d", idx));
    end else begin
      lag = m.pk[idx].t_hdr_beat - res_seen_at[p][32'(m.pk[idx].ticket)];
      if (int'(lag) > worst) worst = int'(lag);
      if (lag != longint'(RESULT_TO_BEAT))
        m.fail($sformatf(
               "result_wait: port %0d stream %0d, header beat %0d cycles after the result, not %0d",
               p, s, lag, RESULT_TO_BEAT));
    end
    res_seen_at[p].delete();
  end
  $display("result_wait: %0d messages, at most %0d cycles from result to header beat", 2 * P * S,
           worst);
  m.final_checks(link_up);
endtask

// a message without its result is no candidate, so it never holds the
// responses of its stream back
task automatic test_result_hold();
  int msg;
  int rsp[$];
  int guard;
  start();
  for (int s = 0; s < S; s++) begin
    rsp.delete();
    m.mres_delay_max = 1000;
    msg = m.new_pkt(P - 1, VC_REQ, s, 1, 0);
    m.push_flits(msg);
    guard = 0;
    while ((!m.sender_idle() || m.exp_mreq[P-1].size() != 0) && guard < 5000) begin
      @(negedge clk);
      guard++;
      foreach (mres_at[i]) mres_at[i] = cycle + 1000000;
    end
    wait_cycles(20);

    // responses of the same stream on the other ports, result still held
    for (int i = 0; i < 12; i++) begin
      for (int p = 0; p < P - 1; p++) begin
        int idx;
        idx = m.new_pkt(p, VC_RSP, s, 0, 64 * ($urandom % 3));
        m.push_flits(idx);
        rsp.push_back(idx);
      end
    end
    guard = 0;
    while (guard < 3000) begin
      bit all_out;
      @(negedge clk);
      guard++;
      foreach (mres_at[i]) mres_at[i] = cycle + 1000000;
      all_out = 1'b1;
      foreach (rsp[i]) if (!m.pk[rsp[i]].delivered) all_out = 1'b0;
      if (all_out) break;
    end
    foreach (rsp[i]) begin
      if (!m.pk[rsp[i]].delivered)
        m.fail($sformatf(
               "result_hold: stream %0d, response %0d held back by a message without its result",
               s, rsp[i]));
    end
    if (m.pk[msg].delivered)
      m.fail($sformatf("result_hold: message %0d left without its result", msg));

    // release the result
    @(negedge clk);
    foreach (mres_at[i]) mres_at[i] = cycle;
    drain();
  end
  m.final_checks(link_up);
endtask
