-- A drop commit pending across the end of an all-on, at a leader and two followers.

const
  DIES: 3;
  OLD_RULE: false;               -- due from the CONFIG, every full switch cancels, a commit switch keeps the wait
  UNREAD: 2;                     -- pulses a follower may read as unknown: 0 none, 1 marked, 2 any
  COMMIT_WINS: false;            -- a commit switch makes no full switch and keeps the due mark
  SWITCH_DUE: false;             -- an all-on makes the full set due at the next commit switch that sheds
  SHED_KEEPS_WAIT: false;        -- with the committed A not 0 a commit switch leaves the wait running
  LATE_CONFIG: false;            -- check a CONFIG still on the line at the leader's cancel
  ACK_FRAMES: 2;                 -- least frame starts from the CONFIG's delivery to the GO

type
  die_t: 0..DIES-1;              -- die 0 leads
  step_t: 0..6;                  -- frame starts since D
  ack_t: 0..ACK_FRAMES;
  config_t: enum { FULL0, SHED0, DROP1, FULL1 };  -- epoch and A in force
  pulse_t: enum { P_PLAIN, P_MARKED };
  span_t: enum { S_IDLE, S_OPEN, S_CROSSED, S_DONE, S_GONE };
  stage_t: enum { ST_HELD, ST_NO_GO, ST_NO_CONFIG };  -- what was delivered long before

  die_rec: record
    ended: boolean;              -- own end of the all-on seen
    delivered: boolean;          -- CONFIG delivered, on the leader its read-back
    go_seen: boolean;            -- GO delivered, on the leader its read-back
    pending: boolean;            -- drop commit held, on the leader from its start
    go: boolean;
    config: config_t;
    committed_shed: boolean;     -- A set by the last commit switch is not 0
    due: boolean;                -- share unit's full-set-due mark
    allon: boolean;              -- an all-on ended since the last shed commit switch or full switch
    flag: boolean;               -- lock unit's due flag of the running frame
    wait: step_t;
    hold: boolean;
    fallback: boolean;           -- reads every pulse as unknown
    tristated: boolean;          -- at F without GO
    wait_over: boolean;          -- a wait ended with a full switch
    started: boolean;            -- frame start of the running frame passed
  end;

var
  die: array[die_t] of die_rec;
  stage: stage_t;
  go_start: boolean;             -- the leader holds its GO from the GO's start
  ends: span_t;                  -- ends of the all-on
  delivery: span_t;              -- the CONFIG on the line
  go_line: span_t;               -- the GO on the line
  go_sent: boolean;              -- GO started at the leader
  acks: ack_t;                   -- frame starts since the CONFIG's delivery
  pulse_now: pulse_t;            -- leader's pulse of its running frame
  pulse_last: pulse_t;           -- and of the frame before
  pre: boolean;                  -- a frame start passed before any end
  f_now: boolean;                -- the running frame started at F
  f_done: boolean;
  late: boolean;                 -- a follower took the CONFIG after its wait ended
  waived: boolean;               -- and the leader cancelled, or cancelled as it was delivered
  f_cancel: boolean;             -- with phases shed a full switch cancelled a drop held with its GO
  f_commit: boolean;             -- and another die switched it

  -- cover marks
  seen_mark: boolean;
  seen_go_split: boolean;        -- one die due from its GO and another not
  seen_f_in_wait: boolean;       -- F inside the waits of two dies whose D are a frame apart
  seen_wait_cut: boolean;        -- a commit switch ended a wait
  seen_mid_config: boolean;      -- CONFIG between two dies' D + 5 with phases shed
  seen_leader_wait: boolean;     -- the leader ended its wait without a mark
  seen_fallback_hold: boolean;
  seen_unread_hold: boolean;     -- a follower not in fallback held after an unknown pulse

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

-- A drop counts towards the due mark once its GO is held, under the old
-- rule once its CONFIG is, and never when the due mark waits for the switch.
function held(i: die_t): boolean;
begin
  if OLD_RULE then return die[i].pending & die[i].delivered; endif;
  if SWITCH_DUE then return false; endif;
  return die[i].pending & die[i].go;
end;

function full_due(i: die_t): boolean;
begin
  return die[i].ended & die[i].due & (shed(die[i].config) | held(i));
end;

function switching(i: die_t): boolean;
begin
  return die[i].ended & !die[i].hold & !die[i].tristated;
