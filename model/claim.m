-- Claim arbitration on the shared drive-enable line, cycle level
--
-- Each controller runs on its own clock of the same nominal frequency, so their
-- edges alternate, and the order may swap SLIP_MAX times as one clock drifts
-- past the other. Both are standbys whose heartbeat timeout may run out at
-- any edge, so the model starts their claims at every relative offset. Every
-- flop takes its value at the edge from the state before it, as in the
-- ownership unit: the claim is a register, and the line passes two flops before
-- the state machine reads it. A first flop can go metastable only when the line
-- moved just before its own edge, so a late sample, the line's level from
-- before that move, is allowed only at the controller whose edge comes second
-- in the cycle, right after the other's edge moved the line. A release of the
-- open-drain line rises slowly through the pull-up, so a first flop may also
-- read it asserted once more at its next edge, its own release included.

const
  SYNC: 2;          -- synchronizer depth in cycles
  HOLDOFF: 1;       -- released reads before a claim, one tick in every cycle
  PULSE_ID0: 10;    -- claim pulse of ID 0, cycles
  PULSE_ID1: 4;     -- claim pulse of ID 1, shorter
  DRAIN: 3;         -- cycles after the pulse whose reads are ignored
  WINDOW: 2;        -- reads that must all show the line released
  CONFIRM: 8;       -- cycles a winner waits to read its own claim
  LATE_MAX: 8;      -- late samples per synchronizer per claim, 8 for any edge
  SLIP_MAX: 15;     -- swaps of the edge order in a run

type
  id_t: 0..1;
  state_t: enum {HOLD, PULSE, DRAIN_STEP, WINDOW_STEP, CONFIRM_STEP, OWNER, STOPPED};
  count_t: 0..15;

  ctrl_t: record
    state: state_t;
    claim: boolean;
    drive: boolean;
    sync: array [1..SYNC] of boolean;
    prev: boolean;   -- line level before this controller's previous edge
    rival: boolean;  -- the other claim was seen high during this claim
    step: count_t;
    holdoff: 0..HOLDOFF;
    late: 0..LATE_MAX;
    claims: 0..2;
  end;

var
  ctrl: array [id_t] of ctrl_t;
  first: id_t;     -- controller whose edge comes first in each cycle
  ahead: boolean;  -- the first controller has had its edge of this cycle
  before: boolean; -- line level before the latest edge
  slips: 0..SLIP_MAX;
  alone: boolean;  -- a controller backed off although the other never claimed

function line(): boolean;
begin
  return ctrl[0].claim | ctrl[1].claim;
end;

function pulse_len(i: id_t): count_t;
begin
  if i = 0 then return PULSE_ID0; else return PULSE_ID1; endif;
end;

function can_start(i: id_t): boolean;
begin
  return ctrl[i].state = HOLD & ctrl[i].holdoff = HOLDOFF & ctrl[i].claims < 2;
end;

ruleset leader: id_t do
startstate
  for i: id_t do
    ctrl[i].state := HOLD;
    ctrl[i].claim := false;
    ctrl[i].drive := false;
    for s: 1..SYNC do ctrl[i].sync[s] := false; endfor;
    ctrl[i].prev := false;
    ctrl[i].rival := false;
    ctrl[i].step := 0;
    ctrl[i].holdoff := 0;
    ctrl[i].late := 0;
    ctrl[i].claims := 0;
  endfor;
  first := leader;
  ahead := false;
  before := false;
  slips := 0;
  alone := false;
endstartstate;
endruleset;

