-- Running three-die stack: heartbeats, commits, join, re-election, OC removal and line faults.

const
  DIES: 3;
  EPOCH_MAX: 2;
  STALE: (EPOCH_MAX + 1) * DIES;  -- table built from data the commit did not name

type
  die_t: 0..DIES-1;              -- die number, and the index range
  epoch_t: 0..EPOCH_MAX;
  version_t: 0..STALE;           -- epoch x DIES + leader of the commit that built it
  miss_t: 0..3;
  wait_t: 0..3;
  count_t: 0..1;                 -- active count A, 0 for every live phase
  key_t: 0..1;                   -- nonce[7:1] of a JOIN, attempt count included
  id_t: 0..3;                    -- nonce[7:0], key and selector
  state_t: enum { RUN, JOIN, GRANTED };
  frame_t: enum { F_ACTIVE, F_CONFIG, F_ACK, F_GO, F_LEADER_CLAIM, F_JOIN,
                  F_GRANT, F_TABLE, F_REPORT, F_FAULT };
  map_t: array[die_t] of boolean;

  table_t: record
    version: version_t;
    cut: boolean;                -- the OC phase is marked absent
  end;

  config_t: record
    epoch: epoch_t;
    leader: die_t;
    members: map_t;
    count: count_t;
    table: table_t;              -- charge-time table and live map in use
    base: table_t;               -- table the commit was built from
  end;

  active_t: record               -- last ACTIVE heard
    epoch: epoch_t;
    leader: die_t;
    count: count_t;
  end;

  die_rec: record
    st: state_t;
    on: boolean;                 -- phases switching in their slots
    idx: die_t;                  -- kept through JOIN when known
    known: boolean;              -- nonce bit 27
    leader: die_t;
    active: config_t;
    held: config_t;              -- CONFIG taken, waiting for GO
    go: boolean;
    heard: active_t;
    ack_epoch: epoch_t;          -- epoch and leader named by the pending ACK
    ack_leader: die_t;
    table: table_t;
    miss_leader: miss_t;
    candidate: boolean;          -- own LEADER_CLAIM delivered, window open
    quiet: 0..3;                 -- intervals without an own frame read back
    top: epoch_t;                -- newest epoch used or heard
    back: boolean;               -- leader back from deafness, joins at its first read-back
    frame_ok: boolean;           -- frame number equals the leader's
    fault: boolean;              -- own phase latched OC
    pend: array[frame_t] of boolean;
    -- joiner
    wait: wait_t;
    key: key_t;                  -- of the JOIN pending or last delivered
    high: boolean;               -- selector, set after the first GRANT
    low_ok: boolean;             -- first GRANT answered our own JOIN
    grant: die_t;                -- index and leader of the first GRANT
    grant_leader: die_t;
    seen: array[id_t] of boolean;  -- JOIN ids of others heard this interval
    -- leader
    next: config_t;              -- commit in progress
    acked: map_t;
    miss: array[die_t] of miss_t;
    joiner: die_t;               -- die number stands for the joiner's nonce
    join_index: die_t;
    join_key: key_t;             -- JOIN answered by the pending GRANT
    join_high: boolean;
    tabled: boolean;             -- second GRANT delivered
    report: boolean;
  end;

var
  die: array[die_t] of die_rec;
  deaf: 0..DIES;                 -- die whose DATA pin is open, DIES for none
  leader_hurt: boolean;          -- die 0 was reset or went deaf
  loss_one: 0..1;
  loss_elect: 0..1;              -- one more loss while a leader is being elected
  faults: 0..1;                  -- reset or open DATA pin
  closes: 0..1;                  -- the open pin of a deaf leader may close once
  oc_left: 0..1;
  reslots: boolean;              -- re-slot commits allowed
  sheds: boolean;                -- shed commits allowed
  order_err: boolean;            -- a die switched to an epoch not above its own

-- HELPERS

function leads(e: die_t): boolean;
begin
  return die[e].st = RUN & die[e].leader = die[e].idx;
end;

function hears(e: die_t): boolean;
begin
  return deaf != e;
end;

function join_id(e: die_t): id_t;
begin
  if die[e].high then return die[e].key * 2 + 1; endif;
  return die[e].key * 2;
end;

-- The leader's held heartbeat can leave two intervals between read-backs.
function deaf_limit(e: die_t): 2..3;
begin
  if leads(e) then return 3; endif;
  return 2;
