// two deliveries per cycle: every delivered pair is acked once, in a record
// for its source, in delivery order per stream
typedef struct {
  int stream;
  int index;
} dual_pos_t;

bit dual_check;
dual_pos_t dual_pos[longint];  // delivered pairs not yet seen in a record
int dual_next[NUM_STREAMS][int];  // next index per stream and source
int dual_count[NUM_STREAMS][int];  // pairs delivered per stream and source
int dual_taken[NUM_STREAMS];
int dual_acked;
int cov_fill_both;  // two sources at seven pairs deliver in one cycle
int cov_pair_reopen;  // two pairs of one source reach a seven-pair slot

function automatic longint dual_key(int src, int pid, int gen);
  return (longint'(src) << 16) | (longint'(pid) << 4) | longint'(gen);
endfunction

task automatic dual_clear();
  dual_pos.delete();
  for (int s = 0; s < NUM_STREAMS; s++) begin
    dual_next[s].delete();
    dual_count[s].delete();
    dual_taken[s] = 0;
  end
  dual_acked = 0;
  cov_fill_both = 0;
  cov_pair_reopen = 0;
endtask

// called by the harness before the coalescing model updates
task automatic dual_sample();
  bit taken[NUM_STREAMS];
  for (int s = 0; s < NUM_STREAMS; s++) taken[s] = dlv_ready[s] && dlv_valid[s];
  if (dlv_valid == '1 && dlv[0].src_nid != dlv[1].src_nid && pend_size(
          int'(dlv[0].src_nid)
      ) == ACK_PAIRS - 1 && pend_size(
          int'(dlv[1].src_nid)
      ) == ACK_PAIRS - 1)
    cov_fill_both++;
  if (taken[0] && taken[1] && dlv[0].src_nid == dlv[1].src_nid && pend_size(
          int'(dlv[0].src_nid)
      ) == ACK_PAIRS - 1)
    cov_pair_reopen++;
  for (int s = 0; s < NUM_STREAMS; s++) begin
    if (taken[s]) begin
      int src;
      longint key;
      src = int'(dlv[s].src_nid);
      key = dual_key(src, int'(dlv[s].pkt_id), int'(dlv[s].gen));
      if (dual_pos.exists(key)) fail($sformatf("test delivered pair %0h twice", key));
      if (!dual_count[s].exists(src)) begin
        dual_count[s][src] = 0;
        dual_next[s][src]  = 0;
      end
      dual_pos[key] = '{stream: s, index: dual_count[s][src]};
      dual_count[s][src]++;
      dual_taken[s]++;
    end
  end
  for (int p = 0; p < PORTS; p++) begin
    if (ackrec_valid[p] && ackrec_ready[p]) begin
      int src;
      src = int'(ackrec.dst_nid);
      if (ackrec.count == 0 || int'(ackrec.count) > ACK_PAIRS)
        fail($sformatf("record for %0d with count %0d", src, ackrec.count));
      for (int i = 0; i < ACK_PAIRS; i++) begin
        longint key;
        dual_pos_t at;
        if (i >= int'(ackrec.count)) begin
          if (ackrec.pairs[i] != '0)
            fail($sformatf("record for %0d: pair %0d above count", src, i));
          continue;
        end
        key = dual_key(src, int'(ackrec.pairs[i].pkt_id), int'(ackrec.pairs[i].gen));
        if (!dual_pos.exists(key)) begin
          fail($sformatf(
               "record for %0d acks %0d/%0d, not delivered or acked before",
               src,
               ackrec.pairs[i].pkt_id,
               ackrec.pairs[i].gen
               ));
          continue;
        end
        at = dual_pos[key];
        if (at.index != dual_next[at.stream][src])
          fail($sformatf(
               "record for %0d acks pair %0d of stream %0d, expected pair %0d",
               src,
               at.index,
               at.stream,
               dual_next[at.stream][src]
               ));
        dual_next[at.stream][src] = at.index + 1;
        dual_pos.delete(key);
        dual_acked++;
      end
    end
  end
endtask

// both streams loaded with n pairs each; returns the cycles until both are taken
task automatic dual_burst(int src0, int src1, int n, int skew, ref int pid, output int cycles);
  int waited;
  for (int i = 0; i < n; i++) begin
    dlvq[0].push_back(mk_dlv(src0, pid % IDS));
    pid++;
  end
  if (skew > 0) wait_cycles(skew);
  for (int i = 0; i < n; i++) begin
    dlvq[1].push_back(mk_dlv(src1, pid % IDS));
    pid++;
  end
  waited = 0;
  while (dlvq[0].size() + dlvq[1].size() > 0 && waited < 10 * n) begin
    @(negedge clk);
    waited++;
  end
  cycles = waited + skew;
endtask

task automatic coal_dual();
  int pid;
  int cycles;
  int bound;
  reset_dut(0);
  dual_clear();
  coal_check = 1'b1;
  dual_check = 1'b1;
  dlv_idle_mode = 1;
  pid = 0;

  // one source on both streams: a record of eight every four cycles
  cfg.ack_timer = 16'd1000;
  dual_burst(2000, 2000, 64, 0, pid, cycles);
  if (cycles > 64) fail($sformatf("64 pairs per stream of one source took %0d cycles", cycles));
  $display("coal_dual: one source, 64 pairs per stream in %0d cycles", cycles);
  coal_settle(200);

  // one source, stream 1 a cycle late: the pair reaches a seven-pair slot
  dual_burst(2001, 2001, 63, 1, pid, cycles);
  if (cycles > 64) fail($sformatf("63 pairs per stream, skewed by one, took %0d cycles", cycles));
  coal_settle(1200);

  // two sources filling their records in the same cycle: one stream waits
  // a cycle for the record queue, once per record at most
  dual_burst(2100, 2101, 64, 0, pid, cycles);
  bound = 64 + 64 / ACK_PAIRS;
  if (cycles > bound)
    fail($sformatf("64 pairs per stream of two sources took %0d cycles, bound %0d", cycles, bound));
  $display("coal_dual: two sources, 64 pairs per stream in %0d cycles", cycles);
  coal_settle(200);

  // timer flush of a third source while both streams deliver
  cfg.ack_timer = 16'd20;
  for (int k = 1; k < ACK_PAIRS; k++) begin
    for (int i = 0; i < k; i++) begin
      dlvq[i%2].push_back(mk_dlv(2200, pid % IDS));
      pid++;
    end
    wait_cycles(3 + k);
    dual_burst(2201, 2202, 30, k % 2, pid, cycles);
    coal_settle(200);
  end

  // slot replacement: eight sources held, new sources on both streams
  cfg.ack_timer = 16'hffff;
  for (int round = 0; round < 8; round++) begin
    for (int s = 0; s < COAL_SLOTS; s++) begin
      dlvq[s%2].push_back(mk_dlv(2300 + s, pid % IDS));
      pid++;
    end
    wait_cycles(10);
    for (int i = 0; i < 12; i++) begin
      dlvq[0].push_back(mk_dlv(2400 + 16 * round + i, pid % IDS));
      pid++;
      dlvq[1].push_back(
          mk_dlv(
          (i % 2 == 0) ? 2300 + $urandom_range(COAL_SLOTS - 1) : 2500 + 16 * round + i, pid % IDS));
      pid++;
    end
    wait_cycles(40);
  end
  cfg.ack_timer = 16'd1;
  coal_settle(500);

  // random: both streams loaded, few or many sources, short timers, backpressure
  for (int round = 0; round < 40; round++) begin
    int pool;
    cfg.ack_timer = 16'($urandom_range(40, 3));
    rec_ready_pct = $urandom_range(100, 15);
    dlv_idle_mode = $urandom_range(2, 1);
    pool = (round % 3 == 0) ? 2 : (round % 3 == 1) ? 5 : 12;
    for (int i = 0; i < 60; i++) begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        dlvq[s].push_back(mk_dlv(2600 + $urandom_range(pool - 1), pid % IDS));
        pid++;
      end
      if ($urandom_range(7) == 0) wait_cycles($urandom_range(int'(cfg.ack_timer) + 2));
      while (dlvq[0].size() + dlvq[1].size() > 8) @(negedge clk);
    end
  end
  rec_ready_pct = 100;
  coal_settle(5000);
  wait_cycles(20);

  $display("coal_dual: %0d + %0d delivered, %0d acked, %0d cycles with two deliveries",
           dual_taken[0], dual_taken[1], dual_acked, cov_dual);
  $display("coal_dual: flushes: %0d full by a pair, %0d timer and %0d slot with two deliveries",
           cov_dual_full, cov_dual_timer, cov_dual_slot);
  $display("coal_dual: %0d fills on both streams, %0d pairs on a seven-pair slot", cov_fill_both,
           cov_pair_reopen);
  if (dual_pos.size() != 0) fail($sformatf("%0d delivered pairs never acked", dual_pos.size()));
  if (dual_acked != dual_taken[0] + dual_taken[1])
    fail($sformatf("%0d pairs acked, %0d delivered", dual_acked, dual_taken[0] + dual_taken[1]));
  if (coal_acked != coal_dlvs)
    fail($sformatf("model: %0d pairs flushed, %0d delivered", coal_acked, coal_dlvs));
  if (cov_dual == 0 || cov_dual_full == 0 || cov_dual_timer == 0 || cov_dual_slot == 0
        || cov_fill_both == 0 || cov_pair_reopen == 0)
    fail("a two-delivery case was not reached");
endtask
