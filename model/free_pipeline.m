-- Flow table and tracker free pipeline, cycle by cycle, as built in
-- brg_ord_tbl, brg_e2e and the dispatch of brg_host_tx. One rule is one clock
-- cycle; its parameters are the inputs of that cycle. Two flows alias to one
-- flow table entry, so every access to the table meets on the same entry;
-- the dispatch also handles choices of another entry, made while the entry is
-- idle and whose table accesses are not modelled, so that its compare of flows
-- is exercised. RAMs return the data of the cycle before a write to the same
-- address (read-old). Only the stalls and forwarding paths of the RTL are
-- modelled. The frozen and kept flags are the XOR of three banks, one per
-- writer, each with a read copy per reader. Every read-modify-write of the
-- table registers its result and writes it a cycle later, so a read misses
-- two writes. The RTL packs four entries into a word of the count tables
-- and 32 into a word of the flag banks and forwards whole words; the other
-- entries of a word are not modelled, so the word of the entry holds only
-- the entry. Liveness of an ID is its record
-- generation against the freed-generation table, whose one word holds every
-- ID.
--
-- The flow table registers its events at its ports and answers a lookup from
-- registers two cycles after the request, with the table as it stood in the
-- request cycle. The dispatch decides in that cycle and forwards its own
-- updates of the two cycles in between where the flows of the choices match.
-- The tracker offers IDs from a two-entry queue that is refilled from the
-- fresh counter or the recycled queue, and counts the fresh IDs taken a cycle
-- late. A free writes the freed-generation table and pushes the ID into the
-- recycled queue a cycle after F1, from registers.
--
-- Checked in both parts together the state space takes hours, so model.mk
-- runs the file in parts. With TABLE defined the flow table and the
-- dispatch run against decrements chosen freely while packets are
-- outstanding; otherwise the tracker runs against takes chosen freely, and
-- the flow table only counts. The tracker part checks that decrements never
-- exceed the packets outstanding, which is what the table part assumes. The
-- table part is run without timeouts, and with TIMEOUT also defined with
-- timeouts but without dispatch freezes and choices of another entry.
--
-- With CLASS defined the tracker part runs with the ordered count of one
-- traffic class and the CLASS_VC rule of the dispatch. A choice is selected
-- ordered or unordered and decided one cycle later: sent with the offered ID,
-- or not sent (dropped or put back, which act alike on the count). The count
-- rises at an ordered select and falls when an ordered choice is not sent. For
-- a sent one it falls only at the decrement that the free pipeline registers
-- when it frees the ID, with the ordered bit that the free reads from the
-- record. An ordered choice is selected only while the count is below the
-- number of IDs. A CLASS_VC write that moves the class is applied only while
-- the count of the cycle, with an ordered select of the same cycle, is zero,
-- and otherwise refused. The model keeps the class map at VC 0: an applied
-- write complements the VC of every packet already selected instead, so a
-- packet selected in the cycle of the write keeps the old VC.
--
-- Left out of the class part: the other classes (each class has a count of
-- its own and is decided on its own), the stages S1 and S2 between select and
-- decision (one stage stands for the three), the kill of younger choices by a
-- failure and the cycle by which the RTL takes back a failed choice later
-- than a drop, the ERROR event of a refusal and the write response, and
-- unordered packets beyond their ordered bit in the record. It has two IDs:
-- the offer queue full while a freed ID waits behind it is a case of the
-- tracker run and does not touch the count.

-- each part holds the inputs of the other at one value
#ifdef TABLE
const
  MODE_TABLE : true;
#ifdef TIMEOUT
  TABLE_TIMEOUT : true;
#else
  TABLE_TIMEOUT : false;
#endif
  ackin_sel : 0;
  expired : false;
  evrdy : false;
  tk : false;
  MODE_CLASS : false;
  pick : 0;
  wr : false;
  fate : 0;
#else
const
  MODE_TABLE : false;
  TABLE_TIMEOUT : false;
#ifdef CLASS
  MODE_CLASS : true;
  tk : false;
#else
  MODE_CLASS : false;
  pick : 0;
  wr : false;
  fate : 0;
#endif
  lk : 0;
  choice : 0;
  pindown : false;
  res : 0;
  dsel : 0;
#endif

-- packet IDs (4,096 in the RTL); the tracker part needs three for the offer
-- queue to be full while a freed ID waits behind it
const
#if defined(TABLE) || defined(CLASS)
  IDS : 2;
#else
  IDS : 3;
#endif
  GENS : 2;
  CNT : 3;          -- sent and returned counts wrap at CNT (2^13 in the RTL)
  ACKB : 1;         -- cookies per ACK event (seven in the RTL)
  CQ : 1;           -- timeout candidate queue (four in the RTL)
  OFFER : 2;        -- offer queue, as in the RTL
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
  vc_t : 0..1;
  wr_t : 0..2;
  rd_t : 0..3;
  flags_t : record f : boolean; k : boolean; end;
  flagev_t : record v : boolean; sf : boolean; sk : boolean; cf : boolean; ck : boolean; end;
  fgword_t : array [0..IDS-1] of gen_t;  -- every ID shares one word of the freed-generation table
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
  upd_t : record v : boolean; send : boolean; port : port_t; end;
  -- a choice of the dispatch: 0 none, 1 the entry, 2 a flow of another entry
  flow_t : 0..2;
  offer_t : record id : id_t; gen : gen_t; fresh : boolean; end;
  -- ghost: the entry in the request cycle of a lookup, and the updates of
  -- the dispatch presented since
  snap_t : record
    out : 0..IDS;
    frozen : boolean;
    busy : boolean;
    pin : port_t;
    own_send : boolean;
    own_port : port_t;
    own_frz : boolean;
  end;

