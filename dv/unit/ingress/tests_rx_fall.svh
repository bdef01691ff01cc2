// flits of the cycle in which the live link falls: dropped, uncounted, silent
task automatic fall_phase(int p, tx_flit_t f, int open, string what);
  int cnt0[7];
  int evt0[16];
  bit seen;
  ctrl_t c;
  c = ctrl_t'(f.data);
  for (int k = 0; k < 7; k++) cnt0[k] = m.got_cnt[p][k];
  for (int k = 0; k < 16; k++) evt0[k] = m.got_evt[p][k];
  m.fall_flit[p] = f;
  m.fall_valid[p] = 1'b1;
  m.link_cmd[p] = 1'b0;
  seen = 1'b0;
  repeat (12) begin
    @(negedge clk);
    // fall cycle: live link low, registered link high
    if (rx_valid[p] && !port_now[p] && port_live[p] && rx_data[p] == f.data && rx_side[p] == f.side)
      seen = 1'b1;
    if (f.side.ctrl && rx_ctrl_valid[p] && rx_ctrl[p] == c)
      m.fail($sformatf("link_fall_rx: %s passed to o_rx_ctrl", what));
  end
  if (!seen) m.fail($sformatf("link_fall_rx: %s not presented in the fall cycle", what));
  if (m.fall_valid[p]) m.fail($sformatf("link_fall_rx: %s left unsent", what));
  wait_cycles(60);
  // one framing close, nothing else
  for (int k = 0; k < 7; k++) begin
    if (m.got_cnt[p][k] - cnt0[k] != (k == 4 ? 1 : 0))
      m.fail($sformatf(
             "link_fall_rx: %s moved counter %0d by %0d", what, k, m.got_cnt[p][k] - cnt0[k]));
  end
  for (int k = 0; k < 16; k++) begin
    if (m.got_evt[p][k] - evt0[k] != (k == int'(ERR_FRAMING) ? 1 : 0))
      m.fail($sformatf(
             "link_fall_rx: %s raised %0d events of code %0d", what, m.got_evt[p][k] - evt0[k], k));
  end
  if (!m.pk[open].framing || m.pk[open].trunc != 1)
    m.fail($sformatf("link_fall_rx: %s open packet not closed", what));
  m.link_cmd[p] = 1'b1;
  wait_init(p);
  drain();
  if (!m.pk[open].delivered) m.fail($sformatf("link_fall_rx: %s open packet not delivered", what));
endtask

// the head of an open packet, then one more flit on port p
function automatic tx_flit_t fall_flit(int b, int i, bit head);
  tx_flit_t f;
  f.data = m.pk[b].flit[i];
  f.side = '0;
  f.side.vc = VC_W'(m.pk[b].vc);
  f.side.head = head;
  f.side.tail = (i == m.pk[b].nflits - 1);
  f.side.pool = POOL_RESERVED;
  f.pkt = -1;
  f.ghost = 1'b0;
  f.overrun = 1'b0;
  return f;
endfunction

task automatic test_link_fall_rx();
  int p;
  int b;
  int h;
  tx_flit_t f;
  ctrl_t c;
  p = 1;
  start();
  for (int phase = 0; phase < 3; phase++) begin
    b = m.new_pkt(p, VC_RSP, phase % S, 0, 640);
    m.push_flits(b, 0, 1);
    while (m.pk[b].n_sent < 1) @(posedge clk);
    wait_cycles(5);
    case (phase)
      // body flit of the open packet
      0: begin
        f = fall_flit(b, 1, 1'b0);
        fall_phase(p, f, b, "body flit");
      end
      // head flit of another packet
      1: begin
        h = m.new_pkt(p, VC_REQ, 0, 1, 640);
        m.pk[h].deliver = 1'b0;
        f = fall_flit(h, 0, 1'b1);
        fall_phase(p, f, b, "head flit");
      end
      // control flit with credit returns
      default: begin
        c = '0;
        c.ret_shared = CREDIT_W'(5);
        for (int v = 0; v < NUM_VCS; v++) c.ret_rsv[v] = CREDIT_W'(3);
        f.data = FLIT_W'(c);
        f.side = '{ctrl: 1'b1, vc: '0, head: 1'b0, tail: 1'b0, pool: 1'b0};
        f.pkt = -1;
        f.ghost = 1'b0;
        f.overrun = 1'b0;
        fall_phase(p, f, b, "control flit");
      end
    endcase
  end
  check_credits(p, "link_fall_rx");
  m.final_checks(link_up);
endtask
