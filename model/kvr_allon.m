-- A drop commit pending across the end of an all-on, at a leader and two followers.

const
  DIES: 3;
  OLD_RULE: false;               -- due only at the end of the all-on, and every full switch cancels
  MARK_LAST: 4;                  -- last count of its wait at which the leader marks
  SHED_WAIT: false;              -- a wait that switched with A in force not 0 cancels at every switch
  UNREAD: 1;                     -- pulses read as unknown: 0 none, 1 marked, 2 any while the leader is due
  LATE_CONFIG: false;            -- check a CONFIG still on the line at the leader's cancel
  ACK_FRAMES: 2;                 -- least frame starts from the CONFIG's delivery to the GO

type
  die_t: 0..DIES-1;              -- die 0 leads
  step_t: 0..6;                  -- frame starts since D
  ack_t: 0..ACK_FRAMES;
  config_t: enum { FULL0, SHED0, DROP1, FULL1 };  -- epoch and A in force
  pulse_t: enum { P_QUIET, P_PLAIN, P_MARKED };  -- leader's pulse, P_PLAIN while it is due
  span_t: enum { S_IDLE, S_OPEN, S_CROSSED, S_DONE, S_GONE };
  go_t: enum { G_WAIT, G_DONE, G_GONE };

  die_rec: record
    ended: boolean;              -- own end of the all-on seen
    window_shut: boolean;        -- window after the end closed
    delivered: boolean;          -- CONFIG delivered, on the leader its read-back
    pending: boolean;            -- drop commit held, on the leader from its start
    go: boolean;
    config: config_t;
    due: boolean;                -- share unit's full-set-due mark
    flag: boolean;               -- lock unit's due flag of the running frame
    wait: step_t;
    hold: boolean;
    shed_wait: boolean;          -- a switch of this wait found A in force not 0
    tristated: boolean;          -- at F without GO
    wait_over: boolean;          -- wait ended with a full switch
    started: boolean;            -- frame start of the running frame passed
  end;

var
  die: array[die_t] of die_rec;
  f_near: boolean;               -- CONFIG and GO delivered long before, F can fall anywhere
  ends: span_t;                  -- ends of the all-on and the windows after them
  delivery: span_t;              -- the CONFIG on the line
  go_line: go_t;
  acks: ack_t;                   -- frame starts since the CONFIG's delivery
  pulse_now: pulse_t;            -- leader's pulse of its running frame
  pulse_last: pulse_t;           -- and of the frame before
  early: boolean;                -- leader's read-back came before its end
  pre: boolean;                  -- a frame start passed before any end
  f_now: boolean;                -- the running frame started at F
  f_done: boolean;
  late: boolean;                 -- a follower took the CONFIG after its wait ended
  waived: boolean;               -- and the leader cancelled, or cancelled as it was delivered
  window_due: boolean;           -- a follower became due in its window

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

function held(i: die_t): boolean;
begin
  return die[i].pending & die[i].delivered;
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

-- Each group of events lies within a few cycles, so it can straddle one
-- frame start or one end of the capture margin, never two.
function may_cross(): boolean;
begin
  return ends != S_CROSSED & delivery != S_CROSSED;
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
  return ends = S_DONE & (delivery = S_DONE | delivery = S_GONE) & go_line != G_WAIT
    & forall i: die_t do
        !waiting(i) & !die[i].hold & !full_due(i) & !die[i].flag
      endforall;
end;

function quiet(): boolean;
begin
  return settled() & f_done & !f_now;
end;

procedure check_ends();
begin
  if forall i: die_t do die[i].ended & die[i].window_shut endforall then
    ends := S_DONE;
  endif;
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
  return UNREAD = 1 & p = P_MARKED | UNREAD = 2 & p != P_QUIET;
end;

-- FRAME START

procedure frame_start(i: die_t; unread: boolean);
  var pulse: pulse_t;
  var closing: boolean;
  var from_mark: boolean;
  var hold_start: boolean;
  var full: boolean;
  var commit: boolean;
