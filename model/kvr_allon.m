-- A drop commit pending across the end of an all-on, at a leader and two followers.

const
  DIES: 3;
  UNREAD: 2;                     -- pulses of a flagged frame a follower may read as unknown: 0 none, 1 marked, 2 any
  ACK_FRAMES: 2;                 -- least frame starts from the CONFIG's delivery to the GO
  NO_MARK: true;                 -- the leader may leave out every mark it could send
  SECOND_ALLON: false;           -- a second all-on after the first has ended on every die

  -- cases the rule leaves open, off by default
  MISREAD: false;                -- a follower may read a marked pulse as plain in a flagged frame
  FALSE_MARK: false;             -- a follower may read a plain pulse as marked in a flagged frame
  DEAD_ALERT: false;             -- the last follower never sees an all-on
  LOST_GO: false;                -- the first follower may miss the GO of a commit it has overridden
  LATE_CONFIG: false;            -- F of a cancelled commit may come before the commit of the full set replaces it
  RECOMMIT_SHED: false;          -- a recommit after a missed GO carries A in force, not 0

type
  die_t: 0..DIES-1;              -- die 0 leads
  step_t: 0..6;                  -- frame starts since D
  ack_t: 0..ACK_FRAMES;
  config_t: enum { FULL0, SHED0, DROP1, FULL1 };  -- epoch and A in force
  pulse_t: enum { P_PLAIN, P_MARKED };
  span_t: enum { S_IDLE, S_OPEN, S_CROSSED, S_DONE, S_GONE };
  stage_t: enum { ST_HELD, ST_NO_GO, ST_NO_CONFIG };  -- what was delivered long before

  die_rec: record
    ended: boolean;              -- own end of the first all-on seen
    delivered: boolean;          -- CONFIG delivered, on the leader its read-back
    go_seen: boolean;            -- GO delivered, on the leader its read-back
    pending: boolean;            -- commit held, on the leader from its start
    go: boolean;
    overridden: boolean;         -- a full switch overrode the pending commit
    config: config_t;
    due: boolean;                -- share unit's full-set-due flag
    flag: boolean;               -- lock unit's due flag of the running frame
    wait: step_t;                -- undefined outside the wait
    hold: boolean;
    marked: boolean;             -- a full switch from a mark in this wait
    fallback: boolean;           -- reads every pulse as unknown
    dead: boolean;               -- sees no all-on
    tristated: boolean;          -- holds a commit it cannot switch
    started: boolean;            -- frame start of the running frame passed
    in_allon: boolean;           -- inside the second all-on
    ended_again: boolean;        -- end of the second all-on seen
    full_seen: boolean;          -- a full switch since the start, on the leader
  end;

var
  die: array[die_t] of die_rec;
  stage: stage_t;
  go_start: boolean;             -- the leader holds its GO from the GO's start
  target: config_t;              -- configuration the pending commit puts in force
  missed: boolean;               -- die 1 missed the GO of the last shed commit
  mute: boolean;                 -- the leader cannot mark
  ends: span_t;                  -- ends of the first all-on
  starts_again: span_t;          -- starts of the second all-on
  ends_again: span_t;            -- and its ends
  delivery: span_t;              -- the CONFIG on the line
  go_line: span_t;               -- the GO on the line
  go_sent: boolean;              -- GO started at the leader
  acks: ack_t;                   -- frame starts since the CONFIG's delivery
  acks_in: boolean;              -- every ACK in at the leader's last frame start
  confirm: boolean;              -- the leader asked for the full set by rule 1 or 2
  pulse_now: pulse_t;            -- leader's pulse of its running frame
  pulse_last: pulse_t;           -- and of the frame before
  pre: boolean;                  -- a frame start passed before any end
  f_now: boolean;                -- the running frame started at F
  f_done: boolean;
  cancelled: boolean;            -- the leader cancelled its own commit at a switch
  taken: boolean;                -- a die took an overridden commit with its GO at F

-- HELPERS

function shed(c: config_t): boolean;
begin
  return c = SHED0 | c = DROP1;
end;

function full_of(c: config_t): config_t;
begin
  if c = DROP1 | c = FULL1 then return FULL1; endif;
  return FULL0;
end;

function slots(c: config_t): 0..2;
begin
  switch c
  case FULL0, FULL1: return 0;
  case SHED0: return 1;
  else return 2;
  endswitch;
end;

function shed_commit(): boolean;
begin
  return shed(target);
end;

-- A follower holds the commit from its CONFIG, the leader from its start.
function need(i: die_t): boolean;
begin
  return shed(die[i].config)
    | die[i].pending & shed_commit() & !die[i].overridden;
