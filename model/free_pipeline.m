-- Flow table and tracker free pipeline, cycle by cycle, as built in
-- brg_ord_tbl and brg_e2e. One rule is one clock cycle; its parameters are
-- the inputs of that cycle. Two flows alias to one flow table entry, so every
-- access meets on the same entry. RAMs return the data of the cycle before
-- a write to the same address (read-old). Only the stalls and forwarding
-- paths of the RTL are modelled.
--
-- Checked in both parts together the state space takes hours, so model.mk
-- runs the file twice. With TABLE defined the flow table runs against
-- decrements chosen freely while packets are outstanding; otherwise the
-- tracker runs against allocations chosen freely, and the flow table only
-- counts. The tracker part checks that decrements never exceed the packets
-- outstanding, which is what the table part assumes.

#ifdef TABLE
const MODE_TABLE : true;
#else
const MODE_TABLE : false;
#endif

const
  IDS : 2;
  GENS : 2;
  CNT : 4;          -- sent and returned counts wrap at CNT (2^13 in the RTL)
  ACKB : 1;         -- cookies per ACK event (seven in the RTL)
  CQ : 1;           -- timeout candidate queue (four in the RTL)
  -- false removes the forwarding of an allocation into reads that missed
  -- its write; the model also passes without it, because the live bit is
  -- read in stage 0
  FWD_ALLOC : true;
  PORTS : 2;

type
  id_t : 0..IDS-1;
  gen_t : 0..GENS-1;
  cnt_t : 0..CNT-1;
  port_t : 0..PORTS-1;
  kind_t : enum { K_ACK, K_TMO };
  ramw_t : record
    v : boolean;
    val : cnt_t;
    port : port_t;
  end;
  op_t : record
    v : boolean;
    kind : kind_t;
    id : id_t;
    gen : gen_t;
  end;

var
  -- flow table: the one entry and its RAM copies
  dl_sent : cnt_t;  dl_port : port_t;    -- dispatch table, lookup copy
  du_sent : cnt_t;  du_port : port_t;    -- dispatch table, update copy
  ad_ret : cnt_t;                        -- returned count, decrement copy
  al_ret : cnt_t;                        -- returned count, lookup copy
  frozen : boolean;
  kept : boolean;
  -- update and decrement read-modify-write stages
  u1 : record v : boolean; send : boolean; port : port_t; end;
  du_rd_sent : cnt_t; du_rd_port : port_t;
  uw : ramw_t;
  d1 : boolean;
  ad_rd : cnt_t;
  dw : ramw_t;
  -- lookup stages
  l1 : boolean;
  dl_rd_sent : cnt_t; dl_rd_port : port_t; al_rd : cnt_t;
  l2 : record
    v : boolean;
    diff : cnt_t;
    port : port_t;
    frozen : boolean;
    kept : boolean;
  end;
  -- dispatch (brg_host_tx): update presented from a flop
  hupd : record v : boolean; send : boolean; port : port_t; end;

  -- tracker
  valid : array [id_t] of boolean;
  rgen : array [id_t] of gen_t;          -- record table (free pipeline reader)
  sgen : array [id_t] of gen_t;          -- scan table
  fresh : 0..IDS;
  fifo : array [0..IDS-1] of record id : id_t; gen : gen_t; end;
  fcnt : 0..IDS;
  aprev : record v : boolean; id : id_t; gen : gen_t; end;
  rd_gen : gen_t;                        -- record table read data
  f1 : op_t;
  f1_live : boolean;                     -- live bit read in stage 0
  f1_hold : boolean;                     -- f1 data latched during a stall
  f1_gen : gen_t;
  sp : id_t;
  s1 : record v : boolean; id : id_t; live : boolean; end;
  sd_gen : gen_t;                        -- scan table read data
  cq : array [0..CQ-1] of op_t;         -- timeout candidates, head first
  cqn : 0..CQ;
  ackin : op_t;
  ackbuf : 0..ACKB;
  evt_full : boolean;                    -- one-entry event queue
  dec : record v : boolean; timeout : boolean; end;

  -- ghost state: the rules applied atomically in the order presented
  g_live : array [id_t] of boolean;
  g_gen : array [id_t] of gen_t;
  g_out : 0..IDS;
  g_frozen : boolean;
  g_kept : boolean;
  g_pin : port_t;

