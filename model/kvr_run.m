-- Running three-die stack: heartbeats, commits, join, re-election and line faults.

const
  DIES: 3;
  EPOCH_MAX: 3;

type
  die_t: 0..DIES-1;
  epoch_t: 0..EPOCH_MAX;
  table_t: 0..EPOCH_MAX+1;       -- EPOCH_MAX+1 is a table built from stale data
  miss_t: 0..3;
  state_t: enum { RUN, JOIN, LOCKED };
  frame_t: enum { F_CONFIG, F_ACK, F_GO, F_LEADER_CLAIM, F_JOIN, F_TABLE, F_REPORT };
  map_t: array[die_t] of boolean;

  config_t: record
    epoch: epoch_t;
    leader: die_t;
    members: map_t;
    table: table_t;              -- charge-time table and live map in use
    base: table_t;               -- table the commit was built from
  end;

  die_rec: record
    st: state_t;
    on: boolean;                 -- phases switching in their slots
    leader: die_t;
    active: config_t;
    held: config_t;              -- CONFIG received, waiting for GO
    go: boolean;
    ack_epoch: epoch_t;          -- epoch and leader named by the pending ACK
    ack_leader: die_t;
    table: table_t;              -- table version held
    miss_leader: miss_t;
    candidate: boolean;          -- own LEADER_CLAIM delivered, window open
    quiet: 0..2;                 -- intervals with no frame heard
    pend: array[frame_t] of boolean;
    -- leader only
    next: config_t;              -- commit in progress
    acked: map_t;
    miss: array[die_t] of miss_t;
    joiner: die_t;
    report: boolean;
  end;

var
  die: array[die_t] of die_rec;
  deaf: 0..DIES;                 -- die whose DATA pin is open, DIES for none
  sync_lost: boolean;
  loss_one: 0..1;
  resets: 0..1;

-- HELPERS

function leads(e: die_t): boolean;
begin
  return die[e].st = RUN & die[e].leader = e;
end;

function hears(e: die_t): boolean;
begin
  return deaf != e;
end;

procedure tri_state(e: die_t);
begin
  die[e].on := false;
end;

procedure clear_leader_fields(e: die_t);
begin
  die[e].pend[F_CONFIG] := false;
  die[e].pend[F_GO] := false;
  die[e].pend[F_TABLE] := false;
  undefine die[e].next;
  undefine die[e].acked;
  undefine die[e].miss;
  undefine die[e].joiner;
  undefine die[e].report;
end;

procedure become_leader(e: die_t);
begin
  die[e].leader := e;
  die[e].acked := die[e].active.members;
  for i: die_t do die[e].miss[i] := 0; endfor;
  undefine die[e].next;
  undefine die[e].joiner;
  die[e].report := false;
end;

function committing(e: die_t): boolean;
begin
  return !isundefined(die[e].next.epoch);
end;

-- The leader prepares a new configuration and collects ACKs before GO.
procedure start_commit(e: die_t; members: map_t);
begin
  -- A replaced commit never lends its epoch to the new configuration.
  if committing(e) then
    die[e].next.epoch := die[e].next.epoch + 1;
  else
    die[e].next.epoch := die[e].active.epoch + 1;
  endif;
  die[e].next.leader := e;
  die[e].next.members := members;
  if !isundefined(die[e].joiner) & !die[e].report then
    die[e].next.members[die[e].joiner] := false;   -- joining die waits for its own commit
  endif;
  die[e].next.base := die[e].active.table;
  if members = die[e].active.members then
    die[e].next.table := die[e].active.table;
  else
    die[e].next.table := die[e].next.epoch;
  endif;
  for i: die_t do die[e].acked[i] := (i = e) | !members[i]; endfor;
  die[e].pend[F_CONFIG] := true;
end;

-- The claim window outlasts the frames already requested on the bus.
function bus_quiet(): boolean;
begin
  return forall i: die_t do forall f: frame_t do !die[i].pend[f] | !hears(i) endforall endforall;
end;

-- RECEIVE