end;

procedure hear_epoch(e: die_t; ep: epoch_t);
begin
  if ep > die[e].top then die[e].top := ep; endif;
end;

function committing(e: die_t): boolean;
begin
  return !isundefined(die[e].next.epoch);
end;

procedure tri_state(e: die_t);
begin
  die[e].on := false;
end;

procedure clear_leader_fields(e: die_t);
begin
  die[e].back := false;
  die[e].pend[F_ACTIVE] := false;
  die[e].pend[F_CONFIG] := false;
  die[e].pend[F_GO] := false;
  die[e].pend[F_TABLE] := false;
  die[e].pend[F_GRANT] := false;
  undefine die[e].next;
  undefine die[e].acked;
  undefine die[e].miss;
  undefine die[e].joiner;
  undefine die[e].join_index;
  undefine die[e].join_key;
  undefine die[e].join_high;
  undefine die[e].tabled;
  undefine die[e].report;
end;

procedure become_leader(e: die_t);
begin
  die[e].leader := die[e].idx;
  undefine die[e].acked;
  for i: die_t do die[e].miss[i] := 0; endfor;
  undefine die[e].next;
  undefine die[e].joiner;
  die[e].tabled := false;
  die[e].report := false;
end;

procedure clear_join_fields(e: die_t);
begin
  undefine die[e].key;
  die[e].high := false;
  undefine die[e].low_ok;
  undefine die[e].grant;
  undefine die[e].grant_leader;
end;

-- A die that leaves RUN or its grant tri-states and asks again after three
-- intervals under a new nonce.
procedure enter_join(e: die_t; known: boolean);
begin
  tri_state(e);
  if leads(e) then clear_leader_fields(e); endif;
  die[e].st := JOIN;
  die[e].known := known;
  if !known then undefine die[e].idx; endif;
  undefine die[e].leader;
  undefine die[e].active;
  undefine die[e].held;
  die[e].go := false;
  undefine die[e].heard;
  undefine die[e].ack_epoch;
  undefine die[e].ack_leader;
  die[e].candidate := false;
  die[e].miss_leader := 0;
  die[e].frame_ok := false;
  for f: frame_t do die[e].pend[f] := false; endfor;
  die[e].wait := 3;
  clear_join_fields(e);
end;

-- The joiner keeps its nonce and starts again from the first JOIN.
procedure restart_join(e: die_t);
begin
  die[e].st := JOIN;
  undefine die[e].held;
  die[e].go := false;
  undefine die[e].heard;
  die[e].pend[F_ACK] := false;
  die[e].pend[F_REPORT] := false;
  die[e].high := false;
  die[e].key := 1 - die[e].key;
  die[e].pend[F_JOIN] := true;
end;

-- The leader prepares a new configuration and collects ACKs before GO.
procedure start_commit(e: die_t; members: map_t; count: count_t);
begin
  -- The next epoch after every epoch used or heard, so a replaced commit
  -- never lends its epoch to the new configuration.
  die[e].next.epoch := die[e].top + 1;
  die[e].top := die[e].next.epoch;
  die[e].next.leader := die[e].idx;
  die[e].next.members := members;
  if !isundefined(die[e].joiner) & !die[e].report then
    die[e].next.members[die[e].join_index] := false;   -- joining die waits for its own commit
  endif;
  die[e].next.count := count;
  die[e].next.base := die[e].table;
  if die[e].next.members = die[e].active.members & die[e].table = die[e].active.table then
    die[e].next.table := die[e].table;
  else
    die[e].next.table.version := die[e].next.epoch * DIES + die[e].idx;
    die[e].next.table.cut := die[e].table.cut;
  endif;
  for i: die_t do
    die[e].acked[i] := (i = die[e].idx) | !die[e].next.members[i];
  endfor;
  die[e].pend[F_CONFIG] := false;
  die[e].pend[F_ACTIVE] := true;
end;

function has_index(i: die_t; r: die_t): boolean;
begin
  return exists s: die_t do
    s != r & die[s].st = RUN & hears(s) & die[s].idx = i
  endexists;
end;

function electing(): boolean;
begin
  return exists i: die_t do
    die[i].st = RUN & (die[i].candidate | die[i].pend[F_LEADER_CLAIM] | die[i].miss_leader = 3)
  endexists;