end;

function waiting(i: die_t): boolean;
begin
  return !isundefined(die[i].wait);
end;

function exchange(): boolean;
begin
  return die[0].pending & !die[0].go_seen;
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
  return exists i: die_t do die[i].ended endexists;
end;

function span_over(s: span_t): boolean;
begin
  return s = S_DONE | s = S_GONE;
end;

-- Each group of events lies within a few cycles, so it can straddle one
-- frame start or one end of the capture margin, never two.
function may_cross(): boolean;
begin
  return ends != S_CROSSED & delivery != S_CROSSED & go_line != S_CROSSED;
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

function settled(): boolean;
begin
  return ends = S_DONE & span_over(delivery) & span_over(go_line)
    & forall i: die_t do
        !waiting(i) & !die[i].hold & !full_due(i) & !die[i].flag
      endforall;
end;

function quiet(): boolean;
begin
  return settled() & f_done & !f_now;
end;

-- A rise before the end of the margin sets the flag of the running frame,
-- and a later one the flag of the next.
procedure make_due(i: die_t);
begin
  die[i].due := true;
  if die[i].started & full_due(i) then die[i].flag := true; endif;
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
  if (late | !span_over(delivery)) & !LATE_CONFIG then waived := true; endif;
  if !go_sent then go_line := S_GONE; endif;
end;

-- FRAME START

procedure frame_start(i: die_t; unread_pick: boolean; mark: boolean);
  var pulse: pulse_t;
  var closing: boolean;
  var unread: boolean;
  var from_mark: boolean;
  var hold_start: boolean;
  var full: boolean;
  var commit: boolean;
  var cancel: boolean;
  var share_full: boolean;
begin
  -- The leader's mark follows the share unit's output in the frame start
  -- cycle, before this frame start acts on it.
  share_full := full_due(i) & !exchange();

  -- reading of the closing frame
  pulse := closing_pulse();
  closing := die[i].flag;
  unread := unread_pick | die[i].fallback;
  die[i].started := true;
  from_mark := false;
  hold_start := false;
  if i = 0 then
    from_mark := pulse_now = P_MARKED;
  elsif closing then
    from_mark := pulse = P_MARKED & !unread;
    hold_start := unread & !die[i].hold;
    if hold_start & die[i].fallback then seen_fallback_hold := true; endif;
    if hold_start & !die[i].fallback then seen_unread_hold := true; endif;
  endif;

  -- wait and hold, before the commit switch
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
    undefine die[i].wait;
  endif;

  -- The commit switch is F with the GO held. A full switch of a mark or a
  -- hold cancels the drop only while the committed A is not 0, and the
  -- commit switch then ends the wait before the wait's own switches.
  cancel := full & die[i].pending & (OLD_RULE | die[i].committed_shed);
  commit := f_now & die[i].pending & die[i].go & !cancel;
  if commit & !OLD_RULE & !SWITCH_DUE & !(SHED_KEEPS_WAIT & die[i].committed_shed) then
    if waiting(i) then seen_wait_cut := true; endif;
    undefine die[i].wait;
    die[i].hold := false;
    if COMMIT_WINS then full := false; endif;
  endif;

  if waiting(i) then
    if die[i].wait = 5 then
      full := true;
      die[i].hold := true;
    elsif die[i].wait = 6 then
      full := true;
      die[i].hold := false;
      undefine die[i].wait;
      if i = 0 then seen_leader_wait := true; endif;
    endif;
  endif;

  -- cancel of the drop
  cancel := full & die[i].pending & (OLD_RULE | die[i].committed_shed);
  if commit & cancel then commit := false; endif;
  if cancel & die[i].go then f_cancel := true; endif;
  if commit then f_commit := true; endif;
  if cancel then
    die[i].pending := false;
    die[i].go := false;
    if i = 0 then leader_cancel(); endif;
  endif;

  if full & !waiting(i) then die[i].wait_over := true; endif;

  -- switch at F
  if f_now & die[i].pending then
    if commit then
      die[i].config := DROP1;
      die[i].committed_shed := true;
      die[i].hold := false;
    else
      die[i].tristated := true;
    endif;
    die[i].pending := false;
    die[i].go := false;
  endif;
  if full & !commit then die[i].config := full_of(die[i].config); endif;

  -- share unit
  if full then
    die[i].due := false;
    die[i].allon := false;
  endif;
  if commit & die[i].allon then
    die[i].due := true;
    die[i].allon := false;
  endif;
  if !shed(die[i].config) & !held(i) then die[i].due := false; endif;

  -- leader's pulse
  if i = 0 then
    pulse_last := pulse_now;
    if mark & share_full & full_due(0) & !full & !(COMMIT_WINS & commit) then
      pulse_now := P_MARKED;
      seen_mark := true;
    else
      pulse_now := P_PLAIN;
    endif;
  endif;

  die[i].flag := full_due(i);