procedure receive(e: die_t; f: frame_t; s: die_t);
begin
  die[e].quiet := 0;
  if die[e].st = RUN then
    if s = die[e].leader then die[e].miss_leader := 0; endif;
  endif;

  switch die[e].st
  case JOIN:
    switch f
    case F_TABLE:
      if !isundefined(die[s].joiner) & die[s].joiner = e then
        die[e].table := die[s].active.table;
        die[e].st := LOCKED;
        die[e].leader := s;
        die[e].pend[F_JOIN] := false;
        die[e].pend[F_REPORT] := true;
      endif;
    case F_CONFIG, F_ACK, F_GO, F_LEADER_CLAIM, F_JOIN, F_REPORT:
    endswitch;

  case LOCKED:
    switch f
    case F_TABLE:
      if !isundefined(die[s].joiner) & die[s].joiner = e then
        die[e].table := die[s].active.table;
        die[e].pend[F_REPORT] := true;
      endif;
    case F_CONFIG:
      if die[s].next.members[e] & !die[e].go & die[e].table != die[s].next.base then
        die[e].st := JOIN;             -- table checksum differs, fetch it again
        undefine die[e].held;
        die[e].pend[F_REPORT] := false;
        die[e].pend[F_JOIN] := true;
      elsif die[s].next.members[e] & !die[e].go then
        die[e].held := die[s].next;
        die[e].go := false;
        die[e].ack_epoch := die[s].next.epoch;
        die[e].ack_leader := s;
        die[e].pend[F_ACK] := true;
      endif;
    case F_GO:
      if !isundefined(die[e].held.epoch) & !isundefined(die[s].next.epoch) then
        if die[e].held.epoch = die[s].next.epoch & die[e].held.leader = s then
          die[e].go := true;
        endif;
      endif;
    case F_ACK, F_LEADER_CLAIM, F_JOIN, F_REPORT:
    endswitch;

  case RUN:
    switch f
    case F_CONFIG:
      if leads(e) & s > e then
        die[e].pend[F_LEADER_CLAIM] := true;
      elsif die[s].next.epoch > die[e].active.epoch & !die[e].go then
        if die[s].next.members[e] then
          if leads(e) then clear_leader_fields(e); endif;
          die[e].leader := s;
          die[e].candidate := false;
          die[e].pend[F_LEADER_CLAIM] := false;
          die[e].miss_leader := 0;
          die[e].held := die[s].next;
          die[e].go := false;
          die[e].ack_epoch := die[s].next.epoch;
          die[e].ack_leader := s;
        die[e].ack_leader := s;
          die[e].pend[F_ACK] := true;
        else
          tri_state(e);              -- dropped, so it rejoins
          die[e].st := JOIN;
          die[e].pend[F_JOIN] := true;
        endif;
      endif;
    case F_GO:
      if !isundefined(die[e].held.epoch) & !isundefined(die[s].next.epoch) then
        if die[e].held.epoch = die[s].next.epoch & die[e].held.leader = s then
          die[e].go := true;
        endif;
      endif;
    case F_ACK:
      if leads(e) & committing(e) & die[s].ack_epoch = die[e].next.epoch & die[s].ack_leader = e then
        die[e].acked[s] := true;
      endif;
    case F_LEADER_CLAIM:
      if die[e].miss_leader = 3 | die[e].candidate | leads(e) then
        if s < e then
          if leads(e) then clear_leader_fields(e); endif;
          die[e].leader := s;
          die[e].candidate := false;
          die[e].pend[F_LEADER_CLAIM] := false;
          die[e].miss_leader := 0;
        elsif die[e].candidate | leads(e) then
          die[e].pend[F_LEADER_CLAIM] := true;
        endif;
      endif;
    case F_JOIN:
      if leads(e) & isundefined(die[e].joiner) then
        die[e].joiner := s;
        die[e].report := false;
        die[e].pend[F_TABLE] := true;
        -- A commit in progress that still counts the joining die is replaced.
        if committing(e) then
          if die[e].next.members[s] & !die[e].go & die[e].next.epoch < EPOCH_MAX then
            start_commit(e, die[e].next.members);
          endif;
        endif;
      endif;
    case F_REPORT:
      if leads(e) & !isundefined(die[e].joiner) & die[e].joiner = s then
        if die[s].table = die[e].active.table then
          die[e].report := true;
        else
          die[e].pend[F_TABLE] := true;
        endif;
      endif;
    case F_TABLE:
    endswitch;
  endswitch;
end;

procedure own(e: die_t; f: frame_t);
begin
  die[e].pend[f] := false;
  if f = F_ACK then undefine die[e].ack_epoch; undefine die[e].ack_leader; endif;
  if f = F_LEADER_CLAIM & !leads(e) then
    die[e].candidate := true;
  endif;
end;

-- STARTSTATE