end;

function indexed(f: frame_t): boolean;
begin
  return f = F_ACTIVE | f = F_CONFIG | f = F_GO | f = F_ACK | f = F_LEADER_CLAIM;
end;

function election_frame(f: frame_t): boolean;
begin
  return f = F_LEADER_CLAIM | f = F_ACTIVE | f = F_CONFIG;
end;

-- Long timers outlast the frames already requested on the bus.
function bus_quiet(): boolean;
begin
  return forall i: die_t do forall f: frame_t do !die[i].pend[f] | !hears(i) endforall endforall;
end;

-- RECEIVE

procedure take_grant(e: die_t; s: die_t);
var
  si: die_t;
begin
  si := die[s].idx;
  if die[s].join_key = die[e].key & die[s].join_high = die[e].high then
    if !die[e].high then
      die[e].grant := die[s].join_index;
      die[e].grant_leader := si;
      die[e].low_ok := die[s].joiner = e;
      die[e].high := true;
      die[e].key := 1 - die[e].key;
      die[e].pend[F_JOIN] := true;
    elsif die[s].join_index = die[e].grant & si = die[e].grant_leader then
      die[e].st := GRANTED;
      die[e].idx := die[e].grant;
      die[e].leader := si;
      hear_epoch(e, die[s].active.epoch);
      die[e].frame_ok := die[e].low_ok & die[s].joiner = e;
      die[e].pend[F_JOIN] := false;
      undefine die[e].heard;
    else
      die[e].high := false;
      die[e].key := 1 - die[e].key;
      die[e].pend[F_JOIN] := true;
    endif;
  endif;
end;

procedure abandon_join(e: die_t);
begin
  undefine die[e].joiner;
  undefine die[e].join_index;
  undefine die[e].join_key;
  undefine die[e].join_high;
  die[e].tabled := false;
  die[e].report := false;
  die[e].pend[F_TABLE] := false;
  die[e].pend[F_GRANT] := false;
end;

procedure leader_join(e: die_t; s: die_t);
var
  pick: 0..DIES;
begin
  -- A new joiner only from a first JOIN
  if isundefined(die[e].joiner) & !die[s].high
     & forall i: die_t do
         i != die[e].idx & die[e].active.members[i] -> die[e].miss[i] < 2
       endforall then
    pick := DIES;
    if die[s].known & !die[e].active.members[die[s].idx] then
      pick := die[s].idx;
    else
      for i: die_t do
        if pick = DIES & !die[e].active.members[i] then pick := i; endif;
      endfor;
    endif;
    if pick != DIES then
      die[e].joiner := s;
      die[e].join_index := pick;
      die[e].report := false;
      die[e].tabled := false;
      -- A commit in progress that still counts the joiner's index is replaced.
      if committing(e) then
        if die[e].next.members[pick] & !die[e].go & die[e].top < EPOCH_MAX & die[e].quiet < 2 then
          start_commit(e, die[e].next.members, die[e].next.count);
        endif;
      endif;
    endif;
  endif;
  if !isundefined(die[e].joiner) then
    if die[e].seen[join_id(s)] then
      -- Two joiners behind one nonce[7:0] this interval, so neither is answered.
      if die[e].joiner = s | !die[e].tabled & die[s].key = die[e].join_key & die[s].high = die[e].join_high then
        abandon_join(e);
      endif;
    elsif die[e].joiner = s then
      die[e].join_key := die[s].key;
      die[e].join_high := die[s].high;
      die[e].pend[F_GRANT] := true;
      if !die[s].high then
        die[e].tabled := false;
        die[e].report := false;
        die[e].pend[F_TABLE] := false;
      endif;
    elsif !die[e].tabled & die[s].key = die[e].join_key & die[s].high = die[e].join_high then
      abandon_join(e);
    endif;
  endif;
end;

procedure take_config(e: die_t; s: die_t);
var
  si: die_t;