function cnt_add(a : cnt_t; b : 0..CNT) : cnt_t;
begin
  return (a + b) % CNT;
end;

function cnt_sub(a : cnt_t; b : cnt_t) : cnt_t;
begin
  return (a + CNT - b) % CNT;
end;

startstate
begin
  -- after the init sweep both counts are zero; the port is arbitrary
  dl_sent := 0; dl_port := 0; du_sent := 0; du_port := 0;
  ad_ret := 0; al_ret := 0;
  frozen := false; kept := false;
  u1.v := false; undefine u1.send; undefine u1.port;
  undefine du_rd_sent; undefine du_rd_port;
  uw.v := false; undefine uw.val; undefine uw.port;
  d1 := false; undefine ad_rd;
  dw.v := false; undefine dw.val; undefine dw.port;
  l1 := false; undefine dl_rd_sent; undefine dl_rd_port; undefine al_rd;
  l2.v := false; undefine l2.diff; undefine l2.port; undefine l2.frozen; undefine l2.kept;
  hupd.v := false; undefine hupd.send; undefine hupd.port;
  for i : id_t do
    valid[i] := false;
    undefine rgen[i];
    undefine sgen[i];
    g_live[i] := false;
    g_gen[i] := 0;
  end;
  fresh := 0;
  undefine fifo;
  fcnt := 0;
  aprev.v := false; undefine aprev.id; undefine aprev.gen;
  undefine rd_gen;
  f1.v := false; undefine f1.kind; undefine f1.id; undefine f1.gen;
  undefine f1_live;
  f1_hold := false; undefine f1_gen;
  sp := 0;
  s1.v := false; undefine s1.id; undefine s1.live;
  undefine sd_gen;
  undefine cq;
  cqn := 0;
  ackin.v := false; undefine ackin.kind; undefine ackin.id; undefine ackin.gen;
  ackbuf := 0;
  evt_full := false;
  dec.v := false; undefine dec.timeout;
  g_out := 0; g_frozen := false; g_kept := false; undefine g_pin;
end;

-- inputs of one cycle:
--   lk: dispatch issues a lookup of the entry
--   choice: port chosen by port choice when the entry is free to move
--   pindown: the pinned port is down at the dispatch decision
--   take: dispatch takes the presented ID (only with a decision to send)
--   res: 0 none, 1 resume, 2 resume with re-pin
--   ackin_sel: 0 none, else an ack pair (ID, generation) arrives for intake
--   expired: the ID scanned this cycle is older than the timeout
--   evrdy: the event output takes its queued event
--   tk: (tracker part) dispatch takes the presented ID
--   dsel: (table part) 0 none, 1 ack decrement, 2 timeout decrement
ruleset lk : boolean; choice : port_t; pindown : boolean; res : 0..2;
        ackin_sel : 0..IDS*GENS; expired : boolean; evrdy : boolean;
        tk : boolean; dsel : 0..2 do
rule "cycle"
  -- inputs that cannot matter this cycle are held at one value
  (choice = 0 | l2.v) & (!pindown | l2.v) & (!evrdy | evt_full)
  & (!expired | (s1.v & s1.live)) & (ackin_sel = 0 | !ackin.v)
  & (MODE_TABLE ->
       (ackin_sel = 0 & !expired & !evrdy & !tk
        & (dsel = 0 | g_out + (hupd.v & hupd.send ? 1 : 0) > (dec.v ? 1 : 0))))
  & (!MODE_TABLE -> (!lk & choice = 0 & !pindown & res = 0 & dsel = 0))
  -- a resume of an entry that is neither frozen nor kept, with no freeze in
  -- this cycle, changes nothing
  & (res = 0 | frozen | kept | (hupd.v & !hupd.send) | (dec.v & dec.timeout))
