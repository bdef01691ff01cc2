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

// held deliveries: with wait_strict none is allowed, otherwise only in a
// cycle in which a record leaves at a port (the record path is busy)
bit wait_check;
bit wait_strict;
int held;

// the cycle of a directed pair of deliveries
bit probe;
int probe_kind[NUM_STREAMS];  // open on a free slot, on a victim, 1 to 6 pairs, 7 pairs, one source
int probe_timer_src;  // source whose timer expires around the pair, or -1
int cov_kind[5][5];
int cov_victim_hit;  // the victim of one stream is the slot the other hits
int cov_victim_free;  // two sources open with one free slot, the victim pointer on it
int cov_two_victims;
int cov_two_records;  // both deliveries push a record
int cov_timer_pair;  // a timer expired in the cycle of the pair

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
  wait_check = 1'b0;
  wait_strict = 1'b0;
  held = 0;
  probe = 1'b0;
  foreach (cov_kind[a, b]) cov_kind[a][b] = 0;
  cov_victim_hit  = 0;
  cov_victim_free = 0;
  cov_two_victims = 0;
  cov_two_records = 0;
  cov_timer_pair  = 0;
endtask

task automatic probe_sample();
  int vic;
  int k0;
  int k1;
  if (!probe || dlv_valid != '1) return;
  probe = 1'b0;
  k0 = probe_kind[0];
  k1 = probe_kind[1];
  cov_kind[k0][k1]++;
  vic = int'(u_dut.u_coal.victim_r);
  if (k0 == 1 && u_dut.u_coal.slot_hit[1][vic]) cov_victim_hit++;
  if (k1 == 1 && u_dut.u_coal.slot_hit[0][vic]) cov_victim_hit++;
  if (k0 == 0 && k1 == 1 && !u_dut.u_coal.slot_valid_r[vic]) cov_victim_free++;
  if (k0 == 1 && k1 == 1) cov_two_victims++;
  if (k0 % 2 == 1 && k1 % 2 == 1) cov_two_records++;
  if (probe_timer_src >= 0 && pend_size(probe_timer_src) > 0)
    if (cycle - pend[probe_timer_src][0].cycle > longint'(cfg.ack_timer)) cov_timer_pair++;
endtask

// called by the harness before the coalescing model updates
task automatic dual_sample();
  bit taken[NUM_STREAMS];
  for (int s = 0; s < NUM_STREAMS; s++) taken[s] = dlv_ready[s] && dlv_valid[s];
  probe_sample();
  if (wait_check) begin
    bit moved;
    moved = 1'b0;
    for (int p = 0; p < PORTS; p++) if (ackrec_valid[p] && ackrec_ready[p]) moved = 1'b1;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (dlv_valid[s] && !taken[s]) begin
        held++;
        if (wait_strict)
          fail($sformatf(
               "stream %0d delivery from %0d held (other stream %0s from %0d, %0d and %0d pairs pending)",
               s,
               dlv[s].src_nid,
               dlv_valid[1-s] ? (taken[1-s] ? "taken" : "held") : "idle",
               dlv[1-s].src_nid,
               pend_size(
                   int'(dlv[s].src_nid)
               ),
               pend_size(
                   int'(dlv[1-s].src_nid)
               )
               ));
        else if (!moved)
          fail($sformatf(
               "stream %0d delivery from %0d held while no record leaves", s, dlv[s].src_nid));
      end
    end
  end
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
      src = int'(ackrec[p].dst_nid);
      if (ackrec[p].count == 0 || int'(ackrec[p].count) > ACK_PAIRS)
        fail($sformatf("record for %0d with count %0d", src, ackrec[p].count));
      for (int i = 0; i < ACK_PAIRS; i++) begin
        longint key;
        dual_pos_t at;
        if (i >= int'(ackrec[p].count)) begin
          if (ackrec[p].pairs[i] != '0)
            fail($sformatf("record for %0d: pair %0d above count", src, i));
          continue;
        end
        key = dual_key(src, int'(ackrec[p].pairs[i].pkt_id), int'(ackrec[p].pairs[i].gen));
        if (!dual_pos.exists(key)) begin
          fail($sformatf(
               "record for %0d acks %0d/%0d, not delivered or acked before",
               src,
               ackrec[p].pairs[i].pkt_id,
               ackrec[p].pairs[i].gen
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

  // two sources filling their records in the same cycle
  dual_burst(2100, 2101, 64, 0, pid, cycles);
  if (cycles > 64) fail($sformatf("64 pairs per stream of two sources took %0d cycles", cycles));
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

// every slot emptied by the timer, then the timer off
task automatic coal_empty();
  cfg.ack_timer = 16'd1;
  coal_settle(400);
  cfg.ack_timer = 16'hffff;
endtask

// n pairs of one source on stream 0, one per cycle
task automatic coal_fill(int src, int n, ref int pid);
  for (int i = 0; i < n; i++) begin
    dlvq[0].push_back(mk_dlv(src, pid % IDS));
    pid++;
  end
  while (dlvq[0].size() > 0) @(negedge clk);
endtask

// A delivery on each stream in one cycle, from sources holding k0 and k1
// pairs (0 opens a slot, 7 fills the record) with free slots left, and
// from one source holding k0 pairs. Both must be taken in that cycle, and
// every pair is checked at its flush and at the ports.
task automatic coal_combos();
  int pid;
  int base;
  reset_dut(0);
  dual_clear();
  coal_check = 1'b1;
  dual_check = 1'b1;
  wait_check = 1'b1;
  wait_strict = 1'b1;
  dlv_idle_mode = 1;
  pid = 0;
  base = 3000;

  for (int timer = 0; timer < 2; timer++) begin
    for (int k0 = 0; k0 < ACK_PAIRS; k0++) begin
      for (int k1 = 0; k1 <= ACK_PAIRS; k1++) begin
        for (int free = 0; free < 4; free++) begin
          int src0;
          int src1;
          int fillers;
          int rounds;
          bit one_src;
          one_src = k1 == ACK_PAIRS;
          fillers = COAL_SLOTS - free - (k0 > 0) - (!one_src && k1 > 0) - timer;
          if (fillers < 0) continue;
          if (timer == 1 && (free != 1 || one_src || k0 % 6 > 1 || k1 % 6 > 1)) continue;
          rounds = ((k0 == 0 || k1 == 0) && free <= 1) ? COAL_SLOTS : 2;
          if (timer == 1) rounds = 5;
          for (int round = 0; round < rounds; round++) begin
            longint t_first;
            int kind[NUM_STREAMS];
            int busy;
            coal_empty();
            base += 16;
            src0 = base;
            src1 = one_src ? base : base + 1;
            // a timer source first, expiring around the cycle of the pair
            if (timer == 1) begin
              cfg.ack_timer = 16'd40;
              coal_fill(base + 15, 1, pid);
              t_first = cycle;
            end
            coal_fill(src0, k0, pid);
            if (!one_src) coal_fill(src1, k1, pid);
            for (int f = 0; f < fillers; f++) coal_fill(base + 2 + f, $urandom_range(3, 1), pid);
            if (timer == 1) begin
              while (cycle < t_first + 64'd38 + longint'(round)) @(negedge clk);
            end

            // classify from the model
            busy = 0;
            foreach (pend[k]) if (pend[k].size() > 0) busy++;
            for (int s = 0; s < NUM_STREAMS; s++) begin
              int k;
              k = pend_size(s == 0 ? src0 : src1);
              if (one_src) kind[s] = 4;
              else if (k == ACK_PAIRS - 1) kind[s] = 3;
              else if (k > 0) kind[s] = 2;
              else kind[s] = 0;
            end
            if (!one_src) begin
              int opens;
              opens = int'(kind[0] == 0) + int'(kind[1] == 0);
              if (kind[0] == 0 && busy >= COAL_SLOTS) kind[0] = 1;
              if (kind[1] == 0 && busy + opens > COAL_SLOTS) kind[1] = 1;
            end
            probe_kind = kind;
            probe_timer_src = (timer == 1) ? base + 15 : -1;
            probe = 1'b1;
            dlvq[0].push_back(mk_dlv(src0, pid % IDS));
            pid++;
            dlvq[1].push_back(mk_dlv(src1, pid % IDS));
            pid++;
            wait_cycles(3);
            if (probe) fail("directed pair not presented in one cycle");
          end
        end
      end
    end
  end
  coal_empty();
  wait_cycles(20);

  $display("coal_combos: %0d + %0d delivered, %0d acked, %0d held", dual_taken[0], dual_taken[1],
           dual_acked, held);
  $display("coal_combos: %0d victims hit by the other stream, %0d victims on the free slot",
           cov_victim_hit, cov_victim_free);
  $display("coal_combos: %0d cycles with two victims, %0d with two records, %0d timer expiries",
           cov_two_victims, cov_two_records, cov_timer_pair);
  // a victim on stream 0 leaves no free slot for stream 1
  for (int a = 0; a < 4; a++) begin
    for (int b = 0; b < 4; b++) begin
      if (cov_kind[a][b] == 0 && !(a == 1 && b == 0))
        fail($sformatf("combination %0d/%0d not reached", a, b));
    end
  end
  if (cov_kind[4][4] == 0) fail("two deliveries of one source not reached");
  if (cov_victim_hit == 0 || cov_victim_free == 0 || cov_two_victims == 0 || cov_two_records == 0
      || cov_timer_pair == 0 || cov_dual_timer == 0)
    fail("a victim, record or timer case was not reached");
  if (dual_pos.size() != 0) fail($sformatf("%0d delivered pairs never acked", dual_pos.size()));
  if (dual_acked != dual_taken[0] + dual_taken[1])
    fail($sformatf("%0d pairs acked, %0d delivered", dual_acked, dual_taken[0] + dual_taken[1]));
  if (coal_acked != coal_dlvs)
    fail($sformatf("model: %0d pairs flushed, %0d delivered", coal_acked, coal_dlvs));
endtask

// both streams loaded with n pairs each, stream 0 from src0[], stream 1
// from src1[] in turn; returns the cycles until both are taken
task automatic drain_burst(int src0[$], int src1[$], int n, ref int pid, output int cycles);
  for (int i = 0; i < n; i++) begin
    dlvq[0].push_back(mk_dlv(src0[i%src0.size()], pid % IDS));
    pid++;
    dlvq[1].push_back(mk_dlv(src1[i%src1.size()], pid % IDS));
    pid++;
  end
  cycles = 0;
  while (dlvq[0].size() + dlvq[1].size() > 0 && cycles < 20 * n) begin
    @(negedge clk);
    cycles++;
  end
endtask

// Backlogs of both streams drained at one delivery per cycle each. With up
// to eight sources no delivery may wait; with more, or with the timer, one
// may wait only while records leave at the ports.
task automatic coal_drain();
  int pid;
  int cycles;
  int src0[$];
  int src1[$];
  reset_dut(0);
  dual_clear();
  coal_check = 1'b1;
  dual_check = 1'b1;
  wait_check = 1'b1;
  wait_strict = 1'b1;
  dlv_idle_mode = 1;
  pid = 0;
  cfg.ack_timer = 16'hffff;

  // eight sources in turn, four per stream: all eight fill in four cycles
  src0 = '{4000, 4001, 4002, 4003};
  src1 = '{4004, 4005, 4006, 4007};
  drain_burst(src0, src1, 240, pid, cycles);
  $display("coal_drain: eight sources in turn, 240 pairs per stream in %0d cycles", cycles);
  if (cycles != 240) fail($sformatf("240 pairs per stream took %0d cycles", cycles));
  coal_empty();

  // the eight sources on both streams in turn, shifted
  for (int shift = 0; shift < 8; shift++) begin
    src0.delete();
    src1.delete();
    for (int i = 0; i < 8; i++) begin
      src0.push_back(4100 + 16 * shift + i);
      src1.push_back(4100 + 16 * shift + (i + shift) % 8);
    end
    drain_burst(src0, src1, 96, pid, cycles);
    if (cycles != 96)
      fail($sformatf("shift %0d: 96 pairs per stream took %0d cycles", shift, cycles));
  end
  coal_empty();

  // random sources, two to eight
  for (int round = 0; round < 30; round++) begin
    int pool;
    pool = 2 + round % 7;
    src0.delete();
    src1.delete();
    for (int i = 0; i < 200; i++) begin
      src0.push_back(4300 + 16 * round + $urandom_range(pool - 1));
      src1.push_back(4300 + 16 * round + $urandom_range(pool - 1));
    end
    drain_burst(src0, src1, 200, pid, cycles);
    if (cycles != 200)
      fail($sformatf("%0d sources: 200 pairs per stream took %0d cycles", pool, cycles));
    if (round % 7 == 6) coal_empty();
  end
  coal_empty();

  // with the timer, and with more sources than slots
  wait_strict = 1'b0;
  for (int round = 0; round < 30; round++) begin
    int pool;
    pool = (round % 2 == 0) ? 4 + round % 5 : 9 + round % 8;
    cfg.ack_timer = (round % 2 == 0) ? 16'($urandom_range(40, 3)) : 16'hffff;
    src0.delete();
    src1.delete();
    for (int i = 0; i < 200; i++) begin
      src0.push_back(4800 + 32 * round + $urandom_range(pool - 1));
      src1.push_back(4800 + 32 * round + $urandom_range(pool - 1));
    end
    drain_burst(src0, src1, 200, pid, cycles);
    coal_empty();
  end
  wait_cycles(20);

  $display("coal_drain: %0d + %0d delivered, %0d acked, %0d held, %0d cycles with two deliveries",
           dual_taken[0], dual_taken[1], dual_acked, held, cov_dual);
  $display("coal_drain: flushes: %0d full, %0d timer, %0d slot", cov_full, cov_timer, cov_slot);
  if (dual_pos.size() != 0) fail($sformatf("%0d delivered pairs never acked", dual_pos.size()));
  if (dual_acked != dual_taken[0] + dual_taken[1])
    fail($sformatf("%0d pairs acked, %0d delivered", dual_acked, dual_taken[0] + dual_taken[1]));
  if (coal_acked != coal_dlvs)
    fail($sformatf("model: %0d pairs flushed, %0d delivered", coal_acked, coal_dlvs));
  if (cov_full == 0 || cov_timer == 0 || cov_slot == 0) fail("a flush cause was not reached");
endtask

// Sixteen sources on both streams: nearly every delivery opens on a victim
// and flushes a record, two per cycle. With two port choices and every
// egress ready no delivery may wait. With one port choice the records leave
// one per cycle, and a delivery may wait only while a record leaves.
task automatic coal_sixteen();
  int pid;
  int cycles;
  int src0[$];
  int src1[$];
  int two_port_held;
  reset_dut(0);
  dual_clear();
  coal_check = 1'b1;
  dual_check = 1'b1;
  wait_check = 1'b1;
  wait_strict = 1'b1;
  dlv_idle_mode = 1;
  port_change = 1;
  pid = 0;
  cfg.ack_timer = 16'hffff;

  // the sixteen in turn, stream 1 shifted by 0 to 15
  for (int shift = 0; shift < 16; shift++) begin
    src0.delete();
    src1.delete();
    for (int i = 0; i < 16; i++) begin
      src0.push_back(5000 + 32 * shift + i);
      src1.push_back(5000 + 32 * shift + (i + shift) % 16);
    end
    drain_burst(src0, src1, 160, pid, cycles);
    if (cycles != 160)
      fail($sformatf("shift %0d: 160 pairs per stream took %0d cycles", shift, cycles));
  end
  coal_empty();

  // random sources, nine to sixteen
  for (int round = 0; round < 24; round++) begin
    int pool;
    pool = 9 + round % 8;
    src0.delete();
    src1.delete();
    for (int i = 0; i < 200; i++) begin
      src0.push_back(5600 + 32 * round + $urandom_range(pool - 1));
      src1.push_back(5600 + 32 * round + $urandom_range(pool - 1));
    end
    drain_burst(src0, src1, 200, pid, cycles);
    if (cycles != 200)
      fail($sformatf("%0d sources: 200 pairs per stream took %0d cycles", pool, cycles));
  end
  coal_empty();
  two_port_held = held;

  // one port choice
  ack_lanes = 1;
  wait_strict = 1'b0;
  for (int shift = 1; shift < 16; shift += 4) begin
    src0.delete();
    src1.delete();
    for (int i = 0; i < 16; i++) begin
      src0.push_back(6400 + 32 * shift + i);
      src1.push_back(6400 + 32 * shift + (i + shift) % 16);
    end
    drain_burst(src0, src1, 160, pid, cycles);
  end
  coal_empty();
  wait_cycles(20);

  $display("coal_sixteen: %0d + %0d delivered, %0d acked, %0d held with two ports, %0d with one",
           dual_taken[0], dual_taken[1], dual_acked, two_port_held, held - two_port_held);
  $display("coal_sixteen: flushes: %0d full, %0d timer, %0d slot", cov_full, cov_timer, cov_slot);
  if (dual_pos.size() != 0) fail($sformatf("%0d delivered pairs never acked", dual_pos.size()));
  if (dual_acked != dual_taken[0] + dual_taken[1])
    fail($sformatf("%0d pairs acked, %0d delivered", dual_acked, dual_taken[0] + dual_taken[1]));
  if (coal_acked != coal_dlvs)
    fail($sformatf("model: %0d pairs flushed, %0d delivered", coal_acked, coal_dlvs));
  if (cov_slot < 4000) fail($sformatf("only %0d slot flushes", cov_slot));
  if (held == two_port_held) fail("no delivery waited with one port choice");
endtask