begin
  si := die[s].idx;
  if die[e].st = GRANTED & si != die[e].leader then
    -- only the granting leader
  elsif die[e].st = RUN & (leads(e) | die[e].candidate) & si > die[e].idx & die[e].quiet < 2 then
    die[e].pend[F_LEADER_CLAIM] := true;
  elsif (isundefined(die[e].active.epoch) | die[s].next.epoch > die[e].active.epoch)
        & !die[e].go then
    if !die[s].next.members[die[e].idx] then
      if die[e].st = RUN then enter_join(e, true); endif;   -- dropped, so it rejoins
    elsif isundefined(die[e].table.version) | die[e].table != die[s].next.base then
      -- table checksum differs, fetch it again
      if die[e].st = RUN then enter_join(e, true); else restart_join(e); endif;
    else
      if die[e].st = RUN & si < die[e].idx then
        if leads(e) then clear_leader_fields(e); endif;
        die[e].leader := si;
        die[e].candidate := false;
        die[e].pend[F_LEADER_CLAIM] := false;
        die[e].miss_leader := 0;
      endif;
      if !isundefined(die[e].heard.epoch) then
        if die[e].heard.epoch = die[s].next.epoch & die[e].heard.leader = si then
          if leads(e) then clear_leader_fields(e); endif;
          die[e].leader := si;
          die[e].candidate := false;
          die[e].pend[F_LEADER_CLAIM] := false;
          die[e].miss_leader := 0;
          die[e].held := die[s].next;
          die[e].held.count := die[e].heard.count;
          die[e].ack_epoch := die[s].next.epoch;
          die[e].ack_leader := si;
          die[e].pend[F_ACK] := true;
        endif;
      endif;
    endif;
  endif;
end;

procedure receive(e: die_t; f: frame_t; s: die_t);
var
  si: die_t;
begin
  if die[s].st != JOIN then si := die[s].idx; endif;
  -- Every indexed frame is a heartbeat of its sender.
  if die[e].st = RUN & die[s].st = RUN & indexed(f) then
    if si = die[e].leader then die[e].miss_leader := 0; endif;
    if leads(e) then die[e].miss[si] := 0; endif;
  endif;

  switch f
  case F_JOIN:
    if leads(e) then
      leader_join(e, s);
      if isundefined(die[e].joiner) then
        die[e].seen[join_id(s)] := true;
      elsif die[e].joiner != s then
        die[e].seen[join_id(s)] := true;
      endif;
    elsif die[e].st = JOIN then
      die[e].seen[join_id(s)] := true;
    endif;

  case F_GRANT:
    if die[e].st = JOIN & !isundefined(die[e].key) & !die[e].pend[F_JOIN] then
      if !die[e].seen[join_id(e)] then
        take_grant(e, s);
      elsif die[s].join_key = die[e].key & die[s].join_high = die[e].high then
        -- It may answer another joiner's JOIN, so we draw a new nonce.
        clear_join_fields(e);
      endif;
    endif;

  case F_ACTIVE:
    if die[e].st != JOIN then
      hear_epoch(e, die[s].next.epoch);
      die[e].heard.epoch := die[s].next.epoch;
      die[e].heard.leader := si;
      die[e].heard.count := die[s].next.count;
    endif;

  case F_CONFIG:
    if die[e].st != JOIN then
      hear_epoch(e, die[s].next.epoch);
      take_config(e, s);
    endif;

  case F_GO:
    if die[e].st != JOIN & !isundefined(die[e].held.epoch) then
      if die[e].held.epoch = die[s].next.epoch & die[e].held.leader = si then
        die[e].go := true;
      endif;
    endif;

  case F_ACK:
    if die[e].st != JOIN then
      hear_epoch(e, die[s].ack_epoch);
      if !isundefined(die[s].active.epoch) then hear_epoch(e, die[s].active.epoch); endif;
    endif;
    if leads(e) & committing(e) then
      if die[s].ack_epoch = die[e].next.epoch & die[s].ack_leader = die[e].idx then
        die[e].acked[si] := true;
      endif;
    endif;

  case F_LEADER_CLAIM:
    if die[e].st = RUN then
      hear_epoch(e, die[s].top);
      if die[e].miss_leader = 3 | die[e].candidate | leads(e) | die[e].pend[F_LEADER_CLAIM] then
        if si < die[e].idx then
          if leads(e) then clear_leader_fields(e); endif;
          die[e].leader := si;
          die[e].candidate := false;
          die[e].pend[F_LEADER_CLAIM] := false;
          die[e].miss_leader := 0;
        elsif (die[e].candidate | leads(e)) & die[e].quiet < 2 then
          die[e].pend[F_LEADER_CLAIM] := true;
        endif;
      endif;
    endif;

  case F_TABLE:
    if die[e].st = GRANTED & si = die[e].leader then
      die[e].table := die[s].table;
      die[e].pend[F_REPORT] := true;
    elsif die[e].st = RUN then
      die[e].table := die[s].table;
    endif;

  case F_REPORT:
    if leads(e) & !isundefined(die[e].joiner) then
      if die[e].tabled & si = die[e].join_index then
        if die[s].table = die[e].table then
          die[e].report := true;
        else
          die[e].pend[F_TABLE] := true;
        endif;
      endif;
    endif;

  case F_FAULT:
    if die[e].st != JOIN & !isundefined(die[e].table.version) then
      die[e].table.cut := true;
    endif;
  endswitch;