end;

function running_out(i: die_t): boolean;
begin
  return die[i].ended & !die[i].in_allon;
end;

function switching(i: die_t): boolean;
begin
  return die[i].ended & !die[i].hold & !die[i].tristated & !die[i].in_allon;
end;

function waiting(i: die_t): boolean;
begin
  return !isundefined(die[i].wait);
end;

function exchange(): boolean;
begin
  return die[0].pending & !die[0].go_seen | confirm;
end;

function may_mark(): boolean;
begin
  return !mute & die[0].due & need(0) & !exchange();
end;

function any_started(): boolean;
begin
  return exists i: die_t do die[i].started endexists;
end;

function all_started(): boolean;
begin
  return forall i: die_t do die[i].started endforall;
end;

function any_ended(): boolean;
begin
  return exists i: die_t do die[i].ended & !die[i].dead endexists;
end;

function span_over(s: span_t): boolean;
begin
  return s = S_DONE | s = S_GONE;
end;

-- Each group of events lies within a few cycles, so it can straddle one
-- frame start or one end of the capture margin, never two.
function may_cross(): boolean;
begin
  return ends != S_CROSSED & delivery != S_CROSSED & go_line != S_CROSSED
    & starts_again != S_CROSSED & ends_again != S_CROSSED;
end;

function open_span(s: span_t): span_t;
begin
  if s = S_IDLE then
    if any_started() & !all_started() then return S_CROSSED; endif;
    return S_OPEN;
  endif;
  return s;
end;

function cross(s: span_t): span_t;
begin
  if s = S_OPEN then return S_CROSSED; endif;
  return s;
end;

-- A follower that holds a commit the leader cancelled takes the leader's
-- commit of the full set in its place long before the cancelled F.
function replaced(): boolean;
begin
  return LATE_CONFIG | die[0].pending
    | forall i: die_t do !die[i].pending endforall;
end;

function settled(): boolean;
begin
  return ends = S_DONE & span_over(delivery) & span_over(go_line)
    & pulse_now = P_PLAIN & pulse_last = P_PLAIN
    & (starts_again = S_IDLE | ends_again = S_DONE)
    & replaced()
    & forall i: die_t do
        !waiting(i) & !die[i].hold & !die[i].due & !die[i].flag
      endforall;
end;

function quiet(): boolean;
begin
  return settled() & f_done & !f_now;
end;

-- Without NO_MARK the leader marks by its D + 4 if it can.
function must_mark(): boolean;
begin
  return !NO_MARK & may_mark() & pulse_now != P_MARKED
    & waiting(0) & die[0].wait = 3;
end;

-- A rise before the end of the margin sets the flag of the running frame,
-- and a later one the flag of the next.
procedure make_due(i: die_t);
begin
  die[i].due := true;
  if die[i].started then die[i].flag := true; endif;
end;

-- The pulse a follower reads at its frame start, sent at the leader's
-- frame start before.
function closing_pulse(): pulse_t;
begin
  if die[0].started then return pulse_last; endif;
  return pulse_now;
end;

function unreadable(p: pulse_t): boolean;
begin
  return UNREAD = 1 & p = P_MARKED | UNREAD = 2;
end;

-- The leader withdraws a CONFIG or GO that has not gone out. One already
-- on the line reaches the followers anyway.
procedure leader_cancel();
begin
  if delivery = S_IDLE then delivery := S_GONE; endif;
  if !go_sent then go_line := S_GONE; endif;
  cancelled := true;
end;

-- FRAME START

procedure frame_start(i: die_t; unread_pick: boolean; mark: boolean;
                      cut: boolean; fake: boolean);
  var pulse: pulse_t;
  var closing: boolean;
  var unread: boolean;
  var needed: boolean;
  var keep: boolean;
  var from_mark: boolean;
  var hold_start: boolean;
  var full: boolean;
  var commit: boolean;
  var marking: boolean;
