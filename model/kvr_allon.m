-- A drop commit pending across the end of an all-on, at a leader and two followers.

const
  DIES: 3;
  OLD_RULE: false;               -- due also from the CONFIG, no take flag, rule 2 held back by the due flag only
  UNREAD: 2;                     -- pulses of a due frame a follower may read as unknown: 0 none, 1 marked, 2 any
  LATE_CONFIG: false;            -- check a CONFIG still on the line at the leader's cancel
  ACK_FRAMES: 2;                 -- least frame starts from the CONFIG's delivery to the GO

  -- cases the rule leaves open, off by default
  NO_MARK: false;                -- the leader may leave out every mark it could send
  MISREAD: false;                -- a follower may read the pulse of a take frame that is not due as unknown
  SECOND_ALLON: false;           -- a second all-on after the first has ended on every die
  FALSE_MARK: false;             -- a follower may read a plain pulse as marked in a take frame
  RECOMMIT_SHED: false;          -- a recommit after a missed GO carries A in force, not 0

  LEADER_FRAMES: 6;              -- frame starts after the end that clear the take flag
  FOLLOWER_FRAMES: 8;

type
  die_t: 0..DIES-1;              -- die 0 leads
  step_t: 0..6;                  -- frame starts since D
  since_t: 0..FOLLOWER_FRAMES;   -- frame starts since the end of the last all-on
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
    config: config_t;
    due: boolean;                -- share unit's full-set-due flag
    take: boolean;               -- share unit's take flag
    since: since_t;              -- undefined before the end
    flag: boolean;               -- lock unit's due flag of the running frame
    take_frame: boolean;         -- lock unit's take flag of the running frame
    wait: step_t;
    hold: boolean;
    fallback: boolean;           -- reads every pulse as unknown
    tristated: boolean;          -- holds a commit it cannot switch
    wait_over: boolean;          -- a wait ended with a full switch before the CONFIG
    started: boolean;            -- frame start of the running frame passed
    past_f: boolean;             -- frame start F passed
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
  near: boolean;                 -- F within the leader's take window, or before an end
  ends: span_t;                  -- ends of the first all-on
  starts_again: span_t;          -- starts of the second all-on
  ends_again: span_t;            -- and its ends
  delivery: span_t;              -- the CONFIG on the line
  go_line: span_t;               -- the GO on the line
  go_sent: boolean;              -- GO started at the leader
  acks: ack_t;                   -- frame starts since the CONFIG's delivery
  confirm: boolean;              -- the leader asked for the full set by rule 1 or 2
  pulse_now: pulse_t;            -- leader's pulse of its running frame
  pulse_last: pulse_t;           -- and of the frame before
  pre: boolean;                  -- a frame start passed before any end
  f_now: boolean;                -- the running frame started at F
  f_done: boolean;
  late: boolean;                 -- a follower took the CONFIG after its wait ended
  waived: boolean;               -- and the leader cancelled, or cancelled as it was delivered
  f_cancel: boolean;             -- with phases shed a full switch cancelled a drop held with its GO
  f_commit: boolean;             -- and another die switched it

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

-- Under the old rule a drop counts towards the due flag once its CONFIG is
-- held.
function held(i: die_t): boolean;
begin
  return OLD_RULE & die[i].pending & die[i].delivered & shed_commit();
end;

function running_out(i: die_t): boolean;
begin
  return die[i].ended & !die[i].in_allon;
end;

function full_due(i: die_t): boolean;
begin
  return running_out(i) & die[i].due & (shed(die[i].config) | held(i));
end;

function take_out(i: die_t): boolean;
begin
  return running_out(i) & die[i].take & shed(die[i].config);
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

function take_possible(): boolean;
begin
  return exists i: die_t do !shed(die[i].config) endexists & shed_commit();
end;

function may_mark(): boolean;
begin
  return !mute & (full_due(0) | take_out(0)) & !exchange();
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

function settled(): boolean;
begin
  return ends = S_DONE & span_over(delivery) & span_over(go_line)
    & pulse_now = P_PLAIN & pulse_last = P_PLAIN
    & (starts_again = S_IDLE | ends_again = S_DONE)
    & !die[0].take
    & forall i: die_t do
        !waiting(i) & !die[i].hold & !full_due(i) & !die[i].flag
      endforall;