==>
var
  -- combinational values of this cycle
  id_ok : boolean; id_next : id_t; gen_next : gen_t;
  take : boolean;
  out_diff : cnt_t; out_port : port_t; out_frozen : boolean; out_kept : boolean; busy : boolean;
  send_now : boolean; freeze_now : boolean; send_port : port_t;
  upd_v : boolean; upd_send : boolean; upd_port : port_t;
  dec_v : boolean; dec_to : boolean;
  base_sent : cnt_t; base_port : port_t; base_ret : cnt_t;
  n_sent : cnt_t; n_port : port_t; n_ret : cnt_t;
  frz_set : boolean; frz_clr : boolean; kept_set : boolean; kept_clr : boolean;
  frozen_nxt : boolean; kept_nxt : boolean;
  eff_gen : gen_t; match : boolean; can_push : boolean;
  complete : boolean; f1_free : boolean; f1_accept : boolean; sel : op_t;
  push_evt : boolean; flush_ack : boolean; free_now : boolean;
  scan_gen : gen_t; cand : boolean;
  fifo_pop : boolean;
  ack : boolean; aid : id_t; agen : gen_t;
  f1_id_prev : id_t;
  valid_before : array [id_t] of boolean;
  cqn_before : 0..CQ;
begin
  valid_before := valid;
  cqn_before := cqn;
  ack := ackin_sel > 0;
  if ack then
    aid := (ackin_sel - 1) / GENS;
    agen := (ackin_sel - 1) % GENS;
  endif;
  match := false;
  ---------------- flow table outputs and inputs of this cycle
  upd_v := hupd.v;
  upd_send := false;
  if upd_v then
    upd_send := hupd.send;
    if upd_send then upd_port := hupd.port; endif;
  endif;
  dec_v := dec.v;
  dec_to := false;
  if dec_v then dec_to := dec.timeout; endif;

  -- ghost: events presented this cycle, in the order update, decrement, resume
  if upd_v then
    if upd_send then
      if g_out > 0 | g_kept then
        assert upd_port = g_pin "pinned entry moved to another port";
      endif;
      assert g_out < IDS "more packets outstanding than IDs";
      g_out := g_out + 1;
      g_pin := upd_port;
    else
      g_frozen := true;
    endif;
  endif;
  if dec_v then
    assert g_out > 0 "flow count decremented below zero";
    g_out := g_out - 1;
    if dec_to then g_frozen := true; g_kept := true; endif;
  endif;
  if res > 0 & !(dec_v & dec_to) & !(upd_v & !upd_send) then
    g_frozen := false;
  endif;
  if res = 2 & !(dec_v & dec_to) then
    g_kept := false;
  endif;
  if g_out = 0 & !g_kept then undefine g_pin; endif;

  -- status flops
  frz_set := (upd_v & !upd_send) | (dec_v & dec_to);
  frz_clr := res > 0;
  kept_set := dec_v & dec_to;
  kept_clr := res = 2;
  if frz_set then frozen_nxt := true; elsif frz_clr then frozen_nxt := false; else frozen_nxt := frozen; endif;
  if kept_set then kept_nxt := true; elsif kept_clr then kept_nxt := false; else kept_nxt := kept; endif;

  -- lookup result (stage 2): apply what is presented this cycle
  if l2.v then
    out_diff := l2.diff;
    out_port := l2.port;
    if upd_v & upd_send then out_diff := cnt_add(out_diff, 1); out_port := upd_port; endif;
    if dec_v then out_diff := cnt_sub(out_diff, 1); endif;
    if frz_set then out_frozen := true; elsif frz_clr then out_frozen := false; else out_frozen := l2.frozen; endif;
    if kept_set then out_kept := true; elsif kept_clr then out_kept := false; else out_kept := l2.kept; endif;
    busy := out_diff != 0 | out_kept;
    assert out_diff = g_out "lookup count differs from the outstanding packets";
    assert out_frozen = g_frozen "lookup frozen bit wrong";
    assert out_kept = g_kept "lookup kept pin wrong";
    if busy then
      assert out_port = g_pin "lookup port differs from the pin";
    endif;
  endif;

  ---------------- tracker allocation
  if fresh < IDS then
    id_ok := true; id_next := fresh; gen_next := 0;
  elsif fcnt > 0 then
    id_ok := true; id_next := fifo[0].id; gen_next := fifo[0].gen;
  else
    id_ok := false;
  endif;

  -- dispatch decision on the lookup result
  send_now := false; freeze_now := false; take := false;
  if MODE_TABLE then id_ok := g_out < IDS; endif;
  if !MODE_TABLE & tk & id_ok then
    send_now := true;
    take := true;
    send_port := 0;
  endif;
  if l2.v then
    if out_frozen then
      -- FROZEN_DROP
    elsif busy & pindown then
      freeze_now := true;
    elsif id_ok then
      send_now := true;
      take := true;
      if busy then send_port := out_port; else send_port := choice; endif;
    endif;
  endif;

  ---------------- free pipeline stage 1
  f1_free := !f1.v;
  complete := false;
  push_evt := false;
  flush_ack := false;
  free_now := false;
  if f1.v then
    -- the generation of a free ID is garbage and never read
    match := f1_live;
    if FWD_ALLOC & !f1_hold & aprev.v then
      if aprev.id = f1.id then match := true; endif;
    endif;
    if match then
      if f1_hold then
        eff_gen := f1_gen;
      elsif FWD_ALLOC & aprev.v & aprev.id = f1.id then
        eff_gen := aprev.gen;
      else
        eff_gen := rd_gen;
      endif;
      match := eff_gen = f1.gen;
    endif;
    can_push := !evt_full | evrdy;
    if !match then
      complete := true;
    elsif f1.kind = K_ACK then
      -- a full cookie buffer is flushed before the next cookie goes in
      if ackbuf = ACKB then
        complete := can_push;
        flush_ack := can_push;
      else
        complete := true;
      endif;
    else
      -- buffered cookies go out ahead of the timeout event
      if ackbuf > 0 then
        complete := false;
        flush_ack := can_push;
      else
        complete := can_push;
        push_evt := can_push;
      endif;
    endif;
    free_now := match & complete;
    f1_free := complete;
  endif;
  -- idle flush of a partial cookie buffer
  if !flush_ack & !push_evt & ackbuf > 0 & !(f1.v & f1.kind = K_ACK & match)
     & (!evt_full | evrdy) then
    flush_ack := true;
  endif;

  if free_now then
    assert g_live[f1.id] "ID freed while not live";
    assert g_gen[f1.id] = f1.gen "ID freed with a generation that is not current";
  endif;

  ---------------- stage 0 selection: timeout candidate first
  f1_accept := f1_free;
  sel.v := false;
  if f1_accept & cqn > 0 then
    sel := cq[0];
  elsif f1_accept & ackin.v then
    sel := ackin;
  endif;

  ---------------- scanner stage 1
  cand := false;
  if s1.v then
    if s1.live & expired then
      cand := true;
      if FWD_ALLOC & aprev.v then
        if aprev.id = s1.id then cand := false; endif;
      endif;
    endif;
    if cand then scan_gen := sd_gen; endif;
  endif;

  if f1.v then f1_id_prev := f1.id; else f1_id_prev := 0; endif;

  ---------------- state updates at the clock edge
  -- flow table RMW stages: write and forward
  if u1.v & u1.send then
    if uw.v then base_sent := uw.val; base_port := uw.port;
    else base_sent := du_rd_sent; base_port := du_rd_port; endif;
    n_sent := cnt_add(base_sent, 1);
    n_port := u1.port;
  endif;
  if d1 then
    if dw.v then base_ret := dw.val; else base_ret := ad_rd; endif;
    n_ret := cnt_add(base_ret, 1);
  endif;

  -- lookup stage 1 to stage 2
  if l1 then
    if uw.v then base_sent := uw.val; base_port := uw.port;
    else base_sent := dl_rd_sent; base_port := dl_rd_port; endif;
    if dw.v then base_ret := dw.val; else base_ret := al_rd; endif;
    l2.diff := cnt_sub(base_sent, base_ret);
    l2.port := base_port;
    if u1.v & u1.send then l2.diff := cnt_add(l2.diff, 1); l2.port := u1.port; endif;
    if upd_v & upd_send then l2.diff := cnt_add(l2.diff, 1); l2.port := upd_port; endif;
    if d1 then l2.diff := cnt_sub(l2.diff, 1); endif;
    if dec_v then l2.diff := cnt_sub(l2.diff, 1); endif;
    l2.frozen := frozen_nxt;
    l2.kept := kept_nxt;
    l2.v := true;
  else
    l2.v := false;
    undefine l2.diff; undefine l2.port; undefine l2.frozen; undefine l2.kept;
  endif;

  -- RAM reads issued this cycle see the old contents
  if lk then
    dl_rd_sent := dl_sent; dl_rd_port := dl_port; al_rd := al_ret;
  endif;
  l1 := lk;
  if upd_v & upd_send then
    du_rd_sent := du_sent; du_rd_port := du_port;
  endif;
  if dec_v then
    ad_rd := ad_ret;
  endif;

  -- RAM writes and the forwarding registers
  if u1.v & u1.send then
    dl_sent := n_sent; dl_port := n_port; du_sent := n_sent; du_port := n_port;
    uw.v := true; uw.val := n_sent; uw.port := n_port;
  else
    uw.v := false; undefine uw.val; undefine uw.port;
  endif;
  if d1 then
    ad_ret := n_ret; al_ret := n_ret;
    dw.v := true; dw.val := n_ret;
  else
    dw.v := false; undefine dw.val;
  endif;
  u1.v := upd_v;
  undefine u1.send; undefine u1.port;
  if upd_v then
    u1.send := upd_send;
    if upd_send then u1.port := upd_port; endif;
  endif;
  d1 := dec_v;
  frozen := frozen_nxt;
  kept := kept_nxt;

  -- dispatch registers its update
  hupd.v := send_now | freeze_now;
  if send_now then hupd.send := true; hupd.port := send_port;
  elsif freeze_now then hupd.send := false; undefine hupd.port;
  else undefine hupd.send; undefine hupd.port; endif;

  -- tracker: allocation
  fifo_pop := false;
  if take & !MODE_TABLE then
    assert !g_live[id_next] "ID handed out while live";
    g_live[id_next] := true;
    g_gen[id_next] := gen_next;
    valid[id_next] := true;
    rgen[id_next] := gen_next;
    sgen[id_next] := gen_next;
    if fresh < IDS then fresh := fresh + 1; else fifo_pop := true; endif;
    aprev.v := true; aprev.id := id_next; aprev.gen := gen_next;
  else
    aprev.v := false; undefine aprev.id; undefine aprev.gen;
  endif;

  -- event queue
  if evt_full & evrdy then evt_full := false; endif;
  if push_evt | flush_ack then
    assert !evt_full "event queue overrun";
    evt_full := true;
  endif;
  if flush_ack then ackbuf := 0; endif;

  -- free
  dec.v := false; undefine dec.timeout;
  if dsel > 0 then
    dec.v := true;
    dec.timeout := dsel = 2;
  endif;
  if f1.v & complete then
    if free_now then
      valid[f1.id] := false;
      g_live[f1.id] := false;
      g_gen[f1.id] := (f1.gen + 1) % GENS;
      if fifo_pop then
        for k : 0..IDS-2 do fifo[k] := fifo[k+1]; end;
        undefine fifo[IDS-1];
        fcnt := fcnt - 1;
        fifo_pop := false;
      endif;
      fifo[fcnt].id := f1.id;
      fifo[fcnt].gen := (f1.gen + 1) % GENS;
      fcnt := fcnt + 1;
      dec.v := true;
      dec.timeout := f1.kind = K_TMO;
      if f1.kind = K_ACK then ackbuf := ackbuf + 1; endif;
    endif;
  endif;
  if fifo_pop then
    for k : 0..IDS-2 do fifo[k] := fifo[k+1]; end;
    undefine fifo[IDS-1];
    fcnt := fcnt - 1;
  endif;

  -- f1 register
  if f1.v & !complete then
    -- only a matching op stalls
    f1_hold := true;
    f1_gen := eff_gen;
    f1_live := true;
  else
    f1_hold := false;
    undefine f1_gen;
    if sel.v then
      f1 := sel;
      -- live bit read with the free of this cycle applied
      f1_live := valid_before[sel.id] & !(free_now & f1_id_prev = sel.id);
      if isundefined(rgen[sel.id]) then undefine rd_gen; else rd_gen := rgen[sel.id]; endif;
    else
      f1.v := false;
      undefine f1.kind; undefine f1.id; undefine f1.gen;
      undefine f1_live;
    endif;
  endif;
  if !f1.v then undefine rd_gen; endif;

  -- ack intake: the pair waits until selected
  if ackin.v & !(sel.v & sel.kind = K_ACK) then
    -- held
  elsif ack then
    ackin.v := true; ackin.kind := K_ACK; ackin.id := aid; ackin.gen := agen;
  else
    ackin.v := false; undefine ackin.kind; undefine ackin.id; undefine ackin.gen;
  endif;

  -- timeout candidate queue: pop by selection, push from scanner stage 1
  if sel.v & sel.kind = K_TMO then
    for k : 0..CQ-1 do if k < CQ-1 then cq[k] := cq[k+1]; endif; end;
    undefine cq[CQ-1];
    cqn := cqn - 1;
  endif;
  if cand then
    assert cqn < CQ "candidate queue overflow";
    cq[cqn].v := true; cq[cqn].kind := K_TMO; cq[cqn].id := s1.id; cq[cqn].gen := scan_gen;
    cqn := cqn + 1;
  endif;

  -- scanner stage 0 steps only while the queue has room for what is in flight
  if !MODE_TABLE & cqn_before + (s1.v ? 1 : 0) < CQ then
    s1.v := true;
    s1.id := sp;
    s1.live := valid_before[sp];
    if isundefined(sgen[sp]) then undefine sd_gen; else sd_gen := sgen[sp]; endif;
    sp := (sp + 1) % IDS;
  else
    s1.v := false;
    undefine s1.id;
    undefine s1.live;
    undefine sd_gen;
  endif;

  if g_out = 0 & !g_kept then undefine g_pin; endif;
end;
endruleset;

invariant "free IDs and live IDs partition the pool"
  forall i : id_t do
    valid[i] = g_live[i]
  end;

function live_ids() : 0..IDS;
var c : 0..IDS;
begin
  c := 0;
  for i : id_t do
    if g_live[i] then c := c + 1; endif;
  end;
  return c;
end;

-- an ID is counted in the flow table from the update after its allocation
-- until the decrement after its free
invariant "flow count follows the live IDs"
  !MODE_TABLE -> g_out + (hupd.v & hupd.send ? 1 : 0) = live_ids() + (dec.v ? 1 : 0);

invariant "pool accounting"
  live_ids() + fcnt + (IDS - fresh) = IDS;