var
  -- flow table: the one entry and its RAM copies
  dl_sent : cnt_t;  dl_port : port_t;    -- dispatch table, lookup copy
  du_sent : cnt_t;  du_port : port_t;    -- dispatch table, update copy
  ad_ret : cnt_t;                        -- returned count, decrement copy
  al_ret : cnt_t;                        -- returned count, lookup copy
  -- events registered at the flow table ports
  tupd : upd_t;
  tdec : record v : boolean; timeout : boolean; end;
  tres : 0..2;
  -- frozen and kept flags: one bank per writer, the flags are their XOR
  bank : array [wr_t] of flags_t;
  bank_rd : array [wr_t] of array [rd_t] of flags_t;  -- read data of every copy
  w1 : array [wr_t] of flagev_t;         -- writer stage 1
  w2 : array [wr_t] of record v : boolean; val : flags_t; end;  -- writer stage 2, the write
  pw : array [wr_t] of record v : boolean; val : flags_t; end;  -- last write
  -- update and decrement read-modify-write stages: stage 1 adds, stage 2
  -- writes, and the last write
  u1 : upd_t;
  du_rd_sent : cnt_t; du_rd_port : port_t;
  u2 : ramw_t;
  uw : ramw_t;
  d1 : boolean;
  ad_rd : cnt_t;
  d2 : ramw_t;
  dw : ramw_t;
  -- lookup stages; the result is the stage 2 registers
  l1 : boolean;
  dl_rd_sent : cnt_t; dl_rd_port : port_t; al_rd : cnt_t;
  l2 : record
    v : boolean;
    diff : cnt_t;
    port : port_t;
    frozen : boolean;
    busy : boolean;
  end;
  -- dispatch (brg_host_tx): flows of the choices in S2 and S3, the update
  -- presented from a flop, and the forwarding registers
  c2 : flow_t;
  c3 : flow_t;
  hupd : record v : boolean; a : boolean; send : boolean; port : port_t; end;
  same1 : boolean;
  same2 : boolean;
  fwd2 : record send : boolean; frz : boolean; port : port_t; end;

  -- tracker
  fg : fgword_t;                         -- freed-generation table, zero after the sweep
  rgen : array [id_t] of gen_t;          -- record table (free pipeline reader)
  sgen : array [id_t] of gen_t;          -- scan table
  fresh : 0..IDS;                        -- fresh IDs moved into the offer queue
  handed : 0..IDS;                       -- fresh IDs taken, a cycle late
  offer : array [0..OFFER-1] of offer_t;
  ocnt : 0..OFFER;
  fifo : array [0..IDS-1] of record id : id_t; gen : gen_t; end;
  fcnt : 0..IDS;
  -- allocations of the last two cycles; the record and scan tables are
  -- written from the first, a cycle after the allocation
  aprev : record v : boolean; id : id_t; gen : gen_t; fresh : boolean; ord : boolean; end;
  aprev2 : record v : boolean; id : id_t; gen : gen_t; ord : boolean; end;
  rd_gen : gen_t;                        -- record table read data
  rord : array [id_t] of boolean;        -- ordered bit of the record
  rd_ord : boolean;
  f1 : op_t;
  rd_fg : fgword_t;                      -- freed-generation read data (free pipeline copy)
  f1_hold_fg : fgword_t;                 -- freed-generation word latched during a stall
  fw : record v : boolean; word : fgword_t; end;  -- freed-generation write of the next edge
  fpw : record v : boolean; word : fgword_t; end;  -- last freed-generation write
  rpush : record v : boolean; id : id_t; gen : gen_t; end;  -- recycled push of the next edge
  f1_hold : boolean;                     -- f1 data latched during a stall
  f1_gen : gen_t;
  f1_ord : boolean;
  sp : id_t;
  s1 : record v : boolean; id : id_t; end;
  sd_fg : fgword_t;                      -- freed-generation read data (scanner copy)
  sd_gen : gen_t;                        -- scan table read data
  cq : array [0..CQ-1] of op_t;         -- timeout candidates, head first
  cqn : 0..CQ;
  ackin : op_t;
  ackbuf : 0..ACKB;
  evt_full : boolean;                    -- one-entry event queue
  dec : record v : boolean; timeout : boolean; ord : boolean; end;

  -- dispatch of the class part: the choice selected in the cycle before and
  -- the ordered count of the class
  pend : record v : boolean; ord : boolean; vc : vc_t; end;
  ccnt : 0..IDS+1;

  -- ghost state: the events applied atomically at the flow table ports
  g_live : array [id_t] of boolean;
  g_gen : array [id_t] of gen_t;
  g_handed : array [id_t] of boolean;    -- taken at least once
  g_out : 0..IDS;
  g_frozen : boolean;
  g_kept : boolean;
  g_pin : port_t;
  g_frz_own : boolean;                   -- frozen by a dispatch drop, not resumed since
  gs1 : snap_t;                          -- lookup in stage 1
  gs2 : snap_t;                          -- lookup result
  g_ord : array [id_t] of boolean;       -- a live ID carries an ordered packet
  g_vc : array [id_t] of vc_t;           -- VC of a live ordered packet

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
    if w2[b].v then w2[b].val.k := !w2[b].val.k; endif;
    if pw[b].v then pw[b].val.k := !pw[b].val.k; endif;
  else
    bank[b].f := !bank[b].f;
    for r : rd_t do
      if !isundefined(bank_rd[b][r].f) then bank_rd[b][r].f := !bank_rd[b][r].f; endif;
    end;
    if w2[b].v then w2[b].val.f := !w2[b].val.f; endif;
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

-- a fresh ID taken in the cycle before is the one at the delayed count
function handed_out(i : id_t) : boolean;
begin
  if i < handed then return true; endif;
  if aprev.v then
    if aprev.fresh & i = handed then return true; endif;
  endif;
  return false;
end;

-- the freed generation of an ID with the write of the next edge
function newest_fg(i : id_t) : gen_t;
begin
  if fw.v then return fw.word[i]; endif;
  return fg[i];
end;