startstate "stack running"
  for e: die_t do
    undefine die[e];
    die[e].st := RUN;
    die[e].on := true;
    die[e].leader := 0;
    die[e].active.epoch := 0;
    die[e].active.leader := 0;
    for i: die_t do die[e].active.members[i] := true; endfor;
    die[e].active.table := 0;
    die[e].active.base := 0;
    die[e].table := 0;
    die[e].go := false;
    die[e].miss_leader := 0;
    die[e].candidate := false;
    die[e].quiet := 0;
    for f: frame_t do die[e].pend[f] := false; endfor;
  endfor;
  become_leader(0);
  deaf := DIES;
  sync_lost := false;
  loss_one := 1;
  resets := 1;
endstartstate;

-- FAULTS

ruleset e: die_t do
  rule "DATA pin opens"
    deaf = DIES & resets > 0
  ==>
    deaf := e;
    resets := 0;
  endrule;

  rule "die reset"
    resets > 0 & die[e].st = RUN
  ==>
    resets := 0;
    undefine die[e];
    die[e].st := JOIN;
    die[e].on := false;
    die[e].go := false;
    die[e].miss_leader := 0;
    die[e].candidate := false;
    die[e].quiet := 0;
    for f: frame_t do die[e].pend[f] := false; endfor;
    die[e].pend[F_JOIN] := true;
  endrule;
endruleset;

-- Fallback timing keeps every die switching. The leader brings the stack
-- back to leader SYNC with an ordinary commit.
rule "SYNC line fails"
  !sync_lost
==>
  sync_lost := true;
endrule;

-- SHARE INTERVAL
-- Every running die with a working DATA pin sends SHARE once an interval.

rule "share interval"
  true
==>
  for r: die_t do
    if hears(r) then
        for s: die_t do
          if s != r & die[s].st != JOIN & hears(s) then
            die[r].quiet := 0;
            if die[r].st = RUN then
              if s = die[r].leader then die[r].miss_leader := 0; endif;
              if die[s].st = RUN then
                if die[s].active.epoch > die[r].active.epoch then tri_state(r); endif;
              endif;
            endif;
            if leads(r) then die[r].miss[s] := 0; endif;
          endif;
        endfor;
    endif;
  endfor;

  for r: die_t do
    if !hears(r) & die[r].quiet < 2 then die[r].quiet := die[r].quiet + 1; endif;
    if die[r].quiet = 2 then tri_state(r); endif;
    if die[r].st = RUN & !leads(r) then
      if !(die[die[r].leader].st = RUN & hears(die[r].leader)) | !hears(r) then
        if die[r].miss_leader < 3 then die[r].miss_leader := die[r].miss_leader + 1; endif;
      endif;
    endif;
    if leads(r) then
      for s: die_t do
        if s != r & (die[s].st = JOIN | !hears(s) | !hears(r)) & die[r].miss[s] < 3 then
          die[r].miss[s] := die[r].miss[s] + 1;
        endif;
      endfor;
    endif;
  endfor;
endrule;

-- LEADER AND FOLLOWER DECISIONS