end;

-- STARTSTATES
-- F lies more than 500 frames after the CONFIG's start and at least 16
-- frames after the GO. When the CONFIG and the GO came long before the
-- all-on, F can fall anywhere. Otherwise F comes after every wait.

ruleset a_shed: boolean; st: stage_t; leader_go: boolean; fb: boolean do
  startstate "drop pending at an all-on"
  begin
    for i: die_t do
      undefine die[i];
      die[i].ended := false;
      die[i].delivered := st != ST_NO_CONFIG;
      die[i].go_seen := st = ST_HELD;
      die[i].pending := st != ST_NO_CONFIG | i = 0;
      die[i].go := st = ST_HELD;
      if a_shed then die[i].config := SHED0; else die[i].config := FULL0; endif;
      die[i].committed_shed := a_shed;
      die[i].due := false;
      die[i].allon := false;
      die[i].flag := false;
      die[i].hold := false;
      die[i].fallback := fb & i = DIES - 1;
      die[i].tristated := false;
      die[i].wait_over := false;
      die[i].started := false;
    endfor;
    stage := st;
    go_start := leader_go;
    ends := S_IDLE;
    if st = ST_NO_CONFIG then delivery := S_IDLE; else delivery := S_DONE; endif;
    if st = ST_HELD then go_line := S_DONE; else go_line := S_IDLE; endif;
    go_sent := st = ST_HELD;
    if st = ST_NO_CONFIG then acks := 0; else acks := ACK_FRAMES; endif;
    pulse_now := P_PLAIN;
    pulse_last := P_PLAIN;
    pre := false;
    f_now := false;
    f_done := false;
    late := false;
    waived := false;
    f_cancel := false;
    f_commit := false;
    seen_mark := false;
    seen_go_split := false;
    seen_f_in_wait := false;
    seen_wait_cut := false;
    seen_mid_config := false;
    seen_leader_wait := false;
    seen_fallback_hold := false;
    seen_unread_hold := false;
  endstartstate;
endruleset;

-- EVENTS

ruleset i: die_t do
  rule "end of the all-on"
    !die[i].ended
  ==>
    ends := open_span(ends);
    die[i].ended := true;
    if SWITCH_DUE then die[i].allon := true; endif;
    if shed(die[i].config) | held(i) then make_due(i); endif;
    if !OLD_RULE & !SWITCH_DUE & exists e: die_t do
         die[e].ended & die[e].due & !shed(die[e].config)
       endexists
       & exists e: die_t do
         die[e].ended & !die[e].due & die[e].go_seen = false & die[e].pending
       endexists then
      seen_go_split := true;
    endif;
    if forall e: die_t do die[e].ended endforall then ends := S_DONE; endif;
  endrule;

  rule "CONFIG delivered"
    !die[i].delivered & !span_over(delivery)
  ==>
    delivery := open_span(delivery);
    die[i].delivered := true;
    if i != 0 then
      die[i].pending := true;
      if die[i].wait_over then late := true; endif;
      if die[i].committed_shed
         & exists e: die_t do waiting(e) & die[e].wait >= 5 endexists
         & exists e: die_t do waiting(e) & die[e].wait < 5 endexists then
        seen_mid_config := true;
      endif;
    endif;
    if forall e: die_t do die[e].delivered endforall then delivery := S_DONE; endif;
  endrule;

  -- Every receiver takes the GO within a few cycles. The leader's own
  -- read-back is one of them.
  rule "GO delivered"
    go_sent & !die[i].go_seen & !span_over(go_line)
  ==>
    go_line := open_span(go_line);
    die[i].go_seen := true;
    if die[i].pending & die[i].delivered then die[i].go := true; endif;
    if forall e: die_t do die[e].go_seen endforall then go_line := S_DONE; endif;
  endrule;
