// ack flit whose bits 127:108 differ from its src_nid
function automatic tx_flit_t detail_ack(bit bad_crc, bit bad_nid, bit tail);
  ack_t a;
  tx_flit_t f;
  a = '0;
  a.dst_nid = bad_nid ? (LOCAL_NID ^ 20'h0_0040) : LOCAL_NID;
  a.src_nid = 20'h5_A5A5;
  a.count = 4'd8;
  for (int i = 0; i < ACK_PAIRS; i++) a.pairs[i] = 16'(32'h1021 * (i + 1));
  a.pairs[6] = 16'h7CDE;
  a.pairs[7] = 16'h89AB;
  f.data = m.seal(a);
  if (bad_crc) f.data[CRC_LSB+3] = !f.data[CRC_LSB+3];
  f.side = '0;
  f.side.vc = VC_ACK;
  f.side.head = 1'b1;
  f.side.tail = tail;
  f.pkt = -1;
  f.ghost = 1'b0;
  f.overrun = 1'b0;
  if (f.data[127:108] != 20'h8_9AB7) m.fail("err_detail: ack flit bits 127:108 not 0x89AB7");
  return f;
endfunction

// one flit on port p, then exactly one ERROR event with the code and detail given
task automatic expect_one_error(int p, tx_flit_t f, err_code_e code, logic [31:0] detail,
                                string what);
  int n0;
  int guard;
  n0 = m.evt_log_code[p].size();
  m.vcq[p][f.side.vc].push_back(f);
  while (m.vcq[p][f.side.vc].size() != 0) @(posedge clk);
  guard = 0;
  while (m.evt_log_code[p].size() == n0 && guard < 50) begin
    @(posedge clk);
    guard++;
  end
  wait_cycles(10);
  if (m.evt_log_code[p].size() != n0 + 1) begin
    m.fail($sformatf(
           "err_detail: %s gave %0d events, expected one", what, m.evt_log_code[p].size() - n0));
  end else if (m.evt_log_code[p][n0] != 32'(code)) begin
    m.fail($sformatf("err_detail: %s gave code %0d, expected %0d", what, m.evt_log_code[p][n0], code
           ));
  end else if (m.evt_log_detail[p][n0] != 32'(detail)) begin
    m.fail(
        $sformatf(
        "err_detail: %s gave detail 0x%08x, expected 0x%08x", what, m.evt_log_detail[p][n0], detail
        ));
  end
endtask

// the ERROR detail of an ack flit holds its own src_nid in bits 21:2, and that of
// a header flit the header's src_nid
task automatic test_ack_err_detail();
  tx_flit_t f;
  logic [31:0] ack_detail;
  int b;
  int stable;
  ack_detail = {10'b0, 20'h5_A5A5, 2'(VC_ACK)};
  start();

  expect_one_error(1, detail_ack(1'b0, 1'b1, 1'b1), ERR_DST_NID, ack_detail, "ack DST_NID");
  expect_one_error(1, detail_ack(1'b1, 1'b0, 1'b1), ERR_HDR_CRC, ack_detail, "ack HDR_CRC");

  // an ack flit without its tail is dropped as a framing error
  expect_one_error(1, detail_ack(1'b0, 1'b0, 1'b0), ERR_FRAMING, ack_detail, "ack FRAMING");
  void'(m.exp_ack[1].pop_back());
  void'(m.ack_sent_at[1].pop_back());
  m.exp_cnt[1][5]--;
  m.exp_evt[1][ERR_FRAMING]++;
  m.exp_cnt[1][4]++;

  // header flits of both data VCs keep the header layout
  for (int vc = 0; vc < NUM_DATA_VCS; vc++) begin
    b = m.new_pkt(1, vc, vc % S, 0, 64, 0, 1);
    f.data = m.pk[b].flit[0];
    f.side = '0;
    f.side.vc = VC_W'(vc);
    f.side.head = 1'b1;
    f.side.tail = (m.pk[b].nflits == 1);
    f.pkt = b;
    f.ghost = 1'b0;
    f.overrun = 1'b0;
    expect_one_error(1, f, ERR_DST_NID, {10'b0, m.pk[b].hdr.src_nid, 2'(vc)}, "header DST_NID");
    m.push_flits(b, 1);
  end
  drain();

  // an ack flit that claims the exhausted shared pool
  m.tready_hold[0] = 1'b1;
  m.tready_hold[1] = 1'b1;
  for (int i = 0; i < 4; i++) m.send_pkt(0, VC_REQ, i % 2, 1, MAX_PAYLOAD_BYTES);
  stable = 0;
  while (stable < 60) begin
    @(posedge clk);
    stable = (m.crd_rsv[0][VC_REQ] == 0 && m.crd_shr[0] == 0) ? stable + 1 : 0;
  end
  f = detail_ack(1'b0, 1'b0, 1'b1);
  f.overrun = 1'b1;
  expect_one_error(0, f, ERR_OVERRUN, ack_detail, "ack OVERRUN");
  release_host();
  drain();

  for (int p = 0; p < 2; p++) check_credits(p, "err_detail");
  m.final_checks(link_up);
endtask
