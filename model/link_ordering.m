-- Link credit protocol and ordered-flow protocol, message level.
-- The file holds two independent models; model.mk runs it through cpp once
-- with LINK and once with ORDER defined, so their state spaces never multiply.

#ifdef LINK

-- two nodes, one data VC with one reserved and one shared credit, packets of
-- a head and a tail flit, three messages in flight per direction

const
  RSV : 1;
  SHR : 1;
  QLEN : 3;
  SEQS : 16;
  EVENTS : 2;
  -- the earlier rule: every INIT at an initialized egress is a restart
  LITERAL : false;

type
  node_t : 0..1;
  seq_t : 0..SEQS-1;
  rsv_t : 0..RSV;
  shr_t : 0..SHR;
  kind_t : enum { M_DATA, M_INIT, M_IACK, M_CTRL };
  msg_t : record
    kind : kind_t;
    shared : boolean;
    head : boolean;
    seq : seq_t;
    rsv : rsv_t;
    shr : shr_t;
  end;
  chan_t : record
    cnt : 0..QLEN;
    q : array [0..QLEN-1] of msg_t;
  end;
  estate_t : enum { E_IDLE, E_APPLIED, E_RUN };
  egr_t : record
    st : estate_t;
    aseq : seq_t;
    cr_rsv : rsv_t;
    cr_shr : shr_t;
    in_pkt : boolean;
    iack_due : boolean;
    iack_seq : seq_t;
  end;
  ing_t : record
    seq : seq_t;
    waiting : boolean;
    init_due : boolean;
    adv_rsv : rsv_t;
    adv_shr : shr_t;
    buf_rsv : rsv_t;
    buf_shr : shr_t;
    ret_rsv : rsv_t;
    ret_shr : shr_t;
    confirm_due : boolean;
    open : boolean;
  end;

var
  chan : array [node_t] of chan_t;     -- chan[n] carries messages from n to 1-n
  egr : array [node_t] of egr_t;
  ing : array [node_t] of ing_t;
  up : array [node_t] of boolean;
  rst : array [node_t] of boolean;
  events : 0..EVENTS;
  restarts : 0..(QLEN+1)*(EVENTS+2);

function peer(n : node_t) : node_t;
begin
  return 1 - n;
end;

function room(n : node_t) : boolean;
begin
  return chan[n].cnt < QLEN;
end;

procedure push(n : node_t; m : msg_t);
begin
  assert chan[n].cnt < QLEN "channel overflow";
  chan[n].q[chan[n].cnt] := m;
  chan[n].cnt := chan[n].cnt + 1;
end;

procedure pop(n : node_t);
begin
  for i : 0..QLEN-2 do
    chan[n].q[i] := chan[n].q[i+1];
  end;
  undefine chan[n].q[QLEN-1];
  chan[n].cnt := chan[n].cnt - 1;
end;

procedure flush(n : node_t);
begin
  undefine chan[n].q;
  chan[n].cnt := 0;
end;

-- Sequence 0 asks the peer to start over: it is used by the INIT after
-- reset and after link-up. An INIT sent because the peer asked uses 1 to 15.
function init_in_flight(n : node_t) : boolean;
begin
  return exists i : 0..QLEN-1 do i < chan[n].cnt & chan[n].q[i].kind = M_INIT end;
end;

function iack_in_flight(n : node_t) : boolean;
begin
  return exists i : 0..QLEN-1 do i < chan[n].cnt & chan[n].q[i].kind = M_IACK end;
end;

function next_seq(s : seq_t) : seq_t;
begin
  if s = SEQS-1 then return 1; else return s + 1; endif;
end;

-- a new INIT from the ingress of node n: fold pending returns into free space
procedure new_init(n : node_t; request : boolean);
begin
  if request then
    ing[n].seq := 0;
  else
    ing[n].seq := next_seq(ing[n].seq);
  endif;
  ing[n].waiting := true;
  ing[n].init_due := true;
  ing[n].adv_rsv := RSV - ing[n].buf_rsv;
  ing[n].adv_shr := SHR - ing[n].buf_shr;
  ing[n].ret_rsv := 0;
  ing[n].ret_shr := 0;
  ing[n].confirm_due := false;
  ing[n].open := false;
end;

