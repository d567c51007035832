-- Start-up of a three-die stack: contention, ring enumeration, ENUM and START.

const
  DIES: 3;
  PHASES_MAX: 4;                 -- die 0 and 2 have one live phase, die 1 two

type
  die_t: 0..DIES-1;
  nonce_t: 0..DIES+1;            -- DIES and DIES+1 are the redrawn nonces of twins 0 and 2
  count_t: 0..DIES;
  phase_t: 0..PHASES_MAX;
  state_t: enum { LISTEN, CONTEND, FOLLOW, STARTER, RINGED, READY, RUN, JOIN };
  frame_t: enum { F_CLAIM, F_ANNOUNCE, F_ENUM, F_START, F_SHARE, F_VOID };
  map_t: array[die_t] of boolean;

  token_t: record
    valid: boolean;
    count: count_t;
    phases: phase_t;
    nonce: nonce_t;
  end;

  die_rec: record
    st: state_t;
    follow: nonce_t;             -- nonce of the starter this die follows
    idx: die_t;
    last_phase: phase_t;         -- own first global phase plus live phases
    d: count_t;
    n: phase_t;
    pend: array[frame_t] of boolean;
    announced: map_t;            -- starter only
    ends: array[die_t] of phase_t;  -- starter only, from ANNOUNCE
    charged: boolean;            -- leader only
    excluded: boolean;           -- FOLLOW, left out by an ENUM, joins at a quiet bus
    voided: boolean;             -- LISTEN and CONTEND, ignores the voided nonce
    void_nonce: nonce_t;
  end;

var
  die: array[die_t] of die_rec;
  ring: array[die_t] of token_t; -- token on the way to this die
  stuck: count_t;                -- die whose RIN is stuck, DIES for none
  loss_one: 0..1;                -- frames lost at a single receiver
  dup: 0..1;                     -- frames delivered and then retried
  resets: 0..1;
  twins: boolean;                -- dies 0 and 2 share nonce 0
  folded: array[die_t] of boolean;  -- heard the other twin, draws a new nonce next
  fresh: array[die_t] of boolean;   -- holds its redrawn nonce
  merged_enum: boolean;          -- the twins' ENUMs were one frame

-- HELPERS

function live(e: die_t): phase_t;
begin
  if e = 1 then return 2; endif;
  return 1;
end;

function own_nonce(e: die_t): nonce_t;
begin
  if fresh[e] & e = 0 then return DIES; endif;
  if fresh[e] then return DIES + 1; endif;
  if twins & e = 2 then return 0; endif;
  return e;
end;

-- The starter of a nonce is still enumerating or running.
function starter_alive(nonce: nonce_t): boolean;
begin
  return exists i: die_t do
    (die[i].st = STARTER | die[i].st = READY | die[i].st = RUN)
    & own_nonce(i) = nonce & die[i].follow = nonce
  endexists;
end;

function next_die(e: die_t): die_t;
begin
  if e = DIES-1 then return 0; endif;
  return e + 1;
end;

procedure clear_die(e: die_t);
begin
  undefine die[e];
  die[e].st := LISTEN;
  die[e].voided := false;
  for f: frame_t do die[e].pend[f] := false; endfor;
end;

-- A void ENUM of the nonce followed sends the die back to LISTEN.
procedure void_die(e: die_t; nonce: nonce_t);
begin
  clear_die(e);
  die[e].voided := true;
  die[e].void_nonce := nonce;
end;

-- Void ENUM requested, other start-up frames withdrawn. A follower that
-- meets another die at its own index voids this way, with no fold, because
-- only the twins' nonces are modelled.
procedure send_void(e: die_t);
begin
  die[e].void_nonce := die[e].follow;
  die[e].pend[F_CLAIM] := false;
  die[e].pend[F_ANNOUNCE] := false;
  die[e].pend[F_ENUM] := false;
  die[e].pend[F_START] := false;
  die[e].pend[F_VOID] := true;
end;

-- A starter that meets the other starter of its nonce folds the frame into
-- its pool and sends a void ENUM.
procedure start_void(e: die_t);
begin
  folded[e] := true;
  send_void(e);
end;

procedure follow_nonce(e: die_t; nonce: nonce_t);
begin
  die[e].st := FOLLOW;
  die[e].follow := nonce;
  undefine die[e].idx;
  undefine die[e].last_phase;
  undefine die[e].d;
  undefine die[e].n;
  undefine die[e].announced;
  undefine die[e].ends;
  undefine die[e].charged;
  die[e].excluded := false;
  die[e].voided := false;
  undefine die[e].void_nonce;
  die[e].pend[F_CLAIM] := false;
  die[e].pend[F_ANNOUNCE] := false;
  die[e].pend[F_ENUM] := false;
  die[e].pend[F_START] := false;
  die[e].pend[F_VOID] := false;