-- an ID is live once handed out while its record holds the generation it
-- was last freed with
function rtl_live(i : id_t) : boolean;
begin
  if !handed_out(i) then return false; endif;
  if aprev.v then
    if aprev.id = i then return aprev.gen = newest_fg(i); endif;
  endif;
  return rgen[i] = newest_fg(i);
end;

-- scanner stage 1: the generation in the scan table against the freed
-- generation, with the frees written in the cycle of the read and the cycle
-- after it applied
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
  if s1.id >= handed then return false; endif;
  if fw.v then word := fw.word; elsif fpw.v then word := fpw.word; else word := sd_fg; endif;
  return sd_gen = word[s1.id];
end;

-- dispatch view of the lookup result: the registered result with the
-- own updates of the dispatch in the two cycles after the request
function view_busy() : boolean;
begin
  if !l2.v then return false; endif;
  return l2.busy | (same1 & hupd.v & hupd.send) | fwd2.send;
end;

startstate
begin
  -- after the init sweep both counts are zero; the port is arbitrary
  dl_sent := 0; dl_port := 0; du_sent := 0; du_port := 0;
  ad_ret := 0; al_ret := 0;
  tupd.v := false; undefine tupd.send; undefine tupd.port;
  tdec.v := false; undefine tdec.timeout;
  tres := 0;
  for b : wr_t do
    bank[b].f := false; bank[b].k := false;
    for r : rd_t do undefine bank_rd[b][r]; end;
    w1[b].v := false; undefine w1[b].sf; undefine w1[b].sk; undefine w1[b].cf; undefine w1[b].ck;
    w2[b].v := false; undefine w2[b].val;
    pw[b].v := false; undefine pw[b].val;
  end;
  u1.v := false; undefine u1.send; undefine u1.port;
  undefine du_rd_sent; undefine du_rd_port;
  u2.v := false; undefine u2.val; undefine u2.port;
  uw.v := false; undefine uw.val; undefine uw.port;
  d1 := false; undefine ad_rd;
  d2.v := false; undefine d2.val; undefine d2.port;
  dw.v := false; undefine dw.val; undefine dw.port;
  l1 := false; undefine dl_rd_sent; undefine dl_rd_port; undefine al_rd;
  l2.v := false; undefine l2.diff; undefine l2.port; undefine l2.frozen; undefine l2.busy;
  c2 := 0; c3 := 0;
  hupd.v := false; undefine hupd.a; undefine hupd.send; undefine hupd.port;
  same1 := false; same2 := false;
  fwd2.send := false; fwd2.frz := false; undefine fwd2.port;
  for i : id_t do
    fg[i] := 0;
    undefine rgen[i];
    undefine sgen[i];
    g_live[i] := false;
    g_gen[i] := 0;
    g_handed[i] := false;
    undefine rord[i];
    undefine g_ord[i];
    undefine g_vc[i];
  end;
  fresh := 0;
  handed := 0;
  undefine offer;
  ocnt := 0;
  undefine fifo;
  fcnt := 0;
  aprev.v := false; undefine aprev.id; undefine aprev.gen; undefine aprev.fresh; undefine aprev.ord;
  aprev2.v := false; undefine aprev2.id; undefine aprev2.gen; undefine aprev2.ord;
  undefine rd_gen;
  undefine rd_ord;
  f1.v := false; undefine f1.kind; undefine f1.id; undefine f1.gen;
  undefine rd_fg;
  undefine f1_hold_fg;
  fw.v := false; undefine fw.word;
  fpw.v := false; undefine fpw.word;
  rpush.v := false; undefine rpush.id; undefine rpush.gen;
  f1_hold := false; undefine f1_gen; undefine f1_ord;
  sp := 0;
  s1.v := false; undefine s1.id;
  undefine sd_fg;
  undefine sd_gen;
  undefine cq;
  cqn := 0;
  ackin.v := false; undefine ackin.kind; undefine ackin.id; undefine ackin.gen;
  ackbuf := 0;
  evt_full := false;
  dec.v := false; undefine dec.timeout; undefine dec.ord;
  pend.v := false; undefine pend.ord; undefine pend.vc;
  ccnt := 0;
  g_out := 0; g_frozen := false; g_kept := false; undefine g_pin;
  g_frz_own := false;
  undefine gs1; undefine gs2;
end;

-- inputs of one cycle:
--   lk: dispatch issues a lookup: 0 none, 1 of the entry, 2 of another entry
--   choice: port chosen by port choice when the entry is free to move
--   pindown: the pinned port is down at the dispatch decision; for a choice
--     of another entry, it is dropped with PIN_DOWN_DROP, otherwise sent
--   res: 0 none, 1 resume, 2 resume with re-pin
--   ackin_sel: 0 none, else an ack pair (ID, generation) arrives for intake
--   expired: the ID scanned this cycle is older than the timeout
--   evrdy: the event output takes its queued event
--   tk: (tracker part) dispatch takes the offered ID
--   pick: (class part) dispatch selects a packet of the class: 0 none,
--     1 unordered, 2 ordered
--   fate: (class part) the choice selected in the cycle before is 0 sent,
--     1 dropped or put back
--   wr: (class part) a CLASS_VC write moves the class to the other VC
--   dsel: (table part) 0 none, 1 ack decrement, 2 timeout decrement
#ifdef TABLE
ruleset lk : flow_t; choice : port_t; pindown : boolean; res : 0..2; dsel : 0..2 do
#elif defined(CLASS)
ruleset ackin_sel : 0..IDS*GENS; expired : boolean; evrdy : boolean; pick : 0..2; fate : 0..1;
        wr : boolean do