end;

procedure own(e: die_t; f: frame_t);
begin
  die[e].pend[f] := false;
  die[e].quiet := 0;
  switch f
  case F_ACTIVE:
    die[e].pend[F_CONFIG] := true;
  case F_ACK:
    undefine die[e].ack_epoch;
    undefine die[e].ack_leader;
  case F_LEADER_CLAIM:
    if !leads(e) then die[e].candidate := true; endif;
  case F_GRANT:
    if die[e].join_high then
      die[e].tabled := true;
      die[e].report := false;
      die[e].pend[F_TABLE] := true;
    endif;
  case F_FAULT:
    if !isundefined(die[e].table.version) then die[e].table.cut := true; endif;
  else
  endswitch;
  if die[e].back then enter_join(e, true); endif;
end;

-- STARTSTATES

procedure run_die(e: die_t; members: map_t);
begin
  undefine die[e];
  die[e].st := RUN;
  die[e].on := true;
  die[e].idx := e;
  die[e].known := true;
  die[e].leader := 0;
  die[e].active.epoch := 0;
  die[e].active.leader := 0;
  die[e].active.members := members;
  die[e].active.count := 0;
  die[e].active.table.version := 0;
  die[e].active.table.cut := false;
  die[e].active.base := die[e].active.table;
  die[e].table := die[e].active.table;
  die[e].go := false;
  die[e].miss_leader := 0;
  die[e].candidate := false;
  die[e].quiet := 0;
  die[e].top := 0;
  die[e].back := false;
  die[e].frame_ok := true;
  die[e].fault := false;
  for f: frame_t do die[e].pend[f] := false; endfor;
  die[e].wait := 0;
  die[e].high := false;
  for i: id_t do die[e].seen[i] := false; endfor;
end;

procedure start_stack(members: map_t);
begin
  for e: die_t do run_die(e, members); endfor;
  become_leader(0);
  deaf := DIES;
  leader_hurt := false;
  loss_one := 1;
  loss_elect := 1;
  faults := 0;
  closes := 0;
  oc_left := 0;
  reslots := false;
  sheds := false;
  order_err := false;
end;

startstate "stack running"
  var all: map_t;
begin
  for e: die_t do all[e] := true; endfor;
  start_stack(all);
  faults := 1;
  closes := 1;
  reslots := true;
endstartstate;

startstate "shed and OC"
  var all: map_t;
begin
  for e: die_t do all[e] := true; endfor;
  start_stack(all);
  oc_left := 1;
  sheds := true;
endstartstate;

-- Dies 1 and 2 missed START and join the stack of die 0 together.
startstate "two joiners"
  var alone: map_t;
begin
  for e: die_t do alone[e] := e = 0; endfor;
  start_stack(alone);
  for e: die_t do
    if e != 0 then
      enter_join(e, false);
      undefine die[e].table;
      die[e].wait := 0;
    endif;
  endfor;
endstartstate;

-- FAULTS

ruleset e: die_t do
  rule "DATA pin opens"
    faults > 0
  ==>
    deaf := e;
    leader_hurt := e = 0;
    faults := 0;
  endrule;

  -- A leader that was deaf does not take the stack back. It leaves RUN at
  -- its first own frame read back, and that frame still reaches the others.
  rule "leader's DATA pin closes"
    closes > 0 & deaf = e & leads(e)
  ==>
    closes := 0;
    deaf := DIES;
    die[e].back := die[e].quiet >= deaf_limit(e);
  endrule;

  rule "die reset"
    faults > 0 & die[e].st = RUN
  ==>
    faults := 0;
    leader_hurt := e = 0;
    enter_join(e, false);
    undefine die[e].table;
    die[e].quiet := 0;
    die[e].top := 0;
    die[e].fault := false;
  endrule;

  -- The die reports its latched phase until a configuration leaves it out.
  rule "OC fault latches"
    oc_left > 0 & die[e].st = RUN & die[e].on
  ==>
    oc_left := 0;
    die[e].fault := true;
    die[e].table.cut := true;
    die[e].pend[F_FAULT] := true;
  endrule;
