-- Claim arbitration on the shared drive-enable line, cycle level
--
-- Each controller runs on its own clock, which never gets more than one edge
-- ahead of the other. It reads the line through a two-flop synchronizer and
-- drives it directly, so it sees its own claim and the rival's two cycles
-- late. Both controllers are standbys whose heartbeat timeout has expired; the
-- model starts them at every relative offset and checks the arbitration.

const
  SYNC: 2;         -- synchronizer depth in cycles
  HOLDOFF: 3;      -- consecutive released reads before a claim
  PULSE_ID0: 9;    -- claim pulse of ID 0, cycles
  PULSE_ID1: 4;    -- claim pulse of ID 1, shorter
  WINDOW: 2;       -- released reads needed after the synchronizer has drained

type
  id_t: 0..1;
  state_t: enum {HOLD, PULSE, DRAIN, SAMPLE, RECLAIM, OWNER, STOPPED};
  count_t: 0..15;

  ctrl_t: record
    state: state_t;
    claim: boolean;
    drive: boolean;
    sync: array [1..SYNC] of boolean;
    timer: count_t;
    claims: 0..2;
  end;

var
  ctrl: array [id_t] of ctrl_t;
  lead: -1..1;  -- edges of controller 0 minus edges of controller 1

function line(): boolean;
begin
  return ctrl[0].claim | ctrl[1].claim;
end;

function pulse_len(i: id_t): count_t;
begin
  if i = 0 then return PULSE_ID0; else return PULSE_ID1; endif;
end;

startstate
  for i: id_t do
    ctrl[i].state := HOLD;
    ctrl[i].claim := false;
    ctrl[i].drive := false;
    for s: 1..SYNC do ctrl[i].sync[s] := false; endfor;
    ctrl[i].timer := 0;
    ctrl[i].claims := 0;
  endfor;
  lead := 0;
endstartstate;

ruleset i: id_t do
  rule "clock edge"
    (i = 0 & lead < 1) | (i = 1 & lead > -1)
  ==>
  var read: boolean;
  begin
    read := ctrl[i].sync[SYNC];

    switch ctrl[i].state
    case HOLD:
      if read then
        ctrl[i].timer := 0;
      elsif ctrl[i].timer < HOLDOFF then
        ctrl[i].timer := ctrl[i].timer + 1;
      endif;
    case PULSE:
      ctrl[i].timer := ctrl[i].timer + 1;
      if ctrl[i].timer = pulse_len(i) then
        ctrl[i].state := DRAIN;
        ctrl[i].claim := false;
        ctrl[i].timer := 0;
      endif;
    case DRAIN:
      ctrl[i].timer := ctrl[i].timer + 1;
      if ctrl[i].timer = SYNC then
        ctrl[i].state := SAMPLE;
        ctrl[i].timer := 0;
      endif;
    case SAMPLE:
      if read then
        ctrl[i].state := HOLD;
        ctrl[i].timer := 0;
      else
        ctrl[i].timer := ctrl[i].timer + 1;
        if ctrl[i].timer = WINDOW then
          ctrl[i].state := RECLAIM;
          ctrl[i].claim := true;
          undefine ctrl[i].timer;
        endif;
      endif;
    case RECLAIM:
      if read then
        ctrl[i].state := OWNER;
        ctrl[i].drive := true;
      endif;
    else
    endswitch;

    for s := SYNC to 2 by -1 do ctrl[i].sync[s] := ctrl[i].sync[s - 1]; endfor;
    ctrl[i].sync[1] := line();

    if i = 0 then lead := lead + 1; else lead := lead - 1; endif;
  end;

  -- A standby whose holdoff is complete may start its claim at any edge,
  -- which covers every offset between the two controllers' timers.
  rule "start claim"
    ctrl[i].state = HOLD & ctrl[i].timer = HOLDOFF & ctrl[i].claims < 2
  ==>
  begin
    ctrl[i].state := PULSE;
    ctrl[i].claim := true;
    ctrl[i].timer := 0;
    ctrl[i].claims := ctrl[i].claims + 1;
  end;

  -- The owner dies and releases its pins at once
  rule "owner dies"
    ctrl[i].state = OWNER
  ==>
  begin
    ctrl[i].state := STOPPED;
    ctrl[i].claim := false;
    ctrl[i].drive := false;
    undefine ctrl[i].timer;
  end;
endruleset;

invariant "at most one controller drives"
  !(ctrl[0].drive & ctrl[1].drive);

invariant "at most one controller wins"
  !((ctrl[0].state = RECLAIM | ctrl[0].state = OWNER) &
    (ctrl[1].state = RECLAIM | ctrl[1].state = OWNER));

liveness "a claim race ends with an owner or with both stopped"
  ctrl[0].drive | ctrl[1].drive | ctrl[0].claims = 2 | ctrl[1].claims = 2 |
  ctrl[0].state = STOPPED | ctrl[1].state = STOPPED;