end;

function quiet(): boolean;
begin
  return settled() & f_done & !f_now;
end;

-- The leader's last frame start for a mark: its sixth after the end with
-- the take flag, or D + 4 in its wait.
function last_chance(): boolean;
begin
  return pulse_now != P_MARKED
    & (take_out(0) & die[0].since = LEADER_FRAMES - 1
       | waiting(0) & die[0].wait = 3);
end;

function must_mark(): boolean;
begin
  return !NO_MARK & may_mark() & last_chance();
end;

-- A rise before the end of the margin sets the flag of the running frame,
-- and a later one the flag of the next.
procedure make_due(i: die_t);
begin
  if shed(die[i].config) | held(i) then die[i].due := true; endif;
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

procedure frame_start(i: die_t; unread_pick: boolean; mark: boolean;
                      window: boolean; fake: boolean);
  var pulse: pulse_t;
  var closing: boolean;
  var closing_take: boolean;
  var unread: boolean;
  var from_mark: boolean;
  var hold_start: boolean;
  var full: boolean;
  var commit: boolean;
  var cancel: boolean;
  var marking: boolean;
  var last: boolean;
  var was_shed: boolean;
  var taking: boolean;
begin
  -- The leader's mark follows the share unit's outputs in the frame start
  -- cycle, before this frame start acts on them.
  marking := i = 0 & mark & may_mark();
  last := i = 0 & last_chance();
  cover "leader marks from its take flag" OLD_RULE | marking & !full_due(0);

  -- reading of the closing frame
  pulse := closing_pulse();
  closing := die[i].flag;
  closing_take := die[i].take_frame;
  unread := unread_pick | die[i].fallback & (closing | MISREAD);
  die[i].started := true;
  from_mark := false;
  hold_start := false;
  if i = 0 then
    from_mark := pulse_now = P_MARKED;
  elsif closing | closing_take then
    from_mark := pulse = P_MARKED & !unread | fake;
    hold_start := closing & unread & !die[i].hold;
    cover "follower takes a mark in a frame that is not due" OLD_RULE | from_mark & !closing;
    cover "die in fallback holds" hold_start & die[i].fallback;
    cover "follower holds after an unknown pulse" UNREAD = 0 | hold_start & !die[i].fallback;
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
    undefine die[i].wait;
  endif;
  if waiting(i) then
    if die[i].wait = 5 then
      full := true;
      die[i].hold := true;
    elsif die[i].wait = 6 then
      full := true;
      die[i].hold := false;
      undefine die[i].wait;
      cover "leader ends its wait unmarked" i = 0;
    endif;
  endif;

  -- Every full switch cancels a pending shed commit. Otherwise the commit
  -- switch at F wins, ends the hold and leaves the wait running.
  cancel := full & die[i].pending & shed_commit();
  commit := f_now & die[i].pending & die[i].go & !cancel;
  if cancel & die[i].go then f_cancel := true; endif;
  if commit then f_commit := true; endif;
  if cancel then
    die[i].pending := false;
    die[i].go := false;
    if i = 0 then leader_cancel(); endif;
  endif;
  if full & !waiting(i) & !die[i].delivered then die[i].wait_over := true; endif;
  if full & i = 0 then die[i].full_seen := true; endif;

  -- switch at F
  was_shed := shed(die[i].config);
  if f_now & die[i].pending then
    if commit then
      cover "commit switch inside a wait" waiting(i);
      die[i].config := target;
      die[i].hold := false;
      die[i].tristated := false;
    else
      die[i].tristated := true;
    endif;
    die[i].pending := false;
    die[i].go := false;
  endif;
  if full & !commit then die[i].config := full_of(die[i].config); endif;

  -- share unit
  if running_out(i) & die[i].since < FOLLOWER_FRAMES then
    die[i].since := die[i].since + 1;
  endif;
  if full then
    die[i].due := false;
    die[i].take := false;
  endif;
  if !shed(die[i].config) & !held(i) then die[i].due := false; endif;
  taking := !OLD_RULE & commit & !was_shed & shed(die[i].config)
    & running_out(i) & (near | window);
  cover "a follower's take flag without the leader's" OLD_RULE | taking & window;
  if taking then die[i].take := true; endif;
  if running_out(i)
     & (i = 0 & die[i].since >= LEADER_FRAMES
        | die[i].since >= FOLLOWER_FRAMES) then
    die[i].take := false;
  endif;

  -- leader's pulse
  if i = 0 then
    pulse_last := pulse_now;
    if marking & !full then
      pulse_now := P_MARKED;
      cover "leader marks" true;
      cover "leader marks at its last frame start" NO_MARK | last;
    else
      pulse_now := P_PLAIN;
    endif;
  endif;

  die[i].flag := full_due(i);
  die[i].take_frame := take_out(i);

  -- The count matters only up to F and while the take flag is set. An end
  -- two frame starts before F leaves F outside every window.
  if running_out(i) & !die[i].take & (die[i].past_f | die[i].since >= 2) then
    die[i].since := FOLLOWER_FRAMES;
  endif;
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
  var mute_v: boolean;
  begin
    -- The missed GO is checked with every frame held before the all-on,
    -- and the leader's own GO matters only while the GO is out.
    stage_v := st;
    fallback_v := fb;
    mute_v := silent;
    if miss then
      stage_v := ST_HELD;
      fallback_v := false;
    endif;
    go_v := leader_go & stage_v != ST_HELD;

    for i: die_t do
      undefine die[i];
      die[i].ended := false;
      die[i].delivered := stage_v != ST_NO_CONFIG;
      die[i].go_seen := stage_v = ST_HELD;
      die[i].pending := stage_v != ST_NO_CONFIG | i = 0;
      die[i].go := stage_v = ST_HELD;
      if miss & i = 1 | !miss & !a_shed then
        die[i].config := FULL0;
      else
        die[i].config := SHED0;
      endif;
      die[i].due := false;
      die[i].take := false;
      die[i].flag := false;
      die[i].take_frame := false;
      die[i].hold := false;
      die[i].fallback := fallback_v & i = DIES - 1;
      die[i].tristated := miss & i = 1;
      die[i].wait_over := false;
      die[i].started := false;
      die[i].past_f := false;
      die[i].in_allon := false;
      die[i].ended_again := false;
      die[i].full_seen := false;
    endfor;
    stage := stage_v;
    go_start := go_v;
    missed := miss;
    if miss & !RECOMMIT_SHED then target := FULL1; else target := DROP1; endif;
    mute := mute_v;
    near := false;
    ends := S_IDLE;
    starts_again := S_IDLE;
    ends_again := S_IDLE;
    if stage_v = ST_NO_CONFIG then delivery := S_IDLE; else delivery := S_DONE; endif;
    if stage_v = ST_HELD then go_line := S_DONE; else go_line := S_IDLE; endif;
    go_sent := stage_v = ST_HELD;
    if stage_v = ST_NO_CONFIG then acks := 0; else acks := ACK_FRAMES; endif;
    confirm := false;
    pulse_now := P_PLAIN;
    pulse_last := P_PLAIN;
    pre := false;
    f_now := false;
    f_done := false;
    late := false;
    waived := false;
    f_cancel := false;
    f_commit := false;
  endstartstate;