#else
ruleset ackin_sel : 0..IDS*GENS; expired : boolean; evrdy : boolean; tk : boolean do
#endif
rule "cycle"
  -- inputs that cannot matter this cycle are held at one value
  (choice = 0 | (l2.v & !view_busy())) & (!pindown | c3 = 2 | view_busy())
  -- choices of another entry only while the entry is idle, which keeps the
  -- table run within a few minutes
  & (lk != 2 | (g_out = 0 & !g_frozen & !g_kept))
  -- the table part in two runs, each within five minutes: timeouts without
  -- dispatch freezes and choices of another entry, or no timeouts
  & (TABLE_TIMEOUT ? (lk != 2 & !pindown) : dsel != 2)
  & (!evrdy | evt_full)
  & (!expired | s1_live()) & (ackin_sel = 0 | !ackin.v)
  -- a choice is decided in the cycle after its select, and sent only with
  -- an ID offered
  & (fate = 0 ? (!pend.v | ocnt > 0) : pend.v)
  & (pick != 2 | ccnt < IDS)
  -- decrements only while packets are outstanding
  & (dsel = 0 | g_out + (hupd.v & hupd.a & hupd.send ? 1 : 0) > 0)
  -- a resume of an entry that is neither frozen nor kept, with no freeze in
  -- this cycle, changes nothing
  & (res = 0 | g_frozen | g_kept | (hupd.v & hupd.a & !hupd.send) | dsel = 2
     | (dec.v & dec.timeout))
==>
var
  -- combinational values of this cycle
  id_ok : boolean; id_next : id_t; gen_next : gen_t; fresh_next : boolean;
  take : boolean;
  pdec_v : boolean; pdec_to : boolean;
  fwd_send : boolean; fwd_port : port_t;
  v_busy : boolean; v_port : port_t; v_frozen : boolean;
  e_busy : boolean; e_port : port_t; e_frozen : boolean;
  pin_down : boolean;
  send_now : boolean; freeze_now : boolean; send_port : port_t; own_entry : boolean;
  upd_v : boolean; upd_send : boolean; upd_port : port_t;
  dec_v : boolean; dec_to : boolean;
  base_sent : cnt_t; base_port : port_t; base_ret : cnt_t;
  n_sent : cnt_t; n_port : port_t; n_ret : cnt_t;
  frz_set : boolean; frz_clr : boolean; kept_set : boolean; kept_clr : boolean;
  l1_kept : boolean;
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
  eff_ord : boolean;
  rord_before : array [id_t] of boolean;
  take_req : boolean; cnt_busy : boolean; wr_applied : boolean; pdec_ord : boolean;
  complete : boolean; f1_free : boolean; f1_accept : boolean; sel : op_t;
  push_evt : boolean; flush_ack : boolean; free_now : boolean;
  scan_gen : gen_t; cand : boolean;
  fresh_valid : boolean; fill : boolean; source : offer_t;
  offer_next : array [0..OFFER-1] of offer_t; ocnt_next : 0..OFFER;
  ack : boolean; aid : id_t; agen : gen_t;
  cqn_before : 0..CQ;
  shift : cnt_t;