procedure egr_idle(n : node_t);
begin
  egr[n].st := E_IDLE;
  undefine egr[n].aseq;
  egr[n].cr_rsv := 0;
  egr[n].cr_shr := 0;
  egr[n].in_pkt := false;
  egr[n].iack_due := false;
  undefine egr[n].iack_seq;
end;

procedure node_reset(n : node_t);
begin
  egr_idle(n);
  ing[n].seq := 0;
  ing[n].waiting := false;
  ing[n].init_due := false;
  undefine ing[n].adv_rsv;
  undefine ing[n].adv_shr;
  ing[n].buf_rsv := 0;
  ing[n].buf_shr := 0;
  ing[n].ret_rsv := 0;
  ing[n].ret_shr := 0;
  ing[n].confirm_due := false;
  ing[n].open := false;
end;

startstate
begin
  for n : node_t do
    flush(n);
    node_reset(n);
    up[n] := false;
    rst[n] := false;
  end;
  events := 0;
  restarts := 0;
end;

-- environment

ruleset n : node_t do
  rule "link up"
    !up[n]
  ==>
  begin
    up[n] := true;
    if !rst[n] then
      new_init(n, true);
    endif;
  end;

  -- a link stays down longer than the peer takes to send a due INIT_ACK
  rule "link drop"
    up[n] & events < EVENTS
  ==>
  begin
    events := events + 1;
    up[n] := false;
    flush(n);
    flush(peer(n));
    egr[peer(n)].iack_due := false;
    undefine egr[peer(n)].iack_seq;
    egr_idle(n);
    ing[n].waiting := false;
    ing[n].init_due := false;
    ing[n].confirm_due := false;
    undefine ing[n].adv_rsv;
    undefine ing[n].adv_shr;
    ing[n].open := false;
  end;

  -- While a node is in reset it sends nothing and ignores what it receives.
  -- The reset lasts longer than a flight across the link plus the time the
  -- peer takes to answer, so it ends only when everything the node sent
  -- before has arrived and every answer is lost.
  rule "reset begins"
    !rst[n] & events < EVENTS
  ==>
  begin
    events := events + 1;
    rst[n] := true;
    node_reset(n);
  end;

  rule "reset ends"
    rst[n] & chan[n].cnt = 0 & !egr[peer(n)].iack_due
  ==>
  begin
    rst[n] := false;
    flush(peer(n));
    if up[n] then
      new_init(n, true);
    endif;
  end;
endruleset;

-- egress of node n sends data

ruleset n : node_t do
  rule "send flit"
    up[n] & !rst[n] & egr[n].st = E_RUN & room(n) & (egr[n].cr_rsv > 0 | egr[n].cr_shr > 0)
  ==>
  var m : msg_t;
  begin
    m.kind := M_DATA;
    m.head := !egr[n].in_pkt;
    if egr[n].cr_rsv > 0 then
      m.shared := false;
      egr[n].cr_rsv := egr[n].cr_rsv - 1;
    else
      m.shared := true;
      egr[n].cr_shr := egr[n].cr_shr - 1;
    endif;
    egr[n].in_pkt := !egr[n].in_pkt;
    push(n, m);
  end;

  rule "send init_ack"
    up[n] & !rst[n] & egr[n].iack_due & room(n)
  ==>
  var m : msg_t;
  begin
    m.kind := M_IACK;
    m.seq := egr[n].iack_seq;
    push(n, m);
    egr[n].iack_due := false;
    undefine egr[n].iack_seq;
  end;

  -- first copy, or a repeat after 1,024 cycles; the repeat interval is
  -- longer than the round trip, so a repeat goes out only once the earlier
  -- copy and its answer have been lost
  rule "send init"
    up[n] & !rst[n] & ing[n].waiting & room(n)
    & (ing[n].init_due | (!init_in_flight(n) & !egr[peer(n)].iack_due
                          & !iack_in_flight(peer(n))))
  ==>
  var m : msg_t;
  begin
    m.kind := M_INIT;
    m.seq := ing[n].seq;
    m.rsv := ing[n].adv_rsv;
    m.shr := ing[n].adv_shr;
    push(n, m);
    ing[n].init_due := false;
  end;

  rule "send returns"
    up[n] & !rst[n] & !ing[n].waiting & room(n)
      & (ing[n].confirm_due | ing[n].ret_rsv > 0 | ing[n].ret_shr > 0)
  ==>
  var m : msg_t;
  begin
    m.kind := M_CTRL;
    m.rsv := ing[n].ret_rsv;
    m.shr := ing[n].ret_shr;
    push(n, m);
    ing[n].ret_rsv := 0;
    ing[n].ret_shr := 0;
    ing[n].confirm_due := false;
  end;

  rule "drain reserved flit"
    ing[n].buf_rsv > 0
  ==>
  begin
    ing[n].buf_rsv := ing[n].buf_rsv - 1;
    ing[n].ret_rsv := ing[n].ret_rsv + 1;
  end;

  rule "drain shared flit"
    ing[n].buf_shr > 0
  ==>
  begin
    ing[n].buf_shr := ing[n].buf_shr - 1;
    ing[n].ret_shr := ing[n].ret_shr + 1;
  end;