endruleset;

-- EVENTS

-- A die whose end comes after its F is late and due. The windows of
-- 128 and 256 cycles exceed the skew of F - end between two dies, so any
-- late die puts F inside every die's window.
ruleset i: die_t do
  rule "end of the all-on"
    !die[i].ended & (!die[i].past_f | near)
  ==>
    ends := open_span(ends);
    die[i].ended := true;
    die[i].since := 0;
    make_due(i);
    if forall e: die_t do die[e].ended endforall then ends := S_DONE; endif;
  endrule;

  rule "second all-on starts"
    SECOND_ALLON & ends = S_DONE & !die[i].in_allon & !die[i].ended_again
  ==>
    starts_again := open_span(starts_again);
    die[i].in_allon := true;
    die[i].take := false;
    if forall e: die_t do die[e].in_allon | die[e].ended_again endforall then
      starts_again := S_DONE;
    endif;
  endrule;

  rule "second all-on ends"
    die[i].in_allon & starts_again = S_DONE
  ==>
    ends_again := open_span(ends_again);
    die[i].in_allon := false;
    die[i].ended_again := true;
    die[i].since := 0;
    make_due(i);
    if forall e: die_t do die[e].ended_again endforall then ends_again := S_DONE; endif;
  endrule;

  rule "CONFIG delivered"
    !die[i].delivered & !span_over(delivery)
  ==>
    delivery := open_span(delivery);
    die[i].delivered := true;
    if i != 0 then
      die[i].pending := true;
      if die[i].wait_over then late := true; endif;
      cover "CONFIG between two dies' D + 5 with phases shed"
        shed(die[i].config)
        & exists e: die_t do waiting(e) & die[e].wait >= 5 endexists
        & exists e: die_t do waiting(e) & die[e].wait < 5 endexists;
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