begin
  -- The leader's mark and the need follow the outputs of the frame start
  -- cycle, before this frame start acts on them.
  marking := i = 0 & mark & may_mark();
  needed := need(i);
  keep := i = 0 & acks_in;

  -- reading of the closing frame
  pulse := closing_pulse();
  closing := die[i].flag;
  unread := unread_pick | die[i].fallback & closing;
  die[i].started := true;
  from_mark := false;
  hold_start := false;
  if i = 0 then
    from_mark := pulse_now = P_MARKED;
  elsif closing then
    from_mark := pulse = P_MARKED & !unread & !cut | fake;
    hold_start := unread & !die[i].hold & needed;
    cover "die in fallback holds" hold_start & die[i].fallback;
    cover "follower holds after an unknown pulse" UNREAD = 0 | hold_start & !die[i].fallback;
    cover "unknown pulse without need starts no hold" UNREAD = 0 | unread & !needed;
    cover "holding follower takes a mark" from_mark & die[i].hold;
  endif;

  -- wait and hold
  if waiting(i) then
    die[i].wait := die[i].wait + 1;
  elsif closing then
    die[i].wait := 0;
  endif;
  full := die[i].hold;
  if hold_start then
    full := true;
    die[i].hold := true;
  endif;
  if from_mark then
    full := true;
    die[i].hold := false;
    die[i].marked := true;
    cover "mark inside the wait" waiting(i);
  endif;
  if waiting(i) then
    if die[i].wait = 5 & !from_mark & needed then
      full := true;
      die[i].hold := true;
    elsif die[i].wait = 6 then
      cover "switch at D + 6 after a mark" die[i].marked & !from_mark;
      cover "leader ends its wait unmarked" i = 0 & !die[i].marked & die[i].hold;
      cover "D + 6 without need or hold" !needed & !die[i].hold & !die[i].marked;
      if needed | die[i].hold | die[i].marked then full := true; endif;
      die[i].hold := false;
      die[i].marked := false;
      die[i].due := false;
      undefine die[i].wait;
    endif;
  endif;

  -- A full switch overrides a pending shed commit. The leader cancels its
  -- own unless every ACK was in at its frame start before.
  if full & die[i].pending & shed_commit() & !die[i].overridden then
    if i = 0 & !keep then
      cover "leader cancels its commit after the CONFIG went out"
        delivery != S_IDLE;
      die[i].pending := false;
      die[i].go := false;
      leader_cancel();
    else
      die[i].overridden := true;
      cover "leader keeps its commit without its GO" i = 0 & !go_sent;
    endif;
  endif;

  -- switch at F
  commit := false;
  if f_now & die[i].pending then
    if die[i].overridden then
      if die[i].go then
        die[i].config := full_of(target);
        die[i].tristated := false;
        taken := true;
        cover "overridden commit taken inside a hold" die[i].hold;
      endif;
    elsif die[i].go then
      cover "commit switch inside a wait" waiting(i);
      commit := true;
      die[i].config := target;
      die[i].hold := false;
      die[i].tristated := false;
    else
      die[i].tristated := true;
    endif;
    die[i].pending := false;
    die[i].go := false;
    die[i].overridden := false;
  endif;
  if full & !commit then die[i].config := full_of(die[i].config); endif;

  -- leader's pulse
  if i = 0 then
    pulse_last := pulse_now;
    if marking & !full then
      pulse_now := P_MARKED;
      cover "leader marks" true;
      cover "leader marks outside its wait" !waiting(i);
    else
      pulse_now := P_PLAIN;
    endif;
    acks_in := acks = ACK_FRAMES;
    if full then die[i].full_seen := true; endif;
  endif;

  die[i].flag := die[i].due;
end;

-- STARTSTATES
-- F lies more than 500 frames after the CONFIG's start and at least 16
-- frames after the GO. When the CONFIG and the GO came long before the
-- all-on, F can fall anywhere. Otherwise F comes after every wait. With
-- a missed GO, die 1 kept the full set in force and tri-states, the other
-- dies shed, and the pending commit is the leader's recommit.