endruleset;

-- node n receives the head of chan[peer(n)]

ruleset n : node_t do
  rule "receive"
    chan[peer(n)].cnt > 0
  ==>
  var m : msg_t;
  var p : node_t;
  var fresh_init : boolean;
  begin
    p := peer(n);
    m := chan[p].q[0];
    pop(p);
    if up[n] & !rst[n] then
      switch m.kind
      case M_DATA:
        if !ing[n].waiting then
          if m.shared then
            assert ing[n].buf_shr < SHR "shared credit overrun";
            ing[n].buf_shr := ing[n].buf_shr + 1;
          else
            assert ing[n].buf_rsv < RSV "reserved credit overrun";
            ing[n].buf_rsv := ing[n].buf_rsv + 1;
          endif;
          if m.head then
            assert !ing[n].open "head flit inside an open packet";
          else
            assert ing[n].open "tail flit without a head";
          endif;
          ing[n].open := m.head;
        endif;
      case M_IACK:
        if ing[n].waiting & m.seq = ing[n].seq then
          ing[n].waiting := false;
          ing[n].confirm_due := true;
          undefine ing[n].adv_rsv;
          undefine ing[n].adv_shr;
        endif;
      case M_INIT:
        egr[n].iack_due := true;
        egr[n].iack_seq := m.seq;
        if LITERAL then
          -- plan as written: every INIT at an initialized egress is a restart
          fresh_init := true;
          if egr[n].st != E_IDLE then
            restarts := restarts + 1;
            new_init(n, false);
          endif;
        else
          -- a repeat of the INIT last applied changes nothing, because the
          -- egress sends no data until the peer confirms
          fresh_init := egr[n].st != E_APPLIED | m.seq = 0 | m.seq != egr[n].aseq;
          -- the peer asks for an INIT; an egress that is idle does not show
          -- that the own ingress is already sending one
          if m.seq = 0 & !ing[n].waiting then
            restarts := restarts + 1;
            new_init(n, false);
          endif;
        endif;
        if fresh_init then
          egr[n].st := E_APPLIED;
          egr[n].aseq := m.seq;
          egr[n].cr_rsv := m.rsv;
          egr[n].cr_shr := m.shr;
          egr[n].in_pkt := false;
        endif;
      case M_CTRL:
        -- returns that reach an egress reset since the INIT are stale
        if egr[n].st = E_IDLE then
          -- ignored
        elsif egr[n].st = E_APPLIED then
          egr[n].st := E_RUN;
          undefine egr[n].aseq;
        endif;
        if egr[n].st = E_RUN then
          egr[n].cr_rsv := egr[n].cr_rsv + m.rsv;
          egr[n].cr_shr := egr[n].cr_shr + m.shr;
        endif;
      endswitch;
    endif;
  end;
endruleset;

-- credits are conserved once a direction is initialized
function synced(n : node_t) : boolean;
begin
  return egr[n].st = E_RUN & !ing[peer(n)].waiting & up[n] & up[peer(n)]
         & !rst[n] & !rst[peer(n)];
end;

function data_in_flight(n : node_t; shared : boolean) : 0..QLEN;
var c : 0..QLEN;
begin
  c := 0;
  for i : 0..QLEN-1 do
    if i < chan[n].cnt then
      if chan[n].q[i].kind = M_DATA & chan[n].q[i].shared = shared then c := c + 1; endif;
    endif;
  end;
  return c;
end;