-- Rule 1 after a full switch, rule 2 with phases shed after the all-on.
-- The commit's F lies beyond the model, so it only keeps the exchange busy.
rule "leader asks for the full set"
  !confirm & !die[0].pending & running_out(0)
  & (die[0].full_seen
     | shed(die[0].config)
       & (mute | !full_due(0) & (OLD_RULE | !die[0].take)))
==>
  confirm := true;
endrule;

-- FRAMES
-- Frame starts of the dies lie within 3 counts and are taken one die at a
-- time. F is chosen at the first of them, and with it whether F lies in
-- the leader's take window. Before the first end of the all-on at most one
-- frame start passes.

ruleset i: die_t; unread: boolean; mark: boolean; f: boolean; n: boolean;
        w: boolean; fake: boolean do
  rule "frame start"
    !die[i].started
    & (any_started() | may_cross() & (any_ended() | !pre))
    & (!unread | i != 0 & !die[i].fallback
       & (die[i].flag & unreadable(closing_pulse())
          | MISREAD & die[i].take_frame))
    & (!mark | i = 0 & may_mark())
    & (mark | i != 0 | !must_mark())
    & (!f | !any_started() & !f_done
       & (stage = ST_HELD | settled()))
    & (!n | f & (!take_possible()
                 | !(die[0].ended & die[0].since >= 1) & (NO_MARK | !mute)))
    & (n | !f | ends = S_DONE & take_possible())
    & (!w | !OLD_RULE & i != 0 & (f_now & !near | f & !n)
       & die[i].ended & die[i].since = 0)
    & (!fake | FALSE_MARK & i != 0 & !unread & die[i].take_frame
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
        near := n;
        cover "F in two waits a frame apart"
          exists a: die_t do exists b: die_t do
            waiting(a) & waiting(b) & die[a].wait != die[b].wait
          endexists endexists;
      endif;
      if delivery = S_DONE & acks < ACK_FRAMES then acks := acks + 1; endif;
    endif;
    if f_now then die[i].past_f := true; endif;
    frame_start(i, unread, mark, w, fake);
  endrule;
endruleset;

-- End of the capture margin, count capture_window_i + 16.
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

  -- Past the round of F and the ends these no longer act.
  if ends = S_DONE then near := false; endif;
  pulse_last := P_PLAIN;
  if confirm then die[0].full_seen := false; endif;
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
-- A cover that is never hit fails the run. One that the chosen constants
-- cannot reach counts as hit.





cover "a late die and an early die with the take flag"
  OLD_RULE
  | exists a: die_t do exists b: die_t do
      die[a].take & die[b].ended & die[b].due & !die[b].take
    endexists endexists;


cover "rule 2 held back by the leader's flags"
  OLD_RULE
  | !mute & !confirm & !die[0].pending & running_out(0) & !die[0].full_seen
    & shed(die[0].config) & (die[0].due | die[0].take);


cover "D of two dies a frame apart"
  exists a: die_t do exists b: die_t do
    waiting(a) & waiting(b) & die[a].started = die[b].started & die[a].wait != die[b].wait
  endexists endexists;






cover "CONFIG withdrawn"
  delivery = S_GONE;

cover "drop cancelled on every die after its delivery"
  quiet() & !waived & !missed & delivery = S_DONE
  & forall i: die_t do die[i].config = FULL0 endforall;

cover "drop switched on every die"
  quiet() & !missed & forall i: die_t do die[i].config = DROP1 endforall;

cover "drop switched, then the full set on every die"
  quiet() & !missed & forall i: die_t do die[i].config = FULL1 endforall;

cover "recommit after a missed GO switched on every die"
  RECOMMIT_SHED
  | quiet() & missed & forall i: die_t do die[i].config = FULL1 endforall;