begin
  cqn_before := cqn;
  fg_before := fg;
  rgen_before := rgen;
  rord_before := rord;
  sgen_before := sgen;
  ack := ackin_sel > 0;
  if ack then
    aid := (ackin_sel - 1) / GENS;
    agen := (ackin_sel - 1) % GENS;
  endif;
  match := false;

  -- the decrement presented this cycle: chosen freely in the table part
  if MODE_TABLE then
    pdec_v := dsel > 0;
    pdec_to := dsel = 2;
  else
    pdec_v := dec.v;
    pdec_to := dec.v & dec.timeout;
  endif;
  pdec_ord := false;
  if MODE_CLASS & dec.v then pdec_ord := dec.ord; endif;

  ---------------- ghost: events presented at the flow table ports this cycle,
  -- in the order update, decrement, resume
  if hupd.v & hupd.a then
    if hupd.send then
      if g_out > 0 | g_kept then
        assert hupd.port = g_pin "pinned entry moved to another port";
      endif;
      assert !g_frz_own "ordered packet sent after its flow was frozen by a drop";
      assert g_out < IDS "more packets outstanding than IDs";
      g_out := g_out + 1;
      g_pin := hupd.port;
    else
      g_frozen := true;
      g_frz_own := true;
    endif;
  endif;
  if pdec_v then
    assert g_out > 0 "flow count decremented below zero";
    g_out := g_out - 1;
    if pdec_to then g_frozen := true; g_kept := true; endif;
  endif;
  if res > 0 & !pdec_to & !(hupd.v & hupd.a & !hupd.send) then
    g_frozen := false;
    g_frz_own := false;
  endif;
  if res = 2 & !pdec_to then
    g_kept := false;
  endif;
  if g_out = 0 & !g_kept then undefine g_pin; endif;

  -- ghost: lookups in flight collect the dispatch updates presented since
  -- their request
  if l1 & hupd.v & hupd.a then
    if hupd.send then gs1.own_send := true; gs1.own_port := hupd.port;
    else gs1.own_frz := true; endif;
  endif;
  if l2.v & hupd.v & hupd.a then
    if hupd.send then gs2.own_send := true; gs2.own_port := hupd.port;
    else gs2.own_frz := true; endif;
  endif;

  ---------------- flow table: the events registered at its ports
  upd_v := tupd.v;
  upd_send := false;
  if upd_v then
    upd_send := tupd.send;
    if upd_send then upd_port := tupd.port; endif;
  endif;
  dec_v := tdec.v;
  dec_to := false;
  if dec_v then dec_to := tdec.timeout; endif;

  -- flag events of this cycle, one per writer
  frz_set := (upd_v & !upd_send) | (dec_v & dec_to);
  frz_clr := tres > 0;
  kept_set := dec_v & dec_to;
  kept_clr := tres = 2;
  for w : wr_t do
    ev[w].v := false; ev[w].sf := false; ev[w].sk := false; ev[w].cf := false; ev[w].ck := false;
  end;
  if tres > 0 then ev[WR_RES].v := true; ev[WR_RES].cf := true; ev[WR_RES].ck := tres = 2; endif;
  if upd_v & !upd_send then ev[WR_FRZ].v := true; ev[WR_FRZ].sf := true; endif;
  if dec_v & dec_to then ev[WR_TMO].v := true; ev[WR_TMO].sf := true; ev[WR_TMO].sk := true; endif;

  -- flag writers, stage 1: each bank with its write of this cycle and its
  -- last write, and the lanes written by earlier writers of this cycle
  for w : wr_t do
    undefine wnew[w];
    if w1[w].v then
      wcur.f := false; wcur.k := false;
      wothers.f := false; wothers.k := false;
      for b : wr_t do
        if w2[b].v then wbit := w2[b].val;
        elsif pw[b].v then wbit := pw[b].val;
        else wbit := bank_rd[b][w]; endif;
        if b < w then
          if w1[b].v then wbit := wnew[b]; endif;
        endif;
        wcur := flags_xor(wcur, wbit);
        if b != w then wothers := flags_xor(wothers, wbit); endif;
      end;
      wnew[w] := flags_xor(flags_apply(wcur, w1[w]), wothers);
    endif;
  end;

  -- lookup result: registers, checked against the entry of the request cycle
  if l2.v then
    assert l2.diff = gs2.out "lookup count differs from the request cycle";
    assert l2.frozen = gs2.frozen "lookup frozen bit differs from the request cycle";
    assert l2.busy = gs2.busy "lookup busy bit differs from the request cycle";
    if l2.busy then
      assert l2.port = gs2.pin "lookup port differs from the pin of the request cycle";
    endif;
  endif;

  ---------------- dispatch decision on the lookup result
  -- own updates that the lookup left out: the one presented now and the one
  -- of the cycle before, each where the flows matched, the newer send winning
  send_now := false; freeze_now := false; take := false; own_entry := true;
  if l2.v then
    fwd_send := (same1 & hupd.v & hupd.send) | fwd2.send;
    if fwd_send then
      if same1 & hupd.v & hupd.send then fwd_port := hupd.port; else fwd_port := fwd2.port; endif;
    endif;
    v_busy := l2.busy | fwd_send;
    if fwd_send then v_port := fwd_port; elsif l2.busy then v_port := l2.port; endif;
    v_frozen := l2.frozen | (same1 & hupd.v & !hupd.send) | fwd2.frz;

    -- the entry of the request cycle with the own updates since
    e_busy := gs2.busy | gs2.own_send;
    if gs2.own_send then e_port := gs2.own_port; elsif e_busy then e_port := gs2.pin; endif;
    e_frozen := gs2.frozen | gs2.own_frz;
    assert v_busy = e_busy "forwarded busy bit misses an own update";
    assert v_frozen = e_frozen "forwarded frozen bit misses an own update";
    if v_busy then
      assert v_port = e_port "forwarded port misses an own update";
    endif;
  endif;

  ---------------- tracker allocation: the offered ID
  if MODE_TABLE then
    id_ok := g_out < IDS;
  else
    id_ok := ocnt > 0;
    if id_ok then
      id_next := offer[0].id; gen_next := offer[0].gen; fresh_next := offer[0].fresh;
    endif;
  endif;

  if MODE_CLASS then take_req := pend.v & fate = 0; else take_req := tk; endif;
  if !MODE_TABLE & take_req & id_ok then
    send_now := true;
    take := true;
    send_port := 0;
  endif;
  if l2.v then
    pin_down := v_busy & pindown;
    if v_frozen | pin_down then
      -- FROZEN_DROP or PIN_DOWN_DROP; the latter freezes the entry
      freeze_now := pin_down;
    elsif id_ok then
      send_now := true;
      take := true;
      if v_busy then send_port := v_port; else send_port := choice; endif;
    endif;
  elsif c3 = 2 then
    -- a choice of another entry, sent on port 1 or dropped on its own lookup
    own_entry := false;
    if pindown then freeze_now := true; else send_now := true; send_port := 1; endif;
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
    if f1_hold then fg_word := f1_hold_fg;
    elsif fw.v then fg_word := fw.word;
    elsif fpw.v then fg_word := fpw.word;
    else fg_word := rd_fg; endif;
    match := handed_out(f1.id);
    if match then
      if f1_hold then
        eff_gen := f1_gen;
        if MODE_CLASS then eff_ord := f1_ord; endif;
      elsif aprev.v & aprev.id = f1.id then
        eff_gen := aprev.gen;
        if MODE_CLASS then eff_ord := aprev.ord; endif;
      elsif aprev2.v & aprev2.id = f1.id then
        eff_gen := aprev2.gen;
        if MODE_CLASS then eff_ord := aprev2.ord; endif;
      else
        eff_gen := rd_gen;
        -- the ordered bit of a record that is not live is dropped as unused
        if MODE_CLASS then
          if isundefined(rd_ord) then undefine eff_ord; else eff_ord := rd_ord; endif;
        endif;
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
  if MODE_TABLE then
    -- flow table RMW stages: add with the writes the read missed
    if u1.v & u1.send then
      if u2.v then base_sent := u2.val; base_port := u2.port;
      elsif uw.v then base_sent := uw.val; base_port := uw.port;
      else base_sent := du_rd_sent; base_port := du_rd_port; endif;
      n_sent := cnt_add(base_sent, 1);
      n_port := u1.port;
    endif;
    if d1 then
      if d2.v then base_ret := d2.val;
      elsif dw.v then base_ret := dw.val;
      else base_ret := ad_rd; endif;
      n_ret := cnt_add(base_ret, 1);
    endif;

    -- lookup stage 1 to stage 2: RAM data with the writes it missed and
    -- every registered event since the read
    if l1 then
      if u2.v then base_sent := u2.val; base_port := u2.port;
      elsif uw.v then base_sent := uw.val; base_port := uw.port;
      else base_sent := dl_rd_sent; base_port := dl_rd_port; endif;
      if d2.v then base_ret := d2.val;
      elsif dw.v then base_ret := dw.val;
      else base_ret := al_rd; endif;
      l2.diff := cnt_sub(base_sent, base_ret);
      l2.port := base_port;
      if u1.v & u1.send then l2.diff := cnt_add(l2.diff, 1); l2.port := u1.port; endif;
      if upd_v & upd_send then l2.diff := cnt_add(l2.diff, 1); l2.port := upd_port; endif;
      if d1 then l2.diff := cnt_sub(l2.diff, 1); endif;
      if dec_v then l2.diff := cnt_sub(l2.diff, 1); endif;
      -- flags: the banks with the writes of this and the last cycle, the
      -- events in writer stage 1 in writer order, then the events of this
      -- cycle
      lk_flags.f := false; lk_flags.k := false;
      for b : wr_t do
        if w2[b].v then wbit := w2[b].val;
        elsif pw[b].v then wbit := pw[b].val;
        else wbit := bank_rd[b][RD_LK]; endif;
        lk_flags := flags_xor(lk_flags, wbit);
      end;
      for w : wr_t do
        if w1[w].v then lk_flags := flags_apply(lk_flags, w1[w]); endif;
      end;
      if frz_set then l2.frozen := true; elsif frz_clr then l2.frozen := false; else l2.frozen := lk_flags.f; endif;
      if kept_set then l1_kept := true; elsif kept_clr then l1_kept := false; else l1_kept := lk_flags.k; endif;
      l2.busy := l2.diff != 0 | l1_kept;
      -- the port of an idle entry is never used
      if !l2.busy then undefine l2.port; endif;
      l2.v := true;
      gs2 := gs1;
    else
      l2.v := false;
      undefine l2.diff; undefine l2.port; undefine l2.frozen; undefine l2.busy;
      undefine gs2;
    endif;

    -- RAM reads issued this cycle see the old contents
    -- read data that no stage uses next cycle is dropped from the state
    if lk = 1 then
      dl_rd_sent := dl_sent; dl_rd_port := dl_port; al_rd := al_ret;
      -- ghost: the entry as of this cycle
      gs1.out := g_out; gs1.frozen := g_frozen; gs1.busy := g_out > 0 | g_kept;
      if gs1.busy then gs1.pin := g_pin; else undefine gs1.pin; endif;
      gs1.own_send := false; undefine gs1.own_port; gs1.own_frz := false;
    else
      undefine dl_rd_sent; undefine dl_rd_port; undefine al_rd;
      undefine gs1;
    endif;
    for b : wr_t do
      for r : rd_t do
        if r = RD_LK then
          if lk = 1 then bank_rd[b][r] := bank[b]; else undefine bank_rd[b][r]; endif;
        else
          if ev[r].v then bank_rd[b][r] := bank[b]; else undefine bank_rd[b][r]; endif;
        endif;
      end;
    end;
    l1 := lk = 1;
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

    -- RAM writes from stage 2, the last writes, and stage 2 from stage 1
    if u2.v then
      dl_sent := u2.val; dl_port := u2.port; du_sent := u2.val; du_port := u2.port;
    endif;
    uw := u2;
    if u1.v & u1.send then
      u2.v := true; u2.val := n_sent; u2.port := n_port;
    else
      u2.v := false; undefine u2.val; undefine u2.port;
    endif;
    if d2.v then
      ad_ret := d2.val; al_ret := d2.val;
    endif;
    dw := d2;
    if d1 then
      d2.v := true; d2.val := n_ret;
    else
      d2.v := false; undefine d2.val;
    endif;
    u1 := tupd;
    d1 := dec_v;
    for w : wr_t do
      if w2[w].v then
        bank[w] := w2[w].val;
      endif;
      pw[w] := w2[w];
      if w1[w].v then
        w2[w].v := true; w2[w].val := wnew[w];
      else
        w2[w].v := false; undefine w2[w].val;
      endif;
      w1[w] := ev[w];
      if !ev[w].v then undefine w1[w].sf; undefine w1[w].sk; undefine w1[w].cf; undefine w1[w].ck; endif;
    end;

    -- Adding one value to every stored count changes no difference the
    -- table forms, so states that differ so are merged by keeping the
    -- returned count at zero.
    assert ad_ret = al_ret "returned count copies differ";
    shift := al_ret;
    dl_sent := cnt_sub(dl_sent, shift); du_sent := cnt_sub(du_sent, shift);
    ad_ret := 0; al_ret := 0;
    if !isundefined(du_rd_sent) then du_rd_sent := cnt_sub(du_rd_sent, shift); endif;
    if !isundefined(dl_rd_sent) then dl_rd_sent := cnt_sub(dl_rd_sent, shift); endif;
    if !isundefined(ad_rd) then ad_rd := cnt_sub(ad_rd, shift); endif;
    if !isundefined(al_rd) then al_rd := cnt_sub(al_rd, shift); endif;
    if u2.v then u2.val := cnt_sub(u2.val, shift); endif;
    if uw.v then uw.val := cnt_sub(uw.val, shift); endif;
    if d2.v then d2.val := cnt_sub(d2.val, shift); endif;
    if dw.v then dw.val := cnt_sub(dw.val, shift); endif;

    -- port registers; the updates of another entry go elsewhere
    tupd.v := hupd.v & hupd.a;
    undefine tupd.send; undefine tupd.port;
    if tupd.v then
      tupd.send := hupd.send;
      if hupd.send then tupd.port := hupd.port; endif;
    endif;
    tdec.v := pdec_v;
    if pdec_v then tdec.timeout := pdec_to; else undefine tdec.timeout; endif;
    tres := res;
  endif;

  -- dispatch: flows of the choice in S3 compared with those in S2 and S1,
  -- and the update presented now kept where the compare with S1 matched
  fwd2.send := same2 & hupd.v & hupd.send;
  fwd2.frz := same2 & hupd.v & !hupd.send;
  if fwd2.send then fwd2.port := hupd.port; else undefine fwd2.port; endif;
  -- compares that no lookup of the entry uses are dropped from the state
  same1 := c2 = 1 & c3 = c2;
  same2 := lk = 1 & c3 = lk;
  c3 := c2;
  c2 := lk;
  hupd.v := send_now | freeze_now;
  if hupd.v then hupd.a := own_entry; else undefine hupd.a; endif;
  if send_now then hupd.send := true; hupd.port := send_port;
  elsif freeze_now then hupd.send := false; undefine hupd.port;
  else undefine hupd.send; undefine hupd.port; endif;

  -- tracker: the record and scan writes of the last allocation, the take of
  -- this cycle, then the refill of the offer queue
  if aprev.v then
    rgen[aprev.id] := aprev.gen;
    sgen[aprev.id] := aprev.gen;
    if MODE_CLASS then rord[aprev.id] := aprev.ord; endif;
    if aprev.fresh then handed := handed + 1; endif;
  endif;
  aprev2.v := aprev.v;
  undefine aprev2.ord;
  if aprev.v then
    aprev2.id := aprev.id; aprev2.gen := aprev.gen;
    if MODE_CLASS then aprev2.ord := aprev.ord; endif;
  else undefine aprev2.id; undefine aprev2.gen; endif;
  if take & !MODE_TABLE then
    assert !g_live[id_next] "ID handed out while live";
    assert g_gen[id_next] = gen_next "ID handed out with a generation that is not current";
    g_live[id_next] := true;
    g_handed[id_next] := true;
    aprev.v := true; aprev.id := id_next; aprev.gen := gen_next; aprev.fresh := fresh_next;
    undefine aprev.ord;
    if MODE_CLASS then
      aprev.ord := pend.ord;
      g_ord[id_next] := pend.ord;
      if pend.ord then g_vc[id_next] := pend.vc; endif;
    endif;
  else
    aprev.v := false; undefine aprev.id; undefine aprev.gen; undefine aprev.fresh; undefine aprev.ord;
  endif;

  -- offer queue: refilled whenever it has a free place, and shifted by a
  -- take; places beyond the count hold nothing
  if !MODE_TABLE then
    fresh_valid := fresh < IDS;
    fill := ocnt != OFFER & (fresh_valid | fcnt > 0);
    if fill then
      if fresh_valid then
        source.id := fresh; source.gen := 0; source.fresh := true;
      else
        source.id := fifo[0].id; source.gen := fifo[0].gen; source.fresh := false;
      endif;
    endif;
    ocnt_next := ocnt + (fill ? 1 : 0) - (take ? 1 : 0);
    undefine offer_next;
    if fill then offer_next[1] := source; elsif ocnt = 2 then offer_next[1] := offer[1]; endif;
    if take then
      if ocnt = 1 then
        if fill then offer_next[0] := source; endif;
      else
        offer_next[0] := offer[1];
      endif;
    else
      if ocnt = 0 then
        if fill then offer_next[0] := source; endif;
      else
        offer_next[0] := offer[0];
      endif;
    endif;
    for k : 0..OFFER-1 do
      if k >= ocnt_next then undefine offer_next[k]; endif;
    end;
    offer := offer_next;
    ocnt := ocnt_next;
    if fill then
      if fresh_valid then
        fresh := fresh + 1;
      else
        for k : 0..IDS-2 do fifo[k] := fifo[k+1]; end;
        undefine fifo[IDS-1];
        fcnt := fcnt - 1;
      endif;
    endif;
  endif;

  -- event queue
  if evt_full & evrdy then evt_full := false; endif;
  if push_evt | flush_ack then
    assert !evt_full "event queue overrun";
    evt_full := true;
  endif;
  if flush_ack then ackbuf := 0; endif;

  -- the free of the cycle before: freed-generation write and recycled push
  if fw.v then fg := fw.word; endif;
  if rpush.v then
    fifo[fcnt].id := rpush.id;
    fifo[fcnt].gen := rpush.gen;
    fcnt := fcnt + 1;
  endif;
  rpush.v := false; undefine rpush.id; undefine rpush.gen;

  -- free: the ID goes back to the recycled queue with its generation advanced
  dec.v := false; undefine dec.timeout; undefine dec.ord;
  if f1.v & complete then
    if free_now then
      fg_new := fg_word;
      fg_new[f1.id] := (f1.gen + 1) % GENS;
      if MODE_CLASS then
        assert eff_ord = g_ord[f1.id] "freed record carries another ordered bit";
        dec.ord := eff_ord;
        undefine rord[f1.id];
        undefine g_ord[f1.id];
        undefine g_vc[f1.id];
      endif;
      g_live[f1.id] := false;
      g_gen[f1.id] := (f1.gen + 1) % GENS;
      rpush.v := true; rpush.id := f1.id; rpush.gen := (f1.gen + 1) % GENS;
      dec.v := true;
      dec.timeout := f1.kind = K_TMO;
      if f1.kind = K_ACK then ackbuf := ackbuf + 1; endif;
    endif;
  endif;

  -- f1 register
  if f1.v & !complete then
    -- only a matching op stalls
    f1_hold := true;
    f1_gen := eff_gen;
    if MODE_CLASS then f1_ord := eff_ord; endif;
    f1_hold_fg := fg_word;
  else
    f1_hold := false;
    undefine f1_gen;
    undefine f1_ord;
    undefine f1_hold_fg;
    if sel.v then
      f1 := sel;
      rd_fg := fg_before;
      if isundefined(rgen_before[sel.id]) then undefine rd_gen; else rd_gen := rgen_before[sel.id]; endif;
      if isundefined(rord_before[sel.id]) then undefine rd_ord; else rd_ord := rord_before[sel.id]; endif;
    else
      f1.v := false;
      undefine f1.kind; undefine f1.id; undefine f1.gen;
    endif;
  endif;
  if !f1.v then undefine rd_gen; undefine rd_ord; undefine rd_fg; endif;
  fpw := fw;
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
  -- freed-generation read data and last write that the write of the next
  -- edge or the held word supersede
  if fw.v then fpw.v := false; undefine fpw.word; endif;
  if fw.v | fpw.v | f1_hold then undefine rd_fg; endif;
  if fw.v | fpw.v then undefine sd_fg; endif;
  -- record and scan read data that the allocation forwarding, the held
  -- generation or an ID not yet handed out leave unused
  if f1.v then
    if f1_hold | !handed_out(f1.id) | (aprev.v & aprev.id = f1.id) | (aprev2.v & aprev2.id = f1.id) then
      undefine rd_gen;
      undefine rd_ord;
    endif;
    -- the record of an ID that is not live is never used
    if !g_live[f1.id] then undefine rd_ord; endif;
  endif;
  if s1.v then
    if s1.id >= handed | (aprev.v & aprev.id = s1.id) | (aprev2.v & aprev2.id = s1.id) then
      undefine sd_gen; undefine sd_fg;
    endif;
  endif;
  -- read data of a bank written at this edge is never used, the last write
  -- is forwarded instead; with no flag reader in stage 1 next cycle the
  -- last writes are not used either, while the writes of stage 2 still are
  for b : wr_t do
    if pw[b].v then
      for r : rd_t do undefine bank_rd[b][r]; end;
    endif;
  end;
  if lk != 1 & !ev[WR_RES].v & !ev[WR_FRZ].v & !ev[WR_TMO].v then
    for b : wr_t do pw[b].v := false; undefine pw[b].val; end;
  endif;
  -- the write of stage 2 is forwarded ahead of the last write and the read
  -- data, so those go when it is valid
  for b : wr_t do
    if w2[b].v then
      pw[b].v := false; undefine pw[b].val;
      for r : rd_t do undefine bank_rd[b][r]; end;
    endif;
  end;
  if MODE_TABLE then
    if u2.v | uw.v then
      undefine du_rd_sent; undefine du_rd_port; undefine dl_rd_sent; undefine dl_rd_port;
    endif;
    if u2.v | (!l1 & !(u1.v & u1.send)) then
      uw.v := false; undefine uw.val; undefine uw.port;
    endif;
    if d2.v | dw.v then
      undefine ad_rd; undefine al_rd;
    endif;
    if d2.v | (!l1 & !d1) then
      dw.v := false; undefine dw.val; undefine dw.port;
    endif;
  endif;
  -- class part: the write against the count as it stands in this cycle with
  -- the select of this cycle, the decrement of the free of the cycle before,
  -- the decision on the choice of the cycle before, then the select
  if MODE_CLASS then
    cnt_busy := ccnt != 0 | pick = 2;
    wr_applied := wr & !cnt_busy;
    if pdec_ord then
      assert ccnt > 0 "class count decremented below zero";
      ccnt := ccnt - 1;
    endif;
    if pend.v & pend.ord & !(take_req & id_ok) then
      assert ccnt > 0 "class count decremented below zero";
      ccnt := ccnt - 1;
    endif;
    if pick > 0 then
      pend.v := true; pend.ord := pick = 2;
      if pick = 2 then
        pend.vc := 0;
        ccnt := ccnt + 1;
      else
        undefine pend.vc;
      endif;
    else
      pend.v := false; undefine pend.ord; undefine pend.vc;
    endif;
    -- an applied write moves the class: the map stays at VC 0 and every
    -- packet selected so far is complemented
    if wr_applied then
      if pend.v & pend.ord then pend.vc := 1 - pend.vc; endif;
      for i : id_t do
        if !isundefined(g_vc[i]) then g_vc[i] := 1 - g_vc[i]; endif;
      end;
    endif;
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
  live_ids() + fcnt + ocnt + (IDS - fresh) + (rpush.v ? 1 : 0) = IDS;

