-- Flow table and tracker free pipeline, cycle by cycle, as built in
-- brg_ord_tbl and brg_e2e. One rule is one clock cycle; its parameters are
-- the inputs of that cycle. Two flows alias to one flow table entry, so every
-- access meets on the same entry. RAMs return the data of the cycle before
-- a write to the same address (read-old). Only the stalls and forwarding
-- paths of the RTL are modelled. The frozen and kept flags are the XOR of
-- three banks, one per writer, each with a read copy per reader; liveness of
-- an ID is its record generation against the freed-generation table, whose
-- one word holds both IDs.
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
  PORTS : 2;
  -- flag writers in their order within a cycle, and the lookup reader
  WR_RES : 0;
  WR_FRZ : 1;
  WR_TMO : 2;
  RD_LK : 3;

type
  id_t : 0..IDS-1;
  gen_t : 0..GENS-1;
  cnt_t : 0..CNT-1;
  port_t : 0..PORTS-1;
  kind_t : enum { K_ACK, K_TMO };
  wr_t : 0..2;
  rd_t : 0..3;
  flags_t : record f : boolean; k : boolean; end;
  flagev_t : record v : boolean; sf : boolean; sk : boolean; cf : boolean; ck : boolean; end;
  fgword_t : array [0..IDS-1] of gen_t;  -- both IDs share one word of the freed-generation table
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
  -- frozen and kept flags: one bank per writer, the flags are their XOR
  bank : array [wr_t] of flags_t;
  bank_rd : array [wr_t] of array [rd_t] of flags_t;  -- read data of every copy
  w1 : array [wr_t] of flagev_t;         -- writer stage 1
  pw : array [wr_t] of record v : boolean; val : flags_t; end;  -- last write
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
  fg : fgword_t;                         -- freed-generation table, zero after the sweep
  rgen : array [id_t] of gen_t;          -- record table (free pipeline reader)
  sgen : array [id_t] of gen_t;          -- scan table
  fresh : 0..IDS;
  fifo : array [0..IDS-1] of record id : id_t; gen : gen_t; end;
  fcnt : 0..IDS;
  -- allocations of the last two cycles; the record and scan tables are
  -- written from the first, a cycle after the allocation
  aprev : record v : boolean; id : id_t; gen : gen_t; end;
  aprev2 : record v : boolean; id : id_t; gen : gen_t; end;
  rd_gen : gen_t;                        -- record table read data
  f1 : op_t;
  rd_fg : fgword_t;                      -- freed-generation read data (free pipeline copy)
  f1_hold_fg : fgword_t;                 -- freed-generation word latched during a stall
  fw : record v : boolean; word : fgword_t; end;  -- last freed-generation write
  f1_hold : boolean;                     -- f1 data latched during a stall
  f1_gen : gen_t;
  sp : id_t;
  s1 : record v : boolean; id : id_t; end;
  sd_fg : fgword_t;                      -- freed-generation read data (scanner copy)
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

function flags_xor(a : flags_t; b : flags_t) : flags_t;
var r : flags_t;
begin
  r.f := a.f != b.f;
  r.k := a.k != b.k;
  return r;
end;

function flags_apply(a : flags_t; e : flagev_t) : flags_t;
var r : flags_t;
begin
  r.f := (a.f & !e.cf) | e.sf;
  r.k := (a.k & !e.ck) | e.sk;
  return r;
end;

-- Complementing one flag bit in two banks, with their read data and last
-- writes, changes no flags and no later behavior, because every reader and
-- writer uses only XORs of the banks. States that differ so are merged by
-- clearing the bit in the resume and freeze banks after every cycle.
procedure flip_bank(b : wr_t; kept_bit : boolean);
begin
  if kept_bit then
    bank[b].k := !bank[b].k;
    for r : rd_t do
      if !isundefined(bank_rd[b][r].k) then bank_rd[b][r].k := !bank_rd[b][r].k; endif;
    end;
    if pw[b].v then pw[b].val.k := !pw[b].val.k; endif;
  else
    bank[b].f := !bank[b].f;
    for r : rd_t do
      if !isundefined(bank_rd[b][r].f) then bank_rd[b][r].f := !bank_rd[b][r].f; endif;
    end;
    if pw[b].v then pw[b].val.f := !pw[b].val.f; endif;
  endif;