endruleset;

-- SHARE INTERVAL
-- Every running die with a working DATA pin sends SHARE once an interval.
-- JOIN and GRANT reach the bus within the interval they are asked for, so a
-- joiner's JOIN still waiting is replaced by the next attempt, and a GRANT
-- still waiting is dropped.

rule "share interval"
  true
==>
  for r: die_t do
    if hears(r) then
      for s: die_t do
        if s != r & die[s].st = RUN & hears(s) then
          if die[r].st = RUN then
            if die[s].idx = die[r].leader then die[r].miss_leader := 0; endif;
            if die[s].active.epoch > die[r].active.epoch then tri_state(r); endif;
            hear_epoch(r, die[s].active.epoch);
            if leads(r) then die[r].miss[die[s].idx] := 0; endif;
          endif;
        endif;
      endfor;
    endif;
  endfor;

  -- A running die reads back its own SHARE unless its pin is open, and only
  -- that keeps it from going deaf.
  for r: die_t do
    for i: id_t do die[r].seen[i] := false; endfor;
    if hears(r) & die[r].st = RUN then die[r].quiet := 0; endif;
    if !hears(r) & die[r].quiet < 3 then die[r].quiet := die[r].quiet + 1; endif;
    if die[r].quiet >= deaf_limit(r) then tri_state(r); endif;
    if die[r].st = RUN & !leads(r) then
      if !has_index(die[r].leader, r) | !hears(r) then
        if die[r].miss_leader < 3 then die[r].miss_leader := die[r].miss_leader + 1; endif;
      endif;
    endif;
    if leads(r) then
      die[r].pend[F_GRANT] := false;
      for i: die_t do
        if i != die[r].idx & (!has_index(i, r) | !hears(r)) & die[r].miss[i] < 3 then
          die[r].miss[i] := die[r].miss[i] + 1;
        endif;
      endfor;
    endif;
    if die[r].st = JOIN then
      if die[r].wait > 0 then die[r].wait := die[r].wait - 1; endif;
      if die[r].wait = 0 & !isundefined(die[r].key) then
        die[r].key := 1 - die[r].key;
        die[r].high := false;
        die[r].pend[F_JOIN] := true;
      endif;
    endif;
    if die[r].st = RUN & die[r].fault & !die[r].active.table.cut then
      die[r].pend[F_FAULT] := true;
    endif;
    if die[r].back & hears(r) & die[r].st = RUN then enter_join(r, true); endif;
  endfor;
endrule;

-- LEADER AND FOLLOWER DECISIONS