endruleset;

-- Two ACK frames go ahead of the GO, which take about eight frames at the
-- reset bit time.
rule "GO sent"
  !go_sent & go_line = S_IDLE & delivery = S_DONE & acks = ACK_FRAMES & die[0].pending
==>
  go_sent := true;
  if go_start then die[0].go := true; endif;
endrule;

-- FRAMES
-- Frame starts of the dies lie within 3 counts and are taken one die at a
-- time. F is chosen at the first of them. Before the first end of the
-- all-on at most one frame start passes.

ruleset i: die_t; unread: boolean; mark: boolean; f: boolean do
  rule "frame start"
    !die[i].started
    & (any_started() | may_cross() & (any_ended() | !pre))
    & (!unread | i != 0 & !die[i].fallback & die[i].flag & unreadable(closing_pulse()))
    & (!mark | i = 0)
    & (!f | !any_started() & !f_done
       & (stage = ST_HELD | settled()))
  ==>
    if !any_started() then
      ends := cross(ends);
      delivery := cross(delivery);
      go_line := cross(go_line);
      if !any_ended() then pre := true; endif;
      f_now := f;
      if f then
        f_done := true;
        if exists a: die_t do exists b: die_t do
             waiting(a) & waiting(b) & die[a].wait != die[b].wait
           endexists endexists then
          seen_f_in_wait := true;
        endif;
      endif;
      if delivery = S_DONE & acks < ACK_FRAMES then acks := acks + 1; endif;
    endif;
    frame_start(i, unread, mark);
  endrule;
endruleset;

-- End of the capture margin, count capture_window_i + 16.
rule "margin ends"
  all_started() & may_cross() & any_ended()
==>
  for i: die_t do die[i].started := false; endfor;
  ends := cross(ends);
  delivery := cross(delivery);
  go_line := cross(go_line);
  f_now := false;
endrule;

-- INVARIANTS
-- A CONFIG already on the line at the leader's cancel reaches followers
-- after their switch, which then hold it without a GO. The lock
-- specification lists that case, so such runs are explored but not
-- checked unless LATE_CONFIG is set.

invariant "one configuration at every frame start"
  waived |
  forall a: die_t do forall b: die_t do
    die[a].started = die[b].started & switching(a) & switching(b)
    -> slots(die[a].config) = slots(die[b].config)
  endforall endforall;

-- With phases shed, a drop whose F falls while some dies hold and others
-- do not switches on the others only, and every die ends in the full set
-- with two epochs. The lock specification lists that case, so the epoch
-- is not checked once a die has cancelled a drop with its GO and another
-- has switched it.

invariant "one configuration at the end"
  waived | !quiet() |
  forall a: die_t do
    slots(die[a].config) = slots(die[0].config) & !die[a].pending & !die[a].tristated
    & (die[a].config = die[0].config | f_cancel & f_commit)
  endforall;

liveness "the stack settles"
  quiet();

-- COVER
-- A cover that is never hit fails the run.

cover "leader marks"
  seen_mark;

cover "leader ends its wait unmarked"
  seen_leader_wait;

cover "D of two dies a frame apart"
  exists a: die_t do exists b: die_t do
    waiting(a) & waiting(b) & die[a].started = die[b].started & die[a].wait != die[b].wait
  endexists endexists;

cover "F in two waits a frame apart"
  seen_f_in_wait;

cover "commit switch ends a wait"
  OLD_RULE | SWITCH_DUE | seen_wait_cut;

cover "dies differ in the due mark from the GO"
  OLD_RULE | SWITCH_DUE | seen_go_split;

cover "follower holds after an unknown pulse"
  UNREAD = 0 | seen_unread_hold;

cover "die in fallback holds"
  seen_fallback_hold;

cover "CONFIG between two dies' D + 5 with phases shed"
  seen_mid_config;

cover "CONFIG withdrawn"
  delivery = S_GONE;

cover "drop cancelled on every die after its delivery"
  quiet() & !waived & delivery = S_DONE
  & forall i: die_t do die[i].config = FULL0 endforall;

cover "drop switched on every die"
  SWITCH_DUE | quiet() & forall i: die_t do die[i].config = DROP1 endforall;

cover "drop switched, then the full set on every die"
  quiet() & forall i: die_t do die[i].config = FULL1 endforall;