end;

procedure normalize_banks();
begin
  if bank[WR_RES].f then flip_bank(WR_RES, false); flip_bank(WR_TMO, false); endif;
  if bank[WR_FRZ].f then flip_bank(WR_FRZ, false); flip_bank(WR_TMO, false); endif;
  if bank[WR_RES].k then flip_bank(WR_RES, true); flip_bank(WR_TMO, true); endif;
  if bank[WR_FRZ].k then flip_bank(WR_FRZ, true); flip_bank(WR_TMO, true); endif;
end;

-- an ID is live once handed out while its record holds the generation it
-- was last freed with
function rtl_live(i : id_t) : boolean;
begin
  if i >= fresh then return false; endif;
  if aprev.v then
    if aprev.id = i then return aprev.gen = fg[i]; endif;
  endif;
  return rgen[i] = fg[i];
end;

-- scanner stage 1: the generation in the scan table against the freed
-- generation, with the free of the cycle of the read applied
function s1_live() : boolean;
var word : fgword_t;
begin
  if !s1.v then return false; endif;
  if aprev.v then
    if aprev.id = s1.id then return false; endif;
  endif;
  if aprev2.v then
    if aprev2.id = s1.id then return false; endif;
  endif;
  if s1.id >= fresh then return false; endif;
  if fw.v then word := fw.word; else word := sd_fg; endif;
  return sd_gen = word[s1.id];
end;

startstate
begin
  -- after the init sweep both counts are zero; the port is arbitrary
  dl_sent := 0; dl_port := 0; du_sent := 0; du_port := 0;
  ad_ret := 0; al_ret := 0;
  for b : wr_t do
    bank[b].f := false; bank[b].k := false;
    for r : rd_t do undefine bank_rd[b][r]; end;
    w1[b].v := false; undefine w1[b].sf; undefine w1[b].sk; undefine w1[b].cf; undefine w1[b].ck;
    pw[b].v := false; undefine pw[b].val;
  end;
  u1.v := false; undefine u1.send; undefine u1.port;
  undefine du_rd_sent; undefine du_rd_port;
  uw.v := false; undefine uw.val; undefine uw.port;
  d1 := false; undefine ad_rd;
  dw.v := false; undefine dw.val; undefine dw.port;
  l1 := false; undefine dl_rd_sent; undefine dl_rd_port; undefine al_rd;
  l2.v := false; undefine l2.diff; undefine l2.port; undefine l2.frozen; undefine l2.kept;
  hupd.v := false; undefine hupd.send; undefine hupd.port;
  for i : id_t do
    fg[i] := 0;
    undefine rgen[i];
    undefine sgen[i];
    g_live[i] := false;
    g_gen[i] := 0;
  end;
  fresh := 0;
  undefine fifo;
  fcnt := 0;
  aprev.v := false; undefine aprev.id; undefine aprev.gen;
  aprev2.v := false; undefine aprev2.id; undefine aprev2.gen;
  undefine rd_gen;
  f1.v := false; undefine f1.kind; undefine f1.id; undefine f1.gen;
  undefine rd_fg;
  undefine f1_hold_fg;
  fw.v := false; undefine fw.word;
  f1_hold := false; undefine f1_gen;
  sp := 0;
  s1.v := false; undefine s1.id;
  undefine sd_fg;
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
  & (!expired | s1_live()) & (ackin_sel = 0 | !ackin.v)
  & (MODE_TABLE ->
       (ackin_sel = 0 & !expired & !evrdy & !tk
        & (dsel = 0 | g_out + (hupd.v & hupd.send ? 1 : 0) > (dec.v ? 1 : 0))))
  & (!MODE_TABLE -> (!lk & choice = 0 & !pindown & res = 0 & dsel = 0))
  -- a resume of an entry that is neither frozen nor kept, with no freeze in
  -- this cycle, changes nothing
  & (res = 0 | g_frozen | g_kept | (hupd.v & !hupd.send) | (dec.v & dec.timeout))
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
  ev : array [wr_t] of flagev_t;
  wbit : flags_t; wcur : flags_t; wothers : flags_t;
  wnew : array [wr_t] of flags_t;
  lk_flags : flags_t;
  fg_word : fgword_t;
  fg_new : fgword_t;
  -- RAM contents before the writes of this cycle, for the reads of this cycle
  fg_before : fgword_t;
  rgen_before : array [id_t] of gen_t;
  sgen_before : array [id_t] of gen_t;
  eff_gen : gen_t; match : boolean; can_push : boolean;
  complete : boolean; f1_free : boolean; f1_accept : boolean; sel : op_t;
  push_evt : boolean; flush_ack : boolean; free_now : boolean;
  scan_gen : gen_t; cand : boolean;
  fifo_pop : boolean;
  ack : boolean; aid : id_t; agen : gen_t;
  cqn_before : 0..CQ;