ruleset e: die_t do

  rule "leader lost"
    die[e].st = RUN & !leads(e) & die[e].miss_leader = 3 & !die[e].candidate
    & !die[e].pend[F_LEADER_CLAIM] & die[e].quiet < 2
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
    leads(e) & (isundefined(die[e].held.epoch) | committing(e))
    & exists i: die_t do i != die[e].idx & die[e].active.members[i] & die[e].miss[i] = 3 endexists
    & (!committing(e) | exists i: die_t do i != die[e].idx & die[e].next.members[i] & die[e].miss[i] = 3 endexists)
    & (committing(e) -> !die[e].go)
    & die[e].top < EPOCH_MAX & die[e].quiet < 2
  ==>
    var members: map_t;
  begin
    for i: die_t do
      members[i] := die[e].active.members[i] & (i = die[e].idx | die[e].miss[i] < 3);
    endfor;
    start_commit(e, members, 0);
  endrule;

  -- The leader replaces its commit before F when an ACK is still missing.
  rule "ACK late, replace"
    leads(e) & committing(e) & !die[e].go & die[e].top < EPOCH_MAX & die[e].quiet < 2
    & exists i: die_t do !die[e].acked[i] endexists & bus_quiet()
  ==>
    var members: map_t;
  begin
    for i: die_t do
      members[i] := die[e].active.members[i] & (i = die[e].idx | die[e].miss[i] < 3);
    endfor;
    if members = die[e].active.members then
      start_commit(e, members, die[e].next.count);
    else
      start_commit(e, members, 0);
    endif;
  endrule;

  -- A latched OC phase is removed like a dropout.
  rule "remove OC phase"
    leads(e) & (isundefined(die[e].held.epoch) | committing(e))
    & die[e].table.cut & !die[e].active.table.cut
    & (committing(e) -> !die[e].go & !die[e].next.base.cut)
    & die[e].top < EPOCH_MAX & die[e].quiet < 2
  ==>
    start_commit(e, die[e].active.members, 0);
  endrule;

  rule "add joiner"
    leads(e) & isundefined(die[e].held.epoch) & !committing(e)
    & !isundefined(die[e].joiner) & die[e].report
    & die[e].top < EPOCH_MAX & die[e].quiet < 2
  ==>
    var members: map_t;
  begin
    members := die[e].active.members;
    members[die[e].join_index] := true;
    start_commit(e, members, 0);
  endrule;

  -- A re-slot keeps A, a shed commit asks for another.
  ruleset count: count_t do
    rule "re-slot or shed"
      leads(e) & (count = die[e].active.count & reslots | count != die[e].active.count & sheds)
      & isundefined(die[e].held.epoch) & !committing(e)
      & die[e].top < EPOCH_MAX & die[e].quiet < 2
    ==>
      start_commit(e, die[e].active.members, count);
    endrule;
  endruleset;

  rule "all acknowledged"
    leads(e) & committing(e) & !die[e].pend[F_ACTIVE] & !die[e].pend[F_CONFIG]
    & !die[e].pend[F_GO] & !die[e].go
    & forall i: die_t do die[e].acked[i] endforall
  ==>
    die[e].held := die[e].next;
    die[e].go := true;
    die[e].pend[F_GO] := true;
  endrule;

  rule "ACK missing, repeat ACTIVE and CONFIG"
    leads(e) & committing(e) & !die[e].pend[F_ACTIVE] & !die[e].pend[F_CONFIG] & !die[e].go
    & exists i: die_t do !die[e].acked[i] endexists
  ==>
    die[e].pend[F_ACTIVE] := true;
  endrule;

  -- A joiner that hears no TABLE or CONFIG for its grant asks again.
  rule "grant runs out"
    die[e].st = GRANTED & isundefined(die[e].held.epoch) & bus_quiet()
  ==>
    restart_join(e);
  endrule;

  -- The leader gives up later than a joiner's grant runs out.
  rule "join abandoned"
    leads(e) & !isundefined(die[e].joiner) & !committing(e) & bus_quiet()
    & !exists i: die_t do
        die[i].st = GRANTED & die[i].leader = die[e].idx & die[i].idx = die[e].join_index
      endexists
  ==>
    abandon_join(e);
  endrule;

  -- The first JOIN under a nonce draws its key, and every later JOIN steps
  -- the attempt count.
  ruleset k: key_t do
    rule "first JOIN"
      die[e].st = JOIN & die[e].wait = 0 & isundefined(die[e].key)
    ==>
      die[e].key := k;
      die[e].high := false;
      die[e].pend[F_JOIN] := true;
    endrule;
  endruleset;

  -- BUS
  ruleset f: frame_t; miss: 0..DIES do
    rule "bus frame"
      die[e].pend[f] & hears(e) & miss != e
      & (miss = DIES | loss_one > 0 | loss_elect > 0 & electing() & election_frame(f))
    ==>
      if miss != DIES then
        if loss_elect > 0 & electing() & election_frame(f) then
          loss_elect := 0;
        else
          loss_one := loss_one - 1;
        endif;
      endif;
      for r: die_t do
        if r != e & r != miss & hears(r) then receive(r, f, e); endif;
      endfor;
      own(e, f);
    endrule;
  endruleset;

endruleset;

-- FRAME F
-- Frame F of a configuration passes for every die at once. Dies holding
-- its GO switch, dies holding only its CONFIG tri-state. A leader that is
-- still collecting ACKs replaces the commit before its F.