end;

procedure go_join(e: die_t);
begin
  clear_die(e);
  die[e].st := JOIN;
end;

-- The starter counts the unbroken run of announced indices from 0.
procedure send_enum(e: die_t);
var k: count_t;
begin
  k := 1;
  while k < DIES & die[e].announced[k] do k := k + 1; endwhile;
  die[e].d := k;
  die[e].n := die[e].ends[k-1];
  die[e].st := READY;
  die[e].charged := false;
  die[e].pend[F_ENUM] := true;
end;

-- The lowest nonce heard before RUN wins.
function lower(nonce: nonce_t; e: die_t): boolean;
begin
  return (die[e].st = FOLLOW | die[e].st = RINGED | die[e].st = READY) & nonce < die[e].follow
       | die[e].st = STARTER & nonce < own_nonce(e);
end;

function leads(e: die_t): boolean;
begin
  return die[e].st = READY & die[e].follow = own_nonce(e) & die[e].idx = 0;
end;

-- Long timers (listen window, ring timeout, charge) outlast the frames
-- already requested on the bus.
function bus_quiet(): boolean;
begin
  return forall i: die_t do forall f: frame_t do !die[i].pend[f] endforall endforall;
end;

-- The listen window also outlasts a token hop and hold.
function ring_quiet(): boolean;
begin
  return forall i: die_t do !ring[i].valid endforall;
end;

-- TOKEN

procedure take_token(e: die_t; t: token_t);
begin
  if die[e].st != FOLLOW | die[e].follow != t.nonce then
    follow_nonce(e, t.nonce);
  endif;
  die[e].st := RINGED;
  die[e].idx := t.count;
  die[e].last_phase := t.phases + live(e);
  die[e].pend[F_ANNOUNCE] := true;
  ring[next_die(e)].valid := true;
  ring[next_die(e)].count := t.count + 1;
  ring[next_die(e)].phases := t.phases + live(e);
  ring[next_die(e)].nonce := t.nonce;
end;

procedure receive_token(e: die_t; t: token_t);
begin
  if t.count = DIES & !(die[e].st = STARTER & t.nonce = own_nonce(e)) then return; endif;
  switch die[e].st
  case LISTEN, CONTEND:
    if !(die[e].voided & t.nonce = die[e].void_nonce) then take_token(e, t); endif;
  case FOLLOW:
    if t.nonce < die[e].follow | t.nonce = die[e].follow & !die[e].excluded then
      take_token(e, t);
    endif;
  case RINGED, READY:
    if t.nonce < die[e].follow then take_token(e, t); endif;
  case STARTER:
    if t.nonce = own_nonce(e) then
      die[e].ends[0] := live(e);
      send_enum(e);
    elsif t.nonce < own_nonce(e) then
      take_token(e, t);
    endif;
  case RUN, JOIN:
  endswitch;
end;

-- BUS RECEIVE
-- Fields are those of the sender when its frame wins the bus.