begin
  cqn_before := cqn;
  fg_before := fg;
  rgen_before := rgen;
  sgen_before := sgen;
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

  -- flag events of this cycle, one per writer
  frz_set := (upd_v & !upd_send) | (dec_v & dec_to);
  frz_clr := res > 0;
  kept_set := dec_v & dec_to;
  kept_clr := res = 2;
  for w : wr_t do
    ev[w].v := false; ev[w].sf := false; ev[w].sk := false; ev[w].cf := false; ev[w].ck := false;
  end;
  if res > 0 then ev[WR_RES].v := true; ev[WR_RES].cf := true; ev[WR_RES].ck := res = 2; endif;
  if upd_v & !upd_send then ev[WR_FRZ].v := true; ev[WR_FRZ].sf := true; endif;
  if dec_v & dec_to then ev[WR_TMO].v := true; ev[WR_TMO].sf := true; ev[WR_TMO].sk := true; endif;

  -- flag writers, stage 1: each bank with its last write, and the lanes
  -- written by earlier writers of this cycle
  for w : wr_t do
    undefine wnew[w];
    if w1[w].v then
      wcur.f := false; wcur.k := false;
      wothers.f := false; wothers.k := false;
      for b : wr_t do
        if pw[b].v then wbit := pw[b].val; else wbit := bank_rd[b][w]; endif;
        if b < w then
          if w1[b].v then wbit := wnew[b]; endif;
        endif;
        wcur := flags_xor(wcur, wbit);
        if b != w then wothers := flags_xor(wothers, wbit); endif;
      end;
      wnew[w] := flags_xor(flags_apply(wcur, w1[w]), wothers);
    endif;
  end;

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
    -- live: handed out, and the record holds the freed generation; the
    -- record of an ID not yet handed out is garbage and never read
    if f1_hold then fg_word := f1_hold_fg; elsif fw.v then fg_word := fw.word; else fg_word := rd_fg; endif;
    match := f1.id < fresh;
    if match then
      if f1_hold then
        eff_gen := f1_gen;
      elsif aprev.v & aprev.id = f1.id then
        eff_gen := aprev.gen;
      elsif aprev2.v & aprev2.id = f1.id then
        eff_gen := aprev2.gen;
      else
        eff_gen := rd_gen;
      endif;
      match := eff_gen = fg_word[f1.id] & eff_gen = f1.gen;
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
    if s1_live() & expired then
      cand := true;
    endif;
    if cand then scan_gen := sd_gen; endif;
  endif;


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
    -- flags: the banks with their last writes, the writes of this cycle in
    -- writer order, then the events presented this cycle
    lk_flags.f := false; lk_flags.k := false;
    for b : wr_t do
      if pw[b].v then wbit := pw[b].val; else wbit := bank_rd[b][RD_LK]; endif;
      lk_flags := flags_xor(lk_flags, wbit);
    end;
    for w : wr_t do
      if w1[w].v then lk_flags := flags_apply(lk_flags, w1[w]); endif;
    end;
    if frz_set then l2.frozen := true; elsif frz_clr then l2.frozen := false; else l2.frozen := lk_flags.f; endif;
    if kept_set then l2.kept := true; elsif kept_clr then l2.kept := false; else l2.kept := lk_flags.k; endif;
    l2.v := true;
  else
    l2.v := false;
    undefine l2.diff; undefine l2.port; undefine l2.frozen; undefine l2.kept;
  endif;

  -- RAM reads issued this cycle see the old contents
  -- read data that no stage uses next cycle is dropped from the state
  if lk then
    dl_rd_sent := dl_sent; dl_rd_port := dl_port; al_rd := al_ret;
  else
    undefine dl_rd_sent; undefine dl_rd_port; undefine al_rd;
  endif;
  for b : wr_t do
    for r : rd_t do
      if r = RD_LK then
        if lk then bank_rd[b][r] := bank[b]; else undefine bank_rd[b][r]; endif;
      else
        if ev[r].v then bank_rd[b][r] := bank[b]; else undefine bank_rd[b][r]; endif;
      endif;
    end;
  end;
  l1 := lk;
  if upd_v & upd_send then
    du_rd_sent := du_sent; du_rd_port := du_port;
  else
    undefine du_rd_sent; undefine du_rd_port;
  endif;
  if dec_v then
    ad_rd := ad_ret;
  else
    undefine ad_rd;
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
  for w : wr_t do
    if w1[w].v then
      bank[w] := wnew[w];
      pw[w].v := true; pw[w].val := wnew[w];
    else
      pw[w].v := false; undefine pw[w].val;
    endif;
    w1[w] := ev[w];
    if !ev[w].v then undefine w1[w].sf; undefine w1[w].sk; undefine w1[w].cf; undefine w1[w].ck; endif;
  end;

  -- dispatch registers its update
  hupd.v := send_now | freeze_now;
  if send_now then hupd.send := true; hupd.port := send_port;
  elsif freeze_now then hupd.send := false; undefine hupd.port;
  else undefine hupd.send; undefine hupd.port; endif;

  -- tracker: the record and scan writes of the last allocation, then the
  -- allocation of this cycle
  if aprev.v then
    rgen[aprev.id] := aprev.gen;
    sgen[aprev.id] := aprev.gen;
  endif;
  aprev2 := aprev;
  fifo_pop := false;
  if take & !MODE_TABLE then
    assert !g_live[id_next] "ID handed out while live";
    g_live[id_next] := true;
    g_gen[id_next] := gen_next;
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
      fg_new := fg_word;
      fg_new[f1.id] := (f1.gen + 1) % GENS;
      fg := fg_new;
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
    f1_hold_fg := fg_word;
  else
    f1_hold := false;
    undefine f1_gen;
    undefine f1_hold_fg;
    if sel.v then
      f1 := sel;
      rd_fg := fg_before;
      if isundefined(rgen_before[sel.id]) then undefine rd_gen; else rd_gen := rgen_before[sel.id]; endif;
    else
      f1.v := false;
      undefine f1.kind; undefine f1.id; undefine f1.gen;
    endif;
  endif;
  if !f1.v then undefine rd_gen; undefine rd_fg; endif;
  if free_now then
    fw.v := true; fw.word := fg_new;
  else
    fw.v := false; undefine fw.word;
  endif;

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
    sd_fg := fg_before;
    if isundefined(sgen_before[sp]) then undefine sd_gen; else sd_gen := sgen_before[sp]; endif;
    sp := (sp + 1) % IDS;
  else
    s1.v := false;
    undefine s1.id;
    undefine sd_fg;
    undefine sd_gen;
  endif;

  if g_out = 0 & !g_kept then undefine g_pin; endif;
  -- read data of a bank written at this edge is never used, the last write
  -- is forwarded instead; with no flag reader in stage 1 next cycle the
  -- last writes are not used either
  for b : wr_t do
    if pw[b].v then
      for r : rd_t do undefine bank_rd[b][r]; end;
    endif;
  end;
  if !lk & !ev[WR_RES].v & !ev[WR_FRZ].v & !ev[WR_TMO].v then
    for b : wr_t do pw[b].v := false; undefine pw[b].val; end;
  endif;
  normalize_banks();
end;
endruleset;

invariant "free IDs and live IDs partition the pool"
  forall i : id_t do
    rtl_live(i) = g_live[i]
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