ruleset a_shed: boolean; st: stage_t; leader_go: boolean; fb: boolean;
        silent: boolean; miss: boolean do
  startstate "drop pending at an all-on"
  var stage_v: stage_t;
  var fallback_v: boolean;
  var go_v: boolean;
  begin
    -- The missed GO is checked with every frame held before the all-on,
    -- and the leader's own GO matters only while the GO is out.
    stage_v := st;
    fallback_v := fb;
    if miss then
      stage_v := ST_HELD;
      fallback_v := false;
    endif;
    go_v := leader_go & stage_v != ST_HELD;

    for i: die_t do
      undefine die[i];
      die[i].dead := DEAD_ALERT & i = DIES - 1;
      die[i].ended := die[i].dead;
      die[i].delivered := stage_v != ST_NO_CONFIG;
      die[i].go_seen := stage_v = ST_HELD;
      die[i].pending := stage_v != ST_NO_CONFIG | i = 0;
      die[i].go := stage_v = ST_HELD;
      die[i].overridden := false;
      if miss & i = 1 | !miss & !a_shed then
        die[i].config := FULL0;
      else
        die[i].config := SHED0;
      endif;
      die[i].due := false;
      die[i].flag := false;
      die[i].hold := false;
      die[i].marked := false;
      die[i].fallback := fallback_v & i = DIES - 1 & !die[i].dead;
      die[i].tristated := miss & i = 1;
      die[i].started := false;
      die[i].in_allon := false;
      die[i].ended_again := false;
      die[i].full_seen := false;
    endfor;
    stage := stage_v;
    go_start := go_v;
    missed := miss;
    if miss & !RECOMMIT_SHED then target := FULL1; else target := DROP1; endif;
    mute := silent;
    ends := S_IDLE;
    starts_again := S_IDLE;
    ends_again := S_IDLE;
    if stage_v = ST_NO_CONFIG then delivery := S_IDLE; else delivery := S_DONE; endif;
    if stage_v = ST_HELD then go_line := S_DONE; else go_line := S_IDLE; endif;
    go_sent := stage_v = ST_HELD;
    if stage_v = ST_NO_CONFIG then acks := 0; else acks := ACK_FRAMES; endif;
    acks_in := stage_v != ST_NO_CONFIG;
    confirm := false;
    pulse_now := P_PLAIN;
    pulse_last := P_PLAIN;
    pre := false;
    f_now := false;
    f_done := false;
    cancelled := false;
    taken := false;
  endstartstate;
endruleset;

-- EVENTS

ruleset i: die_t do
  rule "end of the all-on"
    !die[i].ended
  ==>
    ends := open_span(ends);
    die[i].ended := true;
    make_due(i);
    if forall e: die_t do die[e].ended endforall then ends := S_DONE; endif;
  endrule;

  -- Only with the CONFIG and the GO held long before, where F can fall
  -- anywhere. With the other starts too the liveness proof does not end.
  rule "second all-on starts"
    SECOND_ALLON & stage = ST_HELD & ends = S_DONE & !die[i].dead
    & !die[i].in_allon & !die[i].ended_again
  ==>
    starts_again := open_span(starts_again);
    die[i].in_allon := true;
    if forall e: die_t do
         die[e].in_allon | die[e].ended_again | die[e].dead
       endforall then
      starts_again := S_DONE;
    endif;
  endrule;

  rule "second all-on ends"
    die[i].in_allon & starts_again = S_DONE
  ==>
    ends_again := open_span(ends_again);
    die[i].in_allon := false;
    die[i].ended_again := true;
    make_due(i);
    if forall e: die_t do die[e].ended_again | die[e].dead endforall then
      ends_again := S_DONE;
    endif;
  endrule;

  rule "CONFIG delivered"
    !die[i].delivered & !span_over(delivery)
  ==>
    delivery := open_span(delivery);
    die[i].delivered := true;
    if i != 0 then
      die[i].pending := true;
      cover "CONFIG between two dies' D + 5 with phases shed"
        shed(die[i].config)
        & exists e: die_t do waiting(e) & die[e].wait >= 5 endexists
        & exists e: die_t do waiting(e) & die[e].wait < 5 endexists;
      cover "CONFIG after the die's own wait" !waiting(i) & die[i].ended & !die[i].due;
    endif;
    if forall e: die_t do die[e].delivered endforall then delivery := S_DONE; endif;
  endrule;

  -- Every receiver takes the GO within a few cycles. The leader's own
  -- read-back is one of them.
  ruleset lose: boolean do
    rule "GO delivered"
      go_sent & !die[i].go_seen & !span_over(go_line)
      & (!lose | LOST_GO & i = 1 & die[i].overridden)
    ==>
      go_line := open_span(go_line);
      die[i].go_seen := true;
      if die[i].pending & die[i].delivered & !lose then die[i].go := true; endif;
      if forall e: die_t do die[e].go_seen endforall then go_line := S_DONE; endif;
    endrule;
  endruleset;

  -- The leader's commit of the full set reaches a follower that holds the
  -- cancelled commit without GO, and takes its place.
  rule "commit of the full set replaces a cancelled one"
    i != 0 & confirm & !die[0].pending & die[i].pending & !die[i].go
    & span_over(delivery)
  ==>
    die[i].pending := false;
    die[i].overridden := false;
  endrule;
endruleset;

-- Two ACK frames go ahead of the GO, which take about eight frames at the
-- reset bit time.
rule "GO sent"
  !go_sent & go_line = S_IDLE & delivery = S_DONE & acks_in & die[0].pending
==>
  go_sent := true;
  if go_start then die[0].go := true; endif;
endrule;