ruleset l: die_t; ep: epoch_t do
  rule "activation frame"
    exists i: die_t do
      !isundefined(die[i].held.epoch) & die[i].held.epoch = ep & die[i].held.leader = l
    endexists
    & !exists d: die_t do
        hears(d) & leads(d) & die[d].idx = l & committing(d) & die[d].next.epoch = ep
        & (!die[d].go | die[d].pend[F_GO])
      endexists
  ==>
    var
      before: table_t;
  begin
    for d: die_t do
      if leads(d) & die[d].idx = l & committing(d) then
        if die[d].next.epoch = ep then before := die[d].table; endif;
      endif;
    endfor;

    for i: die_t do
      if !isundefined(die[i].held.epoch) then
        if die[i].held.epoch = ep & die[i].held.leader = l then
          if die[i].go then
            if die[i].st = RUN & die[i].held.epoch <= die[i].active.epoch then
              order_err := true;
            endif;
            if die[i].table.version != die[i].held.base.version then
              die[i].held.table.version := STALE;
            endif;
            die[i].active := die[i].held;
            die[i].table.version := die[i].held.table.version;
            die[i].table.cut := die[i].held.table.cut | die[i].table.cut;
            die[i].st := RUN;
            clear_join_fields(i);
            die[i].on := die[i].quiet < deaf_limit(i);
            hear_epoch(i, die[i].active.epoch);
            undefine die[i].held;
            die[i].go := false;
          elsif die[i].st = GRANTED then
            enter_join(i, true);
          else
            tri_state(i);
            undefine die[i].held;
          endif;
        endif;
      endif;
    endfor;

    for d: die_t do
      if leads(d) & die[d].idx = l & committing(d) then
        if die[d].next.epoch = ep then
          if !isundefined(die[d].joiner) then
            if die[d].active.members[die[d].join_index] then
              die[d].miss[die[d].join_index] := 0;
              undefine die[d].joiner;
              undefine die[d].join_index;
              undefine die[d].join_key;
              undefine die[d].join_high;
              die[d].tabled := false;
              die[d].report := false;
              die[d].pend[F_TABLE] := false;
              die[d].pend[F_GRANT] := false;
            elsif die[d].table != before then
              die[d].report := false;
              if die[d].tabled then die[d].pend[F_TABLE] := true; endif;
            endif;
          endif;
          undefine die[d].next;
          undefine die[d].acked;
          -- A deaf leader's frames of that commit never went out.
          die[d].pend[F_ACTIVE] := false;
          die[d].pend[F_CONFIG] := false;
          die[d].pend[F_GO] := false;
        endif;
      endif;
    endfor;
  endrule;
endruleset;

-- INVARIANTS
-- Ownership

invariant "switching dies are members"
  forall a: die_t do die[a].on -> die[a].active.members[die[a].idx] endforall;

-- Equal configurations give equal slot maps, so two switching dies on
-- different configurations or one index are the slot collision.
invariant "no two phases in one slot"
  forall a: die_t do forall b: die_t do
    a != b & die[a].on & die[b].on -> die[a].active = die[b].active & die[a].idx != die[b].idx
  endforall endforall;

-- Order

invariant "switching dies count frames with the leader"
  forall a: die_t do die[a].on -> die[a].frame_ok endforall;

invariant "epochs switched in order"
  !order_err;

-- Agreement: one configuration per epoch in force, whether switching or not

invariant "one configuration per epoch"
  forall a: die_t do forall b: die_t do
    die[a].st = RUN & die[b].st = RUN & die[a].active.epoch = die[b].active.epoch
    -> die[a].active.leader = die[b].active.leader & die[a].active.members = die[b].active.members
  endforall endforall;

invariant "healthy leader kept"
  !leader_hurt ->
  forall a: die_t do die[a].st = RUN & hears(a) -> die[a].leader = 0 endforall;

-- Deadlock
-- The epoch count is bounded, so a run that has started its last commit is
-- let off.

function epochs_used(): boolean;
begin
  return exists a: die_t do
    die[a].st = RUN & die[a].active.epoch = EPOCH_MAX
    | leads(a) & die[a].top = EPOCH_MAX
  endexists;
end;

liveness "one leader agreed"
  epochs_used() |
  exists l: die_t do forall a: die_t do
    die[a].st = RUN & hears(a) & die[a].on -> die[a].leader = l & (die[a].idx = l -> leads(a))
  endforall endexists;

liveness "joiners get in"
  epochs_used() |
  forall a: die_t do hears(a) -> die[a].st = RUN endforall;