function returns_in_flight(n : node_t; shared : boolean) : 0..QLEN*2;
var c : 0..QLEN*2;
begin
  c := 0;
  for i : 0..QLEN-1 do
    if i < chan[n].cnt then
      if chan[n].q[i].kind = M_CTRL then
        if shared then c := c + chan[n].q[i].shr; else c := c + chan[n].q[i].rsv; endif;
      endif;
    endif;
  end;
  return c;
end;

invariant "reserved credits conserved"
  forall n : node_t do
    synced(n) ->
      egr[n].cr_rsv + data_in_flight(n, false) + ing[peer(n)].buf_rsv
        + ing[peer(n)].ret_rsv + returns_in_flight(peer(n), false) = RSV
  end;

invariant "shared credits conserved"
  forall n : node_t do
    synced(n) ->
      egr[n].cr_shr + data_in_flight(n, true) + ing[peer(n)].buf_shr
        + ing[peer(n)].ret_shr + returns_in_flight(peer(n), true) = SHR
  end;

invariant "restarts bounded by outside events"
  restarts <= (QLEN+1) * (events+2);

liveness "both directions running"
  forall n : node_t do egr[n].st = E_RUN & !ing[n].waiting end;

#endif

#ifdef ORDER

-- one sender with one flow table entry shared by two aliasing flows, two
-- ports with a fixed FIFO path each, two packet IDs with 2-bit generations,
-- acks returning out of order, software resume

const
  PORTS : 2;
  FLOWS : 2;
  IDS : 2;
  GENS : 4;
  PKTS : 3;          -- packets injected in one run
  PATH : 2;          -- packets in one port path
  ACKQ : 2;
  EVENTS : 2;        -- timeouts on a live packet in the fabric, port drops
  KEEP_PIN : true;   -- false reproduces the reorder after a timeout

type
  port_t : 0..PORTS-1;
  flow_t : 0..FLOWS-1;
  id_t : 0..IDS-1;
  gen_t : 0..GENS-1;
  pseq_t : 0..PKTS;
  pkt_t : record
    flow : flow_t;
    seq : pseq_t;
    id : id_t;
    gen : gen_t;
  end;
  path_t : record
    cnt : 0..PATH;
    q : array [0..PATH-1] of pkt_t;
  end;
  ack_t : record
    id : id_t;
    gen : gen_t;
  end;
  trk_t : record
    live : boolean;
    gen : gen_t;
    flow : flow_t;
  end;

var
  -- flow table entry
  pin : port_t;
  count : 0..IDS;
  frozen : boolean;
  kept : boolean;
  -- tracker
  trk : array [id_t] of trk_t;
  -- fabric
  path : array [port_t] of path_t;
  down : array [port_t] of boolean;
  acks : array [0..ACKQ-1] of ack_t;
  nacks : 0..ACKQ;
  -- host side
  sent : array [flow_t] of pseq_t;
  injected : 0..PKTS;
  last : array [flow_t] of pseq_t;
  events : 0..EVENTS;
  -- ghost: packets of the entry still in the fabric or in the receiver
  inflight : 0..PKTS;

procedure path_pop(p : port_t);
begin
  for i : 0..PATH-2 do
    path[p].q[i] := path[p].q[i+1];
  end;
  undefine path[p].q[PATH-1];
  path[p].cnt := path[p].cnt - 1;
end;

procedure free_id(i : id_t);
begin
  trk[i].live := false;
  trk[i].gen := (trk[i].gen + 1) % GENS;
  undefine trk[i].flow;
end;

procedure dec(timeout : boolean);
begin
  assert count > 0 "flow count below zero";
  count := count - 1;
  if timeout then
    frozen := true;
    if KEEP_PIN then kept := true; endif;
  endif;
  if count = 0 & !kept then
    undefine pin;
  endif;
end;

startstate
begin
  undefine pin;
  count := 0;
  frozen := false;
  kept := false;
  for i : id_t do
    trk[i].live := false;
    trk[i].gen := 0;
    undefine trk[i].flow;
  end;
  for p : port_t do
    path[p].cnt := 0;
    undefine path[p].q;
    down[p] := false;
  end;
  undefine acks;
  nacks := 0;
  for f : flow_t do
    sent[f] := 0;
    last[f] := 0;
  end;
  injected := 0;
  events := 0;
  inflight := 0;
end;

-- dispatch of the next packet of flow f on port p (p is the adaptive choice
-- when the entry is free to move); a packet waits while its path is full
function target(p : port_t) : port_t;
begin
  if count > 0 | kept then return pin; else return p; endif;