procedure receive(e: die_t; f: frame_t; s: die_t);
var nonce: nonce_t;
begin
  if f = F_CLAIM then nonce := own_nonce(s);
  elsif f = F_VOID then nonce := die[s].void_nonce;
  else nonce := die[s].follow;
  endif;

  -- frames of a voided nonce still on their way
  if (die[e].st = LISTEN | die[e].st = CONTEND) & die[e].voided & nonce = die[e].void_nonce
     & f != F_SHARE then
    return;
  endif;

  switch f
  case F_CLAIM:
    switch die[e].st
    case LISTEN, CONTEND:
      follow_nonce(e, nonce);
    case FOLLOW, RINGED:
      if lower(nonce, e) then follow_nonce(e, nonce); endif;
    case READY:
      if lower(nonce, e) then follow_nonce(e, nonce);
      elsif leads(e) then die[e].pend[F_ENUM] := true;
      endif;
    case STARTER:
      if nonce = own_nonce(e) then start_void(e);
      elsif lower(nonce, e) then follow_nonce(e, nonce);
      else die[e].pend[F_CLAIM] := true;
      endif;
    case RUN, JOIN:
    endswitch;

  case F_ANNOUNCE:
    switch die[e].st
    case LISTEN:
      go_join(e);
    case CONTEND:
      follow_nonce(e, nonce);
    case FOLLOW, RINGED, READY:
      if leads(e) & nonce = die[e].follow & (die[s].idx = 0 | die[e].announced[die[s].idx]) then
        start_void(e);
      elsif (die[e].st = RINGED | die[e].st = READY & !leads(e)) & nonce = die[e].follow
            & die[s].idx = die[e].idx then
        send_void(e);
      elsif lower(nonce, e) then follow_nonce(e, nonce);
      endif;
    case STARTER:
      if nonce = own_nonce(e) & (die[s].idx = 0 | die[e].announced[die[s].idx]) then
        start_void(e);
      elsif nonce = own_nonce(e) then
        die[e].announced[die[s].idx] := true;
        die[e].ends[die[s].idx] := die[s].last_phase;
      elsif lower(nonce, e) then
        follow_nonce(e, nonce);
      else
        die[e].pend[F_CLAIM] := true;
      endif;
    case RUN, JOIN:
    endswitch;

  case F_ENUM:
    switch die[e].st
    case LISTEN, CONTEND:
      go_join(e);
    case FOLLOW, RINGED, READY:
      if leads(e) & nonce = die[e].follow then
        start_void(e);
      elsif nonce = die[e].follow then
        if die[e].st != FOLLOW & die[e].idx < die[s].d then
          die[e].st := READY;
          die[e].d := die[s].d;
          die[e].n := die[s].n;
        else
          follow_nonce(e, nonce);
          die[e].excluded := true;
        endif;
      elsif lower(nonce, e) then
        go_join(e);
      elsif leads(e) then
        die[e].pend[F_ENUM] := true;
      endif;
    case STARTER:
      if nonce = own_nonce(e) then start_void(e);
      elsif lower(nonce, e) then go_join(e);
      else die[e].pend[F_CLAIM] := true;
      endif;
    case RUN, JOIN:
    endswitch;

  case F_VOID:
    switch die[e].st
    case FOLLOW, RINGED, STARTER, READY:
      if nonce = die[e].follow then void_die(e, nonce); endif;
    case LISTEN, CONTEND, RUN, JOIN:
    endswitch;

  case F_START:
    switch die[e].st
    case READY:
      if leads(e) & nonce = die[e].follow then
        start_void(e);
      elsif nonce = die[e].follow & die[e].idx < die[s].d then
        die[e].st := RUN;
        die[e].d := die[s].d;
        die[e].n := die[s].n;
      else
        go_join(e);
      endif;
    case LISTEN, CONTEND, FOLLOW, RINGED, STARTER:
      go_join(e);
    case RUN, JOIN:
    endswitch;

  case F_SHARE:
    switch die[e].st
    case READY:
      if die[e].idx != 0 then go_join(e); endif;
    case LISTEN, CONTEND, FOLLOW, RINGED, STARTER:
      go_join(e);
    case RUN, JOIN:
    endswitch;
  endswitch;
end;

-- Own frame delivered to the sender.
procedure own(e: die_t; f: frame_t);
begin
  die[e].pend[f] := false;
  switch f
  case F_CLAIM:
    if die[e].st = CONTEND then
      die[e].st := STARTER;
      die[e].follow := own_nonce(e);
      die[e].excluded := false;
      die[e].voided := false;
      die[e].idx := 0;
      die[e].last_phase := live(e);
      for i: die_t do die[e].announced[i] := false; endfor;
      die[e].ends[0] := live(e);
      die[e].pend[F_ANNOUNCE] := true;
      ring[next_die(e)].valid := true;
      ring[next_die(e)].count := 1;
      ring[next_die(e)].phases := live(e);
      ring[next_die(e)].nonce := own_nonce(e);
    endif;
  case F_START:
    die[e].st := RUN;
  case F_VOID:
    void_die(e, die[e].void_nonce);
    merged_enum := false;
  case F_ANNOUNCE, F_ENUM, F_SHARE:
  endswitch;
end;

-- STARTSTATE

ruleset s: count_t; tw: boolean do
startstate "reset release"
  for e: die_t do
    clear_die(e);
    undefine ring[e];
    ring[e].valid := false;
  endfor;
  stuck := s;
  loss_one := 1;
  dup := 1;
  -- A twin start takes no die reset, because a reset die keeps its nonce
  -- here and would be a third starter of the same nonce.
  if tw then resets := 0; else resets := 1; endif;
  twins := tw;
  for e: die_t do folded[e] := false; fresh[e] := false; endfor;
  merged_enum := false;
endstartstate;
endruleset;

-- DIE RULES