begin
  -- reading of the closing frame
  pulse := closing_pulse();
  closing := die[i].flag;
  die[i].started := true;
  from_mark := false;
  hold_start := false;
  if i = 0 then
    from_mark := pulse_now = P_MARKED;
  elsif closing then
    from_mark := pulse = P_MARKED & !unread;
    hold_start := unread & !die[i].hold;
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
  elsif waiting(i) then
    if die[i].wait = 5 then
      full := true;
      die[i].hold := true;
    elsif die[i].wait = 6 then
      full := true;
      die[i].hold := false;
      undefine die[i].wait;
    endif;
  endif;

  -- cancel, A in force taken before the switch
  if full & die[i].pending then
    if OLD_RULE | shed(die[i].config) | from_mark | hold_start
       | SHED_WAIT & die[i].shed_wait then
      die[i].pending := false;
      die[i].go := false;
      if i = 0 then
        if delivery = S_IDLE then delivery := S_GONE; endif;
        if (late | delivery != S_DONE & delivery != S_GONE) & !LATE_CONFIG then
          waived := true;
        endif;
        if go_line = G_WAIT then go_line := G_GONE; endif;
      endif;
    endif;
  endif;

  if full & !waiting(i) then die[i].wait_over := true; endif;
  if SHED_WAIT & full & shed(die[i].config) then die[i].shed_wait := true; endif;
  if !waiting(i) then die[i].shed_wait := false; endif;

  -- switch at F
  commit := false;
  if f_now & die[i].pending then
    if die[i].go then
      die[i].config := DROP1;
      die[i].hold := false;
      commit := true;
    else
      die[i].tristated := true;
    endif;
    die[i].pending := false;
    die[i].go := false;
  endif;
  if full & !commit then die[i].config := full_of(die[i].config); endif;

  -- share unit
  if full then die[i].due := false; endif;
  if !shed(die[i].config) & !held(i) then die[i].due := false; endif;

  -- leader's pulse
  if i = 0 then
    pulse_last := pulse_now;
    if full_due(0) & !full & !(die[0].pending & go_line = G_WAIT)
       & (!waiting(0) | die[0].wait <= MARK_LAST) then
      pulse_now := P_MARKED;
    elsif full_due(0) then
      pulse_now := P_PLAIN;
    else
      pulse_now := P_QUIET;
    endif;
  endif;

  die[i].flag := full_due(i);
end;

-- STARTSTATES
-- F lies more than 500 frames after the CONFIG's delivery. When the CONFIG
-- and the GO came long before the all-on, F can fall anywhere. Otherwise
-- the delivery comes near the end of the all-on or later, and F after
-- every wait.

ruleset a_shed: boolean; near: boolean do
  startstate "drop pending at an all-on"
  begin
    for i: die_t do
      undefine die[i];
      die[i].ended := false;
      die[i].window_shut := i = 0 | OLD_RULE;
      die[i].delivered := near;
      die[i].pending := near | i = 0;
      die[i].go := near;
      if a_shed then die[i].config := SHED0; else die[i].config := FULL0; endif;
      die[i].due := false;
      die[i].flag := false;
      die[i].hold := false;
      die[i].shed_wait := false;
      die[i].tristated := false;
      die[i].wait_over := false;
      die[i].started := false;
    endfor;
    f_near := near;
    ends := S_IDLE;
    if near then delivery := S_DONE; else delivery := S_IDLE; endif;
    if near then go_line := G_DONE; else go_line := G_WAIT; endif;
    acks := 0;
    pulse_now := P_QUIET;
    pulse_last := P_QUIET;
    undefine early;
    pre := false;
    f_now := false;
    f_done := false;
    late := false;
    waived := false;
    window_due := false;
  endstartstate;
endruleset;

-- EVENTS