-- every ID is fresh, offered, queued for reuse or live, and only one of these
function places(i : id_t) : 0..5;
var c : 0..5;
begin
  c := 0;
  if i >= fresh then c := c + 1; endif;
  for k : 0..OFFER-1 do
    if k < ocnt then
      if offer[k].id = i then c := c + 1; endif;
    endif;
  end;
  for k : 0..IDS-1 do
    if k < fcnt then
      if fifo[k].id = i then c := c + 1; endif;
    endif;
  end;
  if rpush.v then
    if rpush.id = i then c := c + 1; endif;
  endif;
  if g_live[i] then c := c + 1; endif;
  return c;
end;

invariant "every ID held in exactly one place"
  forall i : id_t do
    places(i) = 1
  end;

invariant "offered IDs carry their current generation and origin"
  forall k : 0..OFFER-1 do
    k < ocnt -> (offer[k].gen = g_gen[offer[k].id] & offer[k].fresh = !g_handed[offer[k].id])
  end;

invariant "delayed count of fresh IDs taken"
  handed <= fresh
  & forall i : id_t do
      g_handed[i] = (i < handed | (aprev.v & aprev.fresh & i = handed))
    end;

-- class part
function live_ordered() : 0..IDS;
var c : 0..IDS;
begin
  c := 0;
  for i : id_t do
    if g_live[i] then
      if g_ord[i] then c := c + 1; endif;
    endif;
  end;
  return c;
end;

-- an ordered packet is counted from its select until its decrement reaches
-- the count, or until its drop or put-back
invariant "class count equals the live ordered IDs and the ordered choice"
  MODE_CLASS -> ccnt = live_ordered() + (pend.v & pend.ord ? 1 : 0)
                       + (dec.v & dec.ord ? 1 : 0);

invariant "class count never passes the number of IDs"
  MODE_CLASS -> ccnt <= IDS;

invariant "live and selected ordered packets of the class on one VC"
  MODE_CLASS ->
    (forall i : id_t do
       forall j : id_t do
         (g_live[i] & g_live[j] & g_ord[i] & g_ord[j]) -> g_vc[i] = g_vc[j]
       end
     end
     & forall i : id_t do
         (g_live[i] & g_ord[i] & pend.v & pend.ord) -> g_vc[i] = pend.vc
       end);