-- One clock edge of controller i. A standby whose holdoff has run out starts
-- its claim at this edge when start is chosen, which stands for its heartbeat
-- timeout running out now. When late is chosen, the first flop takes the
-- level from before the other controller's edge, or the asserted level of a
-- release since its own previous edge.
ruleset i: id_t; start: boolean; late: boolean do
  rule "clock edge"
    ((i = first & !ahead) | (i != first & ahead)) &
    (start -> can_start(i)) &
    (late -> (((i != first & line() != before) | (ctrl[i].prev & !line())) &
              ctrl[i].late < LATE_MAX))
  ==>
  var read: boolean;
      level: boolean;
  begin
    read := ctrl[i].sync[SYNC];
    level := line();

    -- Holdoff runs in every state, as in the unit
    if read then
      ctrl[i].holdoff := 0;
    elsif ctrl[i].holdoff < HOLDOFF then
      ctrl[i].holdoff := ctrl[i].holdoff + 1;
    endif;

    if ctrl[1 - i].claim then
      ctrl[i].rival := true;
    endif;

    switch ctrl[i].state
    case HOLD:
      if start then
        ctrl[i].state := PULSE;
        ctrl[i].step := 0;
        ctrl[i].late := 0;
        ctrl[i].rival := ctrl[1 - i].claim;
        ctrl[i].claims := ctrl[i].claims + 1;
      endif;
    case PULSE:
      if ctrl[i].step = pulse_len(i) - 1 then
        ctrl[i].state := DRAIN_STEP;
        ctrl[i].step := 0;
      else
        ctrl[i].step := ctrl[i].step + 1;
      endif;
    case DRAIN_STEP:
      if ctrl[i].step = DRAIN - 1 then
        ctrl[i].state := WINDOW_STEP;
        ctrl[i].step := 0;
      else
        ctrl[i].step := ctrl[i].step + 1;
      endif;
    case WINDOW_STEP:
      if read then
        ctrl[i].state := HOLD;
        ctrl[i].step := 0;
        if !ctrl[i].rival then
          alone := true;
        endif;
      elsif ctrl[i].step = WINDOW - 1 then
        ctrl[i].state := CONFIRM_STEP;
        ctrl[i].step := 0;
      else
        ctrl[i].step := ctrl[i].step + 1;
      endif;
    case CONFIRM_STEP:
      if read then
        ctrl[i].state := OWNER;
        ctrl[i].step := 0;
      elsif ctrl[i].step = CONFIRM - 1 then
        ctrl[i].state := HOLD;
        ctrl[i].step := 0;
        ctrl[i].holdoff := 0;
      else
        ctrl[i].step := ctrl[i].step + 1;
      endif;
    else
    endswitch;

    -- Pad registers follow the next state
    ctrl[i].claim := ctrl[i].state = PULSE | ctrl[i].state = CONFIRM_STEP |
                     ctrl[i].state = OWNER;
    ctrl[i].drive := ctrl[i].state = OWNER;

    -- Synchronizer, from the line as it was before this edge
    for s := SYNC to 2 by -1 do ctrl[i].sync[s] := ctrl[i].sync[s - 1]; endfor;
    if late then
      ctrl[i].sync[1] := before | (ctrl[i].prev & !level);
      ctrl[i].late := ctrl[i].late + 1;
    else
      ctrl[i].sync[1] := level;
    endif;
    before := level;
    ctrl[i].prev := level;

    ahead := !ahead;
  end;
endruleset;

-- The clocks drift by up to 1,000 ppm, so the other controller's edge comes
-- first from some cycle on
rule "clock drifts"
  !ahead & slips < SLIP_MAX
==>
begin
  first := 1 - first;
  slips := slips + 1;
end;

-- The owner dies and releases its pins at once
ruleset i: id_t do
  rule "owner dies"
    ctrl[i].state = OWNER
  ==>
  begin
    ctrl[i].state := STOPPED;
    ctrl[i].claim := false;
    ctrl[i].drive := false;
    ctrl[i].step := 0;
  end;
endruleset;

invariant "at most one controller drives"
  !(ctrl[0].drive & ctrl[1].drive);

invariant "at most one controller wins"
  !((ctrl[0].state = CONFIRM_STEP | ctrl[0].state = OWNER) &
    (ctrl[1].state = CONFIRM_STEP | ctrl[1].state = OWNER));

-- Both controllers may lose a race twice, but only to the other's claim. A
-- controller that backs off on its own pulse, as with a drain too short for a
-- late sample, leaves a run in which nobody can drive.
liveness "a claim race ends with an owner"
  ctrl[0].drive | ctrl[1].drive | ctrl[0].state = STOPPED | ctrl[1].state = STOPPED |
  (ctrl[0].claims = 2 & ctrl[1].claims = 2 & ctrl[0].state = HOLD & ctrl[1].state = HOLD &
   !alone);