-- Rule 1 after a full switch, rule 2 with phases shed after the all-on.
-- The commit's F lies beyond the model, so it only keeps the exchange busy.
rule "leader asks for the full set"
  !confirm & !die[0].pending & running_out(0)
  & (die[0].full_seen
     | shed(die[0].config) & (mute | !die[0].due))
==>
  confirm := true;
endrule;

-- FRAMES
-- Frame starts of the dies lie within 3 counts and are taken one die at a
-- time. F is chosen at the first of them. Before the first end of the
-- all-on at most one frame start passes.

ruleset i: die_t; unread: boolean; mark: boolean; f: boolean; cut: boolean;
        fake: boolean do
  rule "frame start"
    !die[i].started
    & (any_started() | may_cross() & (any_ended() | !pre))
    & (!unread | i != 0 & !die[i].fallback
       & die[i].flag & unreadable(closing_pulse()))
    & (!mark | i = 0 & may_mark())
    & (mark | i != 0 | !must_mark())
    & (!f | !any_started() & !f_done & (stage = ST_HELD | settled()))
    & (!cut | MISREAD & i != 0 & !unread & !die[i].fallback & die[i].flag
       & closing_pulse() = P_MARKED)
    & (!fake | FALSE_MARK & i != 0 & !unread & !die[i].fallback & die[i].flag
       & closing_pulse() = P_PLAIN)
  ==>
    if !any_started() then
      ends := cross(ends);
      starts_again := cross(starts_again);
      ends_again := cross(ends_again);
      delivery := cross(delivery);
      go_line := cross(go_line);
      if !any_ended() then pre := true; endif;
      f_now := f;
      if f then
        f_done := true;
        cover "F in two waits a frame apart"
          exists a: die_t do exists b: die_t do
            waiting(a) & waiting(b) & die[a].wait != die[b].wait
          endexists endexists;
        cover "F between two dies' D + 6"
          exists a: die_t do exists b: die_t do
            waiting(a) & die[a].wait = 5 & !waiting(b) & die[b].ended
          endexists endexists;
      endif;
      if delivery = S_DONE & acks < ACK_FRAMES then acks := acks + 1; endif;
    endif;
    frame_start(i, unread, mark, cut, fake);
  endrule;
endruleset;

-- End of the capture margin, count capture_window_i + LINE_DELAY + 16.
rule "margin ends"
  all_started() & may_cross() & any_ended()
==>
  for i: die_t do die[i].started := false; endfor;
  ends := cross(ends);
  starts_again := cross(starts_again);
  ends_again := cross(ends_again);
  delivery := cross(delivery);
  go_line := cross(go_line);
  f_now := false;
  pulse_last := P_PLAIN;
  if confirm then die[0].full_seen := false; endif;
endrule;

-- INVARIANTS

invariant "one configuration at every frame start"
  forall a: die_t do forall b: die_t do
    die[a].started = die[b].started & switching(a) & switching(b)
    -> slots(die[a].config) = slots(die[b].config)
  endforall endforall;

invariant "one configuration and epoch at the end"
  !quiet() |
  forall a: die_t do
    die[a].config = die[0].config & !die[a].pending & !die[a].tristated
  endforall;

liveness "the stack settles"
  quiet();

-- COVER
-- A cover that is never hit fails the run. One that the chosen constants
-- cannot reach counts as hit.

cover "rule 2 held back by the leader's due flag"
  !mute & !confirm & !die[0].pending & running_out(0) & !die[0].full_seen
  & shed(die[0].config) & die[0].due;

cover "D of two dies a frame apart"
  exists a: die_t do exists b: die_t do
    waiting(a) & waiting(b) & die[a].started = die[b].started & die[a].wait != die[b].wait
  endexists endexists;

cover "second all-on inside a wait"
  !SECOND_ALLON
  | exists i: die_t do die[i].in_allon & waiting(i) endexists;

cover "due again after a finished wait"
  !SECOND_ALLON
  | exists i: die_t do die[i].ended_again & die[i].due & !waiting(i) endexists;

cover "CONFIG withdrawn"
  delivery = S_GONE;

cover "drop cancelled on every die after its delivery"
  quiet() & !missed & delivery = S_DONE
  & forall i: die_t do die[i].config = FULL0 endforall;

cover "overridden drop taken with the full set on every die"
  quiet() & !missed & taken & forall i: die_t do die[i].config = FULL1 endforall;

cover "drop switched, then the full set on every die"
  quiet() & !missed & !taken & forall i: die_t do die[i].config = FULL1 endforall;

cover "recommit after a missed GO switched on every die"
  RECOMMIT_SHED
  | quiet() & missed & forall i: die_t do die[i].config = FULL1 endforall;