end;

ruleset f : flow_t; p : port_t; i : id_t do
  rule "dispatch"
    injected < PKTS & !trk[i].live
    & (forall j : id_t do j < i -> trk[j].live end)
    & (frozen | down[target(p)] | path[target(p)].cnt < PATH)
    & !(count = 0 & !kept & down[p])
  ==>
  var use : port_t;
  begin
    injected := injected + 1;
    sent[f] := sent[f] + 1;
    use := target(p);
    if frozen then
      -- dropped, FROZEN_DROP
    elsif down[use] then
      -- dropped, PIN_DOWN_DROP, and the flow freezes
      frozen := true;
    else
      pin := use;
      count := count + 1;
      trk[i].live := true;
      trk[i].flow := f;
      path[use].q[path[use].cnt].flow := f;
      path[use].q[path[use].cnt].seq := sent[f];
      path[use].q[path[use].cnt].id := i;
      path[use].q[path[use].cnt].gen := trk[i].gen;
      path[use].cnt := path[use].cnt + 1;
      inflight := inflight + 1;
    endif;
  end;
endruleset;

-- the receiver delivers the head of a path in order and acks it
ruleset p : port_t do
  rule "deliver"
    path[p].cnt > 0 & nacks < ACKQ
  ==>
  var k : pkt_t;
  begin
    k := path[p].q[0];
    path_pop(p);
    inflight := inflight - 1;
    assert k.seq > last[k.flow] "ordered packet delivered out of order";
    last[k.flow] := k.seq;
    acks[nacks].id := k.id;
    acks[nacks].gen := k.gen;
    nacks := nacks + 1;
  end;

  rule "port down"
    !down[p] & events < EVENTS
  ==>
  begin
    events := events + 1;
    down[p] := true;
    inflight := inflight - path[p].cnt;
    path[p].cnt := 0;
    undefine path[p].q;
  end;

  rule "port up"
    down[p]
  ==>
  begin
    down[p] := false;
  end;
endruleset;

-- acks come back in any order
ruleset a : 0..ACKQ-1 do
  rule "ack arrives"
    a < nacks
  ==>
  var k : ack_t;
  begin
    k := acks[a];
    for j : 0..ACKQ-2 do
      if j >= a then acks[j] := acks[j+1]; endif;
    end;
    undefine acks[ACKQ-1];
    nacks := nacks - 1;
    if trk[k.id].live & trk[k.id].gen = k.gen then
      free_id(k.id);
      dec(false);
    endif;
  end;
endruleset;

-- a packet whose ID is live but that is neither in a path nor acked is lost
function lost(i : id_t) : boolean;
begin
  for p : port_t do
    for k : 0..PATH-1 do
      if k < path[p].cnt then
        if path[p].q[k].id = i & path[p].q[k].gen = trk[i].gen then return false; endif;
      endif;
    end;
  end;
  for a : 0..ACKQ-1 do
    if a < nacks then
      if acks[a].id = i & acks[a].gen = trk[i].gen then return false; endif;
    endif;
  end;
  return true;
end;

-- a lost packet always times out; a timeout of a packet still in the fabric
-- (a host or credit stall can hold it past the lifetime) uses the budget
ruleset i : id_t do
  rule "timeout"
    trk[i].live & (lost(i) | events < EVENTS)
  ==>
  begin
    if !lost(i) then events := events + 1; endif;
    free_id(i);
    dec(true);
  end;
endruleset;

-- software resume; re-pin only once the destination confirms that nothing of
-- the entry is left in the fabric
rule "resume"
  frozen
==>
begin
  frozen := false;
end;

rule "resume with re-pin"
  frozen & inflight = 0
==>
begin
  frozen := false;
  kept := false;
  if count = 0 then undefine pin; endif;
end;

function live_ids() : 0..IDS;
var c : 0..IDS;
begin
  c := 0;
  for i : id_t do
    if trk[i].live then c := c + 1; endif;
  end;
  return c;
end;

invariant "count matches live ordered IDs"
  count = live_ids();

invariant "entry pinned while it has packets outstanding"
  (count > 0 | kept) -> !isundefined(pin);

liveness "every injected packet resolved"
  injected = PKTS & count = 0 & inflight = 0 & nacks = 0;

#endif