ruleset i: die_t do
  rule "end of the all-on"
    !die[i].ended
  ==>
    ends := open_span(ends);
    die[i].ended := true;
    if i = 0 then early := held(0); endif;
    if shed(die[i].config) | held(i) then make_due(i); endif;
    check_ends();
  endrule;

  -- The window spans BIT_CYCLES, at least 4 x LINE_DELAY + 8, and a
  -- follower's delivery lags its end by at most about 2 x LINE_DELAY + 3
  -- when the leader's read-back came before the leader's end. The model
  -- takes that as given and closes no such window before the delivery.
  rule "window after the end closes"
    i != 0 & die[i].ended & !die[i].window_shut & die[0].ended & (!early | die[i].delivered)
  ==>
    die[i].window_shut := true;
    check_ends();
  endrule;

  rule "CONFIG delivered"
    !die[i].delivered & delivery != S_DONE & delivery != S_GONE
  ==>
    delivery := open_span(delivery);
    die[i].delivered := true;
    if i != 0 then
      die[i].pending := true;
      if die[i].wait_over then late := true; endif;
      if !OLD_RULE & die[i].ended & !die[i].window_shut then
        make_due(i);
        window_due := true;
      endif;
    endif;
    if forall e: die_t do die[e].delivered endforall then delivery := S_DONE; endif;
  endrule;
endruleset;

-- GO reaches every receiver together. Two ACK frames go ahead of it, which
-- take about eight frames at the reset bit time.
rule "GO delivered"
  go_line = G_WAIT & delivery = S_DONE & acks = ACK_FRAMES & die[0].pending
==>
  for i: die_t do
    if die[i].pending then die[i].go := true; endif;
  endfor;
  go_line := G_DONE;
endrule;

-- FRAMES
-- Frame starts of the dies lie within 3 counts and are taken one die at a
-- time. F is chosen at the first of them. Before the first end of the
-- all-on at most one frame start passes.

ruleset i: die_t; unread: boolean; f: boolean do
  rule "frame start"
    !die[i].started
    & (any_started() | may_cross() & (any_ended() | !pre))
    & (!unread | i != 0 & die[i].flag & unreadable(closing_pulse()))
    & (!f | !any_started() & !f_done & any_ended() & (f_near | settled()))
  ==>
    if !any_started() then
      ends := cross(ends);
      delivery := cross(delivery);
      if !any_ended() then pre := true; endif;
      f_now := f;
      if f then f_done := true; endif;
      if delivery = S_DONE & acks < ACK_FRAMES then acks := acks + 1; endif;
    endif;
    frame_start(i, unread);
  endrule;
endruleset;

-- End of the capture margin, count capture_window_i + 16.
rule "margin ends"
  all_started() & may_cross() & any_ended()
==>
  for i: die_t do die[i].started := false; endfor;
  ends := cross(ends);
  delivery := cross(delivery);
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

invariant "one configuration at the end"
  waived | !quiet() |
  forall a: die_t do
    die[a].config = die[0].config & !die[a].pending & !die[a].tristated
  endforall;

liveness "the stack settles"
  quiet();

-- COVER
-- A cover that is never hit fails the run.

cover "follower due in its window"
  OLD_RULE | window_due;

cover "leader marks"
  pulse_now = P_MARKED;

cover "D of two dies a frame apart"
  exists a: die_t do exists b: die_t do
    waiting(a) & waiting(b) & die[a].started = die[b].started & die[a].wait != die[b].wait
  endexists endexists;

cover "follower holds after an unknown pulse"
  UNREAD = 0 | exists i: die_t do die[i].hold & die[i].wait < 5 endexists;

cover "CONFIG withdrawn"
  delivery = S_GONE;

cover "drop cancelled on every die after its delivery"
  quiet() & !waived & delivery = S_DONE
  & forall i: die_t do die[i].config = FULL0 endforall;

cover "drop switched on every die"
  quiet() & forall i: die_t do die[i].config = DROP1 endforall;

cover "drop switched, then the full set on every die"
  quiet() & forall i: die_t do die[i].config = FULL1 endforall;