ruleset e: die_t do

  rule "listen window quiet"
    bus_quiet() & ring_quiet() & die[e].st = LISTEN & forall i: die_t do die[i].st != RUN endforall
  ==>
    if folded[e] then fresh[e] := true; endif;
    die[e].voided := false;
    die[e].st := CONTEND;
    die[e].pend[F_CLAIM] := true;
  endrule;

  rule "ring timeout"
    bus_quiet() & die[e].st = STARTER
    & forall i: die_t do !(ring[i].valid & ring[i].nonce = own_nonce(e)) endforall
  ==>
    send_enum(e);
  endrule;

  -- A follower whose starter has gone quiet listens again.
  rule "enumeration timeout"
    bus_quiet() & (die[e].st = FOLLOW | die[e].st = RINGED | die[e].st = READY & !leads(e))
    & !starter_alive(die[e].follow)
  ==>
    clear_die(e);
  endrule;

  rule "charge done"
    bus_quiet() & die[e].st = READY & die[e].idx = 0 & die[e].follow = own_nonce(e)
    & !die[e].charged & !die[e].pend[F_ENUM]
  ==>
    die[e].charged := true;
    die[e].pend[F_START] := true;
  endrule;

  rule "share interval"
    die[e].st = RUN & !die[e].pend[F_SHARE]
    & exists i: die_t do !((die[i].st = RUN | die[i].st = JOIN)) endexists
  ==>
    die[e].pend[F_SHARE] := true;
  endrule;

  -- charge guard, the left-out die joins once the bus is quiet
  rule "excluded join"
    bus_quiet() & die[e].st = FOLLOW & die[e].excluded
  ==>
    go_join(e);
  endrule;

  rule "die reset"
    resets > 0 & die[e].st != LISTEN
  ==>
    resets := resets - 1;
    clear_die(e);
  endrule;

  -- RING DELIVERY
  rule "ring frame"
    ring[e].valid
  ==>
    var t: token_t;
  begin
    t := ring[e];
    undefine ring[e];
    ring[e].valid := false;
    if stuck != e then receive_token(e, t); endif;
  endrule;

  -- BUS
  -- Any die holding a request can win the next frame, which covers every
  -- arbitration outcome. The frame reaches every other die except at most
  -- one, and the sender either sees it delivered or retries.
  ruleset f: frame_t; miss: count_t; retry: boolean do
    rule "bus frame"
      die[e].pend[f] & miss != e
      & (miss = DIES | loss_one > 0) & (!retry | dup > 0)
    ==>
      if miss != DIES then loss_one := loss_one - 1; endif;
      if retry then dup := dup - 1; endif;
      for r: die_t do
        if r != e & r != miss then receive(r, f, e); endif;
      endfor;
      if !retry then own(e, f); endif;
    endrule;
  endruleset;

endruleset;

-- Twins share reset release and pool, so they leave LISTEN together.
rule "twin listen window"
  twins & !folded[0] & !folded[2] & bus_quiet() & ring_quiet() & die[0].st = LISTEN & die[2].st = LISTEN
  & forall i: die_t do die[i].st != RUN endforall
==>
  die[0].st := CONTEND;
  die[0].pend[F_CLAIM] := true;
  die[2].st := CONTEND;
  die[2].pend[F_CLAIM] := true;
endrule;

-- Equal frames of the twins, sent together, are one frame on the line and
-- own at both.
ruleset f: frame_t do
  rule "twin frame"
    twins & !fresh[0] & !fresh[2] & f != F_SHARE & die[0].pend[f] & die[2].pend[f]
    & (f = F_CLAIM & die[0].st = CONTEND & die[2].st = CONTEND
       | f = F_VOID & die[0].void_nonce = die[2].void_nonce
       | (f = F_ANNOUNCE | f = F_ENUM | f = F_START) & die[0].follow = die[2].follow
         & (f = F_ANNOUNCE & die[0].idx = die[2].idx & die[0].last_phase = die[2].last_phase
            | f != F_ANNOUNCE & die[0].d = die[2].d & die[0].n = die[2].n))
  ==>
    if f = F_ENUM then merged_enum := true; endif;
    receive(1, f, 0);
    own(0, f);
    own(2, f);
  endrule;
endruleset;

rule "finished"
  forall i: die_t do (die[i].st = RUN | die[i].st = JOIN) endforall
  & forall i: die_t do forall f: frame_t do !die[i].pend[f] endforall endforall
==>
endrule;

-- INVARIANTS

-- Twins whose ENUMs were one frame reach RUN as one stack seen twice, and the
-- run-time own-index rule parts them. Every other path must void.
invariant "unique indices"
  forall a: die_t do forall b: die_t do
    a != b & die[a].st = RUN & die[b].st = RUN & !merged_enum -> die[a].idx != die[b].idx
  endforall endforall;

invariant "agreement on D and N"
  forall a: die_t do forall b: die_t do
    die[a].st = RUN & die[b].st = RUN -> die[a].d = die[b].d & die[a].n = die[b].n
  endforall endforall;

invariant "index inside D"
  forall a: die_t do die[a].st = RUN -> die[a].idx < die[a].d endforall;

invariant "one leader"
  forall a: die_t do forall b: die_t do
    a != b & die[a].st = RUN & die[b].st = RUN & !merged_enum -> !(die[a].idx = 0 & die[b].idx = 0)
  endforall endforall;

liveness "enumeration finishes"
  exists i: die_t do die[i].st = RUN endexists
  & forall i: die_t do (die[i].st = RUN | die[i].st = JOIN) endforall;