ruleset e: die_t do

  rule "leader lost"
    die[e].st = RUN & !leads(e) & die[e].miss_leader = 3 & !die[e].candidate
    & !die[e].pend[F_LEADER_CLAIM]
  ==>
    die[e].pend[F_LEADER_CLAIM] := true;
  endrule;

  rule "claim window ends"
    bus_quiet() & die[e].candidate & die[e].st = RUN
  ==>
    die[e].candidate := false;
    die[e].miss_leader := 0;
    become_leader(e);
  endrule;

  -- A commit drops exactly the members whose heartbeats stopped.
  rule "drop silent die"
    (isundefined(die[e].held.epoch) | committing(e)) & leads(e) & exists s: die_t do s != e & die[e].active.members[s] & die[e].miss[s] = 3 endexists
    & (!committing(e) | exists s: die_t do s != e & die[e].next.members[s] & die[e].miss[s] = 3 endexists)
    & (committing(e) -> die[e].next.epoch < EPOCH_MAX & !die[e].go)
    & die[e].active.epoch < EPOCH_MAX
  ==>
    var members: map_t;
  begin
    for s: die_t do
      members[s] := die[e].active.members[s] & (s = e | die[e].miss[s] < 3);
    endfor;
    start_commit(e, members);
  endrule;

  rule "add joiner"
    (isundefined(die[e].held.epoch) | committing(e)) & leads(e) & !committing(e) & !isundefined(die[e].joiner) & die[e].report
    & die[e].active.epoch < EPOCH_MAX
  ==>
    var members: map_t;
  begin
    members := die[e].active.members;
    members[die[e].joiner] := true;
    start_commit(e, members);
  endrule;

  rule "re-slot or SYNC mode change"
    (isundefined(die[e].held.epoch) | committing(e)) & leads(e) & !committing(e) & die[e].active.epoch < EPOCH_MAX
  ==>
    start_commit(e, die[e].active.members);
  endrule;

  rule "all acknowledged"
    leads(e) & committing(e) & !die[e].pend[F_CONFIG] & !die[e].pend[F_GO] & !die[e].go
    & forall i: die_t do die[e].acked[i] endforall
  ==>
    die[e].held := die[e].next;
    die[e].go := true;
    die[e].pend[F_GO] := true;
  endrule;

  rule "ACK missing, repeat CONFIG"
    leads(e) & committing(e) & !die[e].pend[F_CONFIG] & !die[e].go
    & exists i: die_t do !die[e].acked[i] endexists
  ==>
    die[e].pend[F_CONFIG] := true;
  endrule;

  -- FRAME F
  -- Frame F of a configuration passes for every die at once. Dies holding
  -- its GO switch, dies holding only its CONFIG tri-state. A leader that is
  -- still collecting ACKs replaces the commit before its F.
  ruleset ep: epoch_t do
    rule "activation frame"
      exists i: die_t do
        !isundefined(die[i].held.epoch) & die[i].held.epoch = ep & die[i].held.leader = e
      endexists
      & !(hears(e) & leads(e) & committing(e) & die[e].next.epoch = ep
           & (!die[e].go | die[e].pend[F_GO]))
    ==>
      for i: die_t do
        if !isundefined(die[i].held.epoch) then
          if die[i].held.epoch = ep & die[i].held.leader = e then
            if die[i].go & die[i].st != JOIN then
              if die[i].st = LOCKED & die[i].table != die[i].held.base then
                die[i].held.table := EPOCH_MAX+1;
              endif;
              die[i].active := die[i].held;
              die[i].table := die[i].held.table;
              die[i].st := RUN;
              die[i].on := die[i].quiet < 2;
            else
              tri_state(i);
            endif;
            undefine die[i].held;
            die[i].go := false;
          endif;
        endif;
      endfor;
      if leads(e) & committing(e) then
        if die[e].next.epoch = ep then
          if !isundefined(die[e].joiner) then
            if die[e].report & die[e].active.members[die[e].joiner] then
              die[e].miss[die[e].joiner] := 0;
              undefine die[e].joiner;
              die[e].report := false;
              die[e].pend[F_TABLE] := false;
            endif;
          endif;
          if !isundefined(die[e].joiner) & die[e].active.table != die[e].next.base then
            die[e].report := false;
            die[e].pend[F_TABLE] := true;
          endif;
          undefine die[e].next;
        endif;
      endif;
    endrule;
  endruleset;

  -- A tri-stated member of the active configuration turns on again at the
  -- next frame start once it holds that configuration.
  rule "resume"
    die[e].st = RUN & !die[e].on & hears(e) & die[e].active.members[e]
    & forall i: die_t do
        die[i].st = RUN & die[i].on -> die[i].active = die[e].active
      endforall
  ==>
    die[e].on := true;
  endrule;

  -- BUS
  ruleset f: frame_t; miss: 0..DIES do
    rule "bus frame"
      die[e].pend[f] & hears(e) & miss != e & (miss = DIES | loss_one > 0)
    ==>
      if miss != DIES then loss_one := loss_one - 1; endif;
      for r: die_t do
        if r != e & r != miss & hears(r) then receive(r, f, e); endif;
      endfor;
      own(e, f);
    endrule;
  endruleset;

endruleset;

-- INVARIANTS

-- Equal configurations give equal slot maps, so two switching dies on
-- different configurations are the slot collision.
invariant "no two phases in one slot"
  forall a: die_t do forall b: die_t do
    die[a].on & die[b].on -> die[a].active = die[b].active
  endforall endforall;

invariant "switching dies are members"
  forall a: die_t do die[a].on -> die[a].active.members[a] endforall;

-- The epoch count is bounded, so a run that has used every epoch is let off.
liveness "one leader agreed"
  (exists a: die_t do die[a].st = RUN & die[a].active.epoch = EPOCH_MAX endexists) |
  exists l: die_t do forall a: die_t do
    die[a].st = RUN & hears(a) & die[a].on -> die[a].leader = l & (a = l -> leads(a))
  endforall endexists;

invariant "healthy leader kept"
  forall a: die_t do
    die[a].st = RUN & hears(a) & die[0].st = RUN & hears(0) -> die[a].leader = 0
  endforall;
