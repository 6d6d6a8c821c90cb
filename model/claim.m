-- Claim arbitration on the shared drive-enable line, cycle level
--
-- Each controller runs on its own clock of the same nominal frequency, so their
-- edges alternate, and the order may swap SLIP_MAX times as one clock drifts
-- past the other. Both are standbys whose heartbeat timeout may run out at
-- any edge, so the model starts their claims at every relative offset. Every
-- flop takes its value at the edge from the state before it, as in the
-- ownership unit: the claim is a register, and the line passes two flops before
-- the state machine reads it.
--
-- The line between the two pads has a delay. A claim of ID i reaches the
-- other pad after a lag of its own controller's edges, LAGi or one more,
-- which stands for a delay from LAGi to LAGi + 1 cycles at any phase of the
-- two clocks. make model runs every lag up to DELAY - 1 in both directions
-- alike and the two extremes apart. When the edge order swaps, the lag that
-- the new first controller reads may fall by one and the other rise by one,
-- and one step of a lag in a run stands for the phase passing the fraction of
-- the delay. A release of the open-drain line rises slowly through the
-- pull-up, so at each pad the line may read asserted for the rest of the
-- DELAY cycles after both claims have gone, the controller's own release
-- included. On top of that a first flop may take the level from before the
-- latest arrival at its pad (a late sample), or read a release as asserted
-- once more.

const
  SYNC: 2;          -- synchronizer depth in cycles
  HOLDOFF: 1;       -- released reads before a claim, one tick in every cycle
  PULSE_ID0: 20;    -- claim pulse of ID 0, cycles
  PULSE_ID1: 4;     -- claim pulse of ID 1, shorter
  DRAIN: 11;        -- cycles after the pulse whose reads are ignored
  WINDOW: 2;        -- reads that must all show the line released
  CONFIRM: 8;       -- cycles a winner waits to read its own claim
  LATE_MAX: 8;      -- late samples per synchronizer per claim, 8 for any edge
  SLIP_MAX: 2;      -- swaps of the edge order in a run
  DRIFT_MAX: 1;     -- steps of a lag in a run
  DELAY: 8;         -- longest line delay in cycles, rise of a release included
  LAG0: 0;          -- a run's lag of the claim of ID 0, LAG0 or one more
  LAG1: 0;          -- and of ID 1
  SKEW: 0;          -- edges by which a release reaches the other pad before
                    -- the assertion would, which the line must not do

type
  id_t: 0..1;
  state_t: enum {HOLD, PULSE, DRAIN_STEP, WINDOW_STEP, CONFIRM_STEP, OWNER, STOPPED};
  count_t: 0..31;
  lag_t: 0..DELAY;

  ctrl_t: record
    state: state_t;
    drive: boolean;
    sync: array [1..SYNC] of boolean;
    prev: boolean;   -- level this controller's first flop read at its previous edge
    rival: boolean;  -- the other claim reached this pad during this claim
    step: count_t;
    holdoff: 0..HOLDOFF;
    late: 0..LATE_MAX;
    claims: 0..2;
  end;

var
  ctrl: array [id_t] of ctrl_t;
  claim: array [id_t] of array [0..DELAY + 1] of boolean;  -- [0] now, [k] k edges back
  pad: array [id_t] of array [0..DELAY] of boolean;        -- both claims at the pad, [k] k + 1 edges back
  lag: array [id_t] of lag_t;                              -- edges from a claim to the other pad
  rise: array [id_t] of lag_t;                             -- extra edges of a release at the pad
  first: id_t;     -- controller whose edge comes first in each cycle
  ahead: boolean;  -- the first controller has had its edge of this cycle
  slips: 0..SLIP_MAX;
  drifts: 0..DRIFT_MAX;
  alone: boolean;  -- a controller backed off although the other never claimed
  chosen: boolean; -- the line's delays are set

function pulse_len(i: id_t): count_t;
begin
  if i = 0 then return PULSE_ID0; else return PULSE_ID1; endif;
end;

function can_start(i: id_t): boolean;
begin
  return ctrl[i].state = HOLD & ctrl[i].holdoff = HOLDOFF & ctrl[i].claims < 2;
