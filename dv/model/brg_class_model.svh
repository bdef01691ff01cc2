// class map of one instance under the rule of the class map changes: per class, the ordered
// packets that dispatch counts, the map after each CLASS_VC write and the writes whose
// refused classes are still to be reported
class brg_class_map;
  localparam int RESOLVE_WAIT = 5000;

  // ordered packets accepted since the last reset that may still be counted
  brg_pkt ordered[$];
  int timeout_ticks;

  // map after each write; unsure bits may hold either value until the write is resolved.
  // inherit marks the bits that keep the value of the entry before (no effect, or refused).
  bit [7:0] map[$];
  bit [7:0] unsure[$];
  bit [7:0] inherit[$];
  bit [7:0] written[$];
  longint from[$];
  longint done[$];

  // writes that may raise CLASS_VC_BUSY: must holds the classes surely refused, may those
  // that can be refused
  int wait_entry[$];
  bit [7:0] wait_must[$];
  bit [7:0] wait_may[$];

  bit [7:0] applied_seen;
  bit [7:0] refused_seen;
  int refusals;
  int undecided;
  string errors[$];

  function new();
    reset(0);
  endfunction

  function void reset(longint cycle);
    ordered.delete();
    timeout_ticks = 'h800;
    map.delete();
    unsure.delete();
    inherit.delete();
    written.delete();
    from.delete();
    done.delete();
    map.push_back(8'hF0);
    unsure.push_back('0);
    inherit.push_back('0);
    written.push_back(8'hF0);
    from.push_back(cycle);
    done.push_back(cycle);
    wait_entry.delete();
    wait_must.delete();
    wait_may.delete();
  endfunction

  function void track(brg_pkt p);
    if (p.cmd.ordered && !p.bad()) ordered.push_back(p);
  endfunction

  function bit [7:0] current();
    return map[map.size()-1];
  endfunction

  function bit [7:0] current_unsure();
    return unsure[unsure.size()-1];
  endfunction

  // packets freed long ago can no longer count in any window the testbench asks about
  function void prune(longint now);
    for (int i = ordered.size() - 1; i >= 0; i--)
    if (ordered[i].outcome != OUT_NONE && ordered[i].t_outcome + 200000 < now) ordered.delete(i);
  endfunction

  // ordered packets of the class counted in every cycle of [t1, t2]: selected before t1 (its
  // header left by then), no ack arrived and no outcome by t2, and too young to time out
  function int count_lo(int cls, longint t1, longint t2);
    int n;
    n = 0;
    foreach (ordered[i]) begin
      brg_pkt p;
      p = ordered[i];
      if (int'(p.cmd.cls) != cls || !p.sent || p.t_tx > t1) continue;
      if (p.t_ack_in != 0 && p.t_ack_in <= t2) continue;
      if (p.outcome != OUT_NONE && p.t_outcome <= t2) continue;
      if (t2 - p.t_accept >= longint'(timeout_ticks) * longint'(M_TICK_CYCLES) - longint'(M_TICK_CYCLES))
        continue;
      n++;
    end
    return n;
  endfunction

  // ordered packets of the class that may be counted in some cycle of [t1, t2]: accepted by
  // t2 and not reported freed before t1
  function int count_hi(int cls, longint t1, longint t2);
    int n;
    n = 0;
    foreach (ordered[i]) begin
      brg_pkt p;
      p = ordered[i];
      if (int'(p.cmd.cls) != cls || p.t_accept > t2) continue;
      if (p.outcome != OUT_NONE && p.t_outcome < t1) continue;
      n++;
    end
    return n;
  endfunction

  // a write decided in some cycle of [t_first, t_done), one class at a time
  function void write(bit [7:0] data, longint t_first, longint t_done);
    bit [7:0] cur;
    bit [7:0] cur_unsure;
    bit [7:0] next;
    bit [7:0] next_unsure;
    bit [7:0] keep;
    bit [7:0] must;
    bit [7:0] may;
    cur = current();
    cur_unsure = current_unsure();
    next = cur;
    next_unsure = cur_unsure;
    keep = '0;
    must = '0;
    may = '0;
    for (int c = 0; c < M_CLASSES; c++) begin
      if (!cur_unsure[c] && data[c] == cur[c]) begin
        keep[c] = 1;
        continue;
      end
      if (count_hi(c, t_first, t_done) == 0) begin
        next[c] = data[c];
        next_unsure[c] = 0;
        if (!cur_unsure[c]) applied_seen[c] = 1;
      end else if (count_lo(c, t_first, t_done) > 0) begin
        keep[c] = 1;
        if (cur_unsure[c]) may[c] = 1;
        else must[c] = 1;
      end else begin
        next[c] = data[c];
        next_unsure[c] = 1;
        may[c] = 1;
        undecided++;
      end
    end
    map.push_back(next);
    unsure.push_back(next_unsure);
    inherit.push_back(keep);
    written.push_back(data);
    from.push_back(t_first);
    done.push_back(t_done);
    if ((must | may) != 0) begin
      wait_entry.push_back(map.size() - 1);
      wait_must.push_back(must);
      wait_may.push_back(must | may);
    end
  endfunction

  // an undecided bit of entry k found applied or refused; later entries that kept the value
  // of the one before follow it
  function void settle(int k, int c, bit refused);
    if (refused) begin
      map[k][c] = map[k-1][c];
      unsure[k][c] = unsure[k-1][c];
      inherit[k][c] = 1;
    end else begin
      map[k][c] = written[k][c];
      unsure[k][c] = 0;
    end
    for (int j = k + 1; j < map.size() && inherit[j][c]; j++) begin
      map[j][c] = map[j-1][c];
      unsure[j][c] = unsure[j-1][c];
    end
  endfunction

  // a bit of entry k read back
  function void fix(int k, int c, bit value);
    map[k][c] = value;
    unsure[k][c] = 0;
    for (int j = k + 1; j < map.size() && inherit[j][c]; j++) begin
      map[j][c] = value;
      unsure[j][c] = 0;
    end
  endfunction

  // the undecided classes of the oldest waiting write that the refusal mask settles
  function void close_wait(int w, bit [7:0] refused);
    int k;
    k = wait_entry[w];
    for (int c = 0; c < M_CLASSES; c++) begin
      if (!wait_may[w][c] || wait_must[w][c]) continue;
      if (!unsure[k][c] && !inherit[k][c]) continue;
      settle(k, c, refused[c]);
    end
    refused_seen |= refused;
    wait_entry.delete(w);
    wait_must.delete(w);
    wait_may.delete(w);
  endfunction

  // a CLASS_VC_BUSY event: the oldest write that can have raised it; a write before it that
  // had to raise one is reported, one that only might have raised one applied its bits
  function void on_busy_event(bit [7:0] mask, longint cycle);
    refusals++;
    while (wait_entry.size() > 0) begin
      if ((mask & ~wait_may[0]) == 0 && (wait_must[0] & ~mask) == 0 && mask != 0) begin
        close_wait(0, mask);
        return;
      end
      if (wait_must[0] != 0) begin
        errors.push_back($sformatf(
                         "CLASS_VC_BUSY mask %h, the write of %h before it had to refuse %h of %h",
                         mask,
                         written[wait_entry[0]],
                         wait_must[0],
                         wait_may[0]
                         ));
        close_wait(0, wait_must[0]);
        return;
      end
      close_wait(0, '0);
    end
    errors.push_back($sformatf("CLASS_VC_BUSY mask %h raised for no write that can refuse it",
                               mask));
  endfunction

  // no event for a waiting write after RESOLVE_WAIT cycles: its undecided bits were applied
  function void on_tick(longint now, bit events_on);
    while (wait_entry.size() > 0 && done[wait_entry[0]] + longint'(RESOLVE_WAIT) < now) begin
      if (!events_on) return;
      if (wait_must[0] != 0)
        errors.push_back($sformatf(
                         "no CLASS_VC_BUSY event within %0d cycles for the write of %h, which had to refuse %h",
                         RESOLVE_WAIT,
                         written[wait_entry[0]],
                         wait_must[0]
                         ));
      close_wait(0, wait_must[0]);
    end
  endfunction

  // entries that may be in effect at a select in [t1, t2)
  function void span(longint t1, longint t2, output int lo, output int hi);
    lo = 0;
    hi = 0;
    foreach (map[k]) begin
      if (done[k] <= t1) lo = k;
      if (from[k] < t2) hi = k;
    end
    if (hi < lo) hi = lo;
  endfunction

  // 1: the VC is the class's VC in an entry that may have been in effect, 0: in none,
  // 2: only through a bit not yet decided
  function int vc_check(int cls, longint t_accept, longint t_tx, int vc);
    int lo;
    int hi;
    bit loose;
    span(t_accept, t_tx, lo, hi);
    loose = 0;
    for (int k = lo; k <= hi; k++) begin
      if (unsure[k][cls]) loose = 1;
      else if (int'(map[k][cls]) == vc) return 1;
    end
    return loose ? 2 : 0;
  endfunction

  // a read of CLASS_VC with its address handshake at t1 and data at t2 returns the map after
  // every write answered before t1, and maybe after one still in progress; a value that fits
  // one entry only settles its undecided bits
  function bit read_map(bit [7:0] value, longint t1, longint t2, output string why);
    int lo;
    int hi;
    int fits;
    int fit;
    span(t1 - 1, t2, lo, hi);
    fits = 0;
    fit  = -1;
    for (int k = lo; k <= hi; k++)
    if (((value ^ map[k]) & ~unsure[k]) == 0) begin
      fits++;
      fit = k;
    end
    if (fits == 0) begin
      why = $sformatf("CLASS_VC reads %h, the model allows", value);
      for (int k = lo; k <= hi; k++) why = {why, $sformatf(" %h (undecided %h)", map[k], unsure[k])};
      return 0;
    end
    if (fits == 1 && unsure[fit] != 0) begin
      for (int w = 0; w < wait_entry.size(); w++) begin
        if (wait_entry[w] != fit) continue;
        for (int c = 0; c < M_CLASSES; c++) begin
          if (!unsure[fit][c] || !wait_may[w][c] || wait_must[w][c]) continue;
          if (value[c] == written[fit][c]) wait_may[w][c] = 0;
          else wait_must[w][c] = 1;
        end
      end
      for (int c = 0; c < M_CLASSES; c++) if (unsure[fit][c]) fix(fit, c, value[c]);
    end
    return 1;
  endfunction
endclass