end;

-- Both claims as they stand at pad i now, with the other's delayed
function at_pad(i: id_t; older: boolean): boolean;
var k: 0..DELAY + 1;
begin
  k := lag[1 - i];
  if older then k := k + 1; endif;
  if SKEW > 0 & k >= SKEW then
    return claim[i][0] | (claim[1 - i][k] & claim[1 - i][k - SKEW]);
  endif;
  return claim[i][0] | claim[1 - i][k];
end;

-- Level at pad i, with the slow rise of a release
function level(i: id_t; older: boolean): boolean;
var l: boolean;
begin
  l := at_pad(i, older);
  for k: 0..DELAY do
    if k < rise[i] then l := l | pad[i][k]; endif;
  endfor;
  return l;
end;

function lags_ok(l0: 0..DELAY + 1; l1: 0..DELAY + 1; r: lag_t): boolean;
begin
  return l0 >= LAG0 & l1 >= LAG1 & l0 <= LAG0 + 1 & l1 <= LAG1 + 1 &
         l0 + r <= DELAY & l1 + r <= DELAY;
end;

ruleset leader: id_t do
startstate
  for i: id_t do
    ctrl[i].state := HOLD;
    ctrl[i].drive := false;
    for s: 1..SYNC do ctrl[i].sync[s] := false; endfor;
    ctrl[i].prev := false;
    ctrl[i].rival := false;
    ctrl[i].step := 0;
    ctrl[i].holdoff := 0;
    ctrl[i].late := 0;
    ctrl[i].claims := 0;
    for k: 0..DELAY + 1 do claim[i][k] := false; endfor;
    for k: 0..DELAY do pad[i][k] := false; endfor;
    rise[i] := 0;
  endfor;
  lag[0] := LAG0;
  lag[1] := LAG1;
  chosen := false;
  first := leader;
  ahead := false;
  slips := 0;
  drifts := 0;
  alone := false;
endstartstate;
endruleset;

-- The line's lags, lengthened one edge at a time before the first edge
ruleset i: id_t do
  rule "lag longer"
    !chosen & lags_ok(lag[0] + (i = 0 ? 1 : 0), lag[1] + (i = 1 ? 1 : 0), rise[0])
  ==>
  begin
    lag[i] := lag[i] + 1;
  end;
endruleset;

-- A rise between none and the longest adds nothing to the checks, because a
-- longer release only makes a claim look longer
rule "slowest rise"
  !chosen & rise[0] = 0
==>
begin
  rise[0] := DELAY - (lag[0] > lag[1] ? lag[0] : lag[1]);
  rise[1] := rise[0];
  chosen := true;
end;

rule "line set"
  !chosen & lags_ok(lag[0], lag[1], rise[0])
==>
begin
  chosen := true;
end;

-- One clock edge of controller i. A standby whose holdoff has run out starts
-- its claim at this edge when start is chosen, which stands for its heartbeat
-- timeout running out now. When late is chosen, the first flop takes the
-- level from before the latest arrival of the other claim at its pad, or
-- reads a release since its previous edge as asserted.
ruleset i: id_t; start: boolean; late: boolean do
  rule "clock edge"
    chosen &
    ((i = first & !ahead) | (i != first & ahead)) &
    (start -> can_start(i)) &
    (late -> ((at_pad(i, true) != at_pad(i, false) | (ctrl[i].prev & !level(i, false))) &
              ctrl[i].late < LATE_MAX))
  ==>
  var read: boolean;
      now: boolean;
      seen: boolean;
  begin
    read := ctrl[i].sync[SYNC];
    now := level(i, false);
    if late then
      seen := level(i, true) | (ctrl[i].prev & !now);
    else
      seen := now;
    endif;

    -- Holdoff runs in every state, as in the unit
    if read then
      ctrl[i].holdoff := 0;
    elsif ctrl[i].holdoff < HOLDOFF then
      ctrl[i].holdoff := ctrl[i].holdoff + 1;
    endif;

    if claim[1 - i][lag[1 - i]] | claim[1 - i][lag[1 - i] + 1] then
      ctrl[i].rival := true;
    endif;

    switch ctrl[i].state
    case HOLD:
      if start then
        ctrl[i].state := PULSE;
        ctrl[i].step := 0;
        ctrl[i].late := 0;
        ctrl[i].rival := ctrl[i].rival | ctrl[i].sync[1] | ctrl[i].sync[SYNC] | now;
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
    if ctrl[i].state = HOLD then
      ctrl[i].rival := false;
    endif;

    -- Pad history, then the claim register follows the next state
    for k: 0..DELAY do
      if k < DELAY then pad[i][DELAY - k] := pad[i][DELAY - k - 1]; endif;
    endfor;
    pad[i][0] := at_pad(i, false);
    for k := DELAY + 1 to 1 by -1 do claim[i][k] := claim[i][k - 1]; endfor;
    claim[i][0] := ctrl[i].state = PULSE | ctrl[i].state = CONFIRM_STEP |
                   ctrl[i].state = OWNER;

    -- Entries that no read can reach are cleared, to keep the state space small
    for k: 0..DELAY + 1 do
      if k > (i = 0 ? LAG0 : LAG1) + 2 then claim[i][k] := false; endif;
      if k <= DELAY & k >= rise[i] then pad[i][k] := false; endif;
    endfor;
    ctrl[i].drive := ctrl[i].state = OWNER;

    -- Synchronizer, from the line as it was before this edge
    for s := SYNC to 2 by -1 do ctrl[i].sync[s] := ctrl[i].sync[s - 1]; endfor;
    ctrl[i].sync[1] := seen;
    if late & LATE_MAX < 8 then
      ctrl[i].late := ctrl[i].late + 1;
    endif;
    ctrl[i].prev := now;

    ahead := !ahead;
  end;
endruleset;

-- The clocks drift by up to 1,000 ppm, so the other controller's edge comes
-- first from some cycle on. The new first controller then reads the other's
-- claim one edge earlier in the cycle, and the other reads its claim one edge
-- later, unless the delay is whole cycles.
ruleset fall: boolean; climb: boolean do
  rule "clock drifts"
    chosen & !ahead & slips < SLIP_MAX &
    (fall -> lag[first] > (first = 0 ? LAG0 : LAG1)) &
    (climb -> lags_ok(lag[0] + (first = 0 ? 0 : 1), lag[1] + (first = 1 ? 0 : 1), rise[0]))
  ==>
  begin
    if fall then lag[first] := lag[first] - 1; endif;
    if climb then lag[1 - first] := lag[1 - first] + 1; endif;
    first := 1 - first;
    slips := slips + 1;
  end;
endruleset;

-- In between, the phase of the two clocks may pass the fraction of the delay,
-- which moves one lag by an edge. A later arrival is also a late sample, so
-- only DRIFT_MAX such steps are counted.
ruleset i: id_t; up: boolean do
  rule "lag drifts"
    chosen & !ahead & drifts < DRIFT_MAX &
    (up -> lags_ok(lag[0] + (i = 0 ? 1 : 0), lag[1] + (i = 1 ? 1 : 0), rise[0])) &
    (!up -> lag[i] > (i = 0 ? LAG0 : LAG1))
  ==>
  begin
    if up then lag[i] := lag[i] + 1; else lag[i] := lag[i] - 1; endif;
    drifts := drifts + 1;
  end;
endruleset;

-- The owner dies and releases its pins at once
ruleset i: id_t do
  rule "owner dies"
    ctrl[i].state = OWNER
  ==>
  begin
    ctrl[i].state := STOPPED;
    claim[i][0] := false;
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
-- controller that backs off on its own release, as with a drain too short for
-- the rise and a late sample, leaves a run in which nobody can drive.
liveness "a claim race ends with an owner"
  ctrl[0].drive | ctrl[1].drive | ctrl[0].state = STOPPED | ctrl[1].state = STOPPED |
  (ctrl[0].claims = 2 & ctrl[1].claims = 2 & ctrl[0].state = HOLD & ctrl[1].state = HOLD &
   !alone);
