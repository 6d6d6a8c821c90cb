-- Drive ownership over the cross-strap, message level
--
-- Two controllers share the drive-enable line and exchange frames over a link
-- that may drop any frame. Time advances in ticks of one heartbeat period;
-- every frame sent in a tick is delivered or lost before the next tick. Either
-- controller may die (pins released at once) or power up at any moment, and
-- the host may ask the owner for a planned handover or commit a new timing
-- configuration on either controller at any moment.

const
  HB_TIMEOUT: 3;     -- ticks without an owner frame before a standby may claim
  HOLDOFF: 2;        -- ticks the line must read released before a claim
  PULSE_ID0: 2;      -- claim pulse length of ID 0
  PULSE_ID1: 1;      -- claim pulse length of ID 1, shorter
  WINDOW: 1;         -- sampling window after the pulse
  OFFER_TIMEOUT: 2;  -- ticks an owner waits for a token accept
  ARM_CONFIRM: 2;    -- released samples an armed standby needs before it claims
  LIMIT_MIN: 1;      -- shortest drop limit a configuration gives, in ticks
  LIMIT_MAX: 3;      -- longest drop limit
  CLAIM_STEPS: 2;    -- ticks from the drop limit to the armed standby's disarm
  RECLAIM_EXTRA: 3;  -- ticks from the drop limit to the old owner's reclaim decision
  OWN_LIMIT: 0;      -- 1: the standby disarms on its own live limit, not the OFFER's
  WITHDRAW_KEEPS: 1; -- 0: a standby commit disarms at once instead of withdrawing

type
  id_t: 0..1;
  role_t: enum {DEAD, LISTEN, STANDBY, ARMED, PULSE, WAIT, OWNER, SETTING, ACKWAIT, OFFERING,
                HANDING, STOPPING, DROPPED};
  frame_kind_t: enum {NO_FRAME, HEARTBEAT, SET_FRAME, OFFER, ACCEPT, STANDBY_FRAME, ARMED_FRAME,
                      HANDING_FRAME};
  count_t: 0..7;
  limit_t: LIMIT_MIN..LIMIT_MAX;

  ctrl_t: record
    role: role_t;
    claim: boolean;
    drive: boolean;
    sent: boolean;
    accept_due: boolean;
    hb: count_t;
    hold: count_t;
    timer: count_t;
    disarm: count_t;  -- armed standby, ticks since the release instant
    reclaim: boolean; -- the claim is the old owner's reclaim
    cfg: limit_t;     -- drop limit of the live configuration
    limit: limit_t;   -- drop limit latched for the OFFER or taken from it
    withdrawn: boolean;
    tag: boolean;     -- offer number, the set number of the unit
    acked: boolean;   -- standby holds the set of a handover request
  end;

var
  ctrl: array [id_t] of ctrl_t;
  link: array [id_t] of frame_kind_t;  -- frame in flight from the indexed sender
  link_limit: array [id_t] of limit_t; -- drop limit carried by an OFFER in flight
  link_tag: array [id_t] of boolean;   -- offer number carried by an OFFER or ACCEPT
  link_ack: array [id_t] of boolean;   -- a STANDBY frame acknowledges the set

function line(): boolean;
begin
  return ctrl[0].claim | ctrl[1].claim;
end;

function pulse_len(i: id_t): count_t;
begin
  if i = 0 then return PULSE_ID0; else return PULSE_ID1; endif;
end;

function owns(r: role_t): boolean;
begin
  return r = OWNER | r = SETTING | r = ACKWAIT | r = OFFERING | r = HANDING | r = STOPPING;
end;

function is_owner_frame(k: frame_kind_t): boolean;
begin
  return k = HEARTBEAT | k = SET_FRAME | k = OFFER;
end;

procedure go_standby(i: id_t);
begin
  ctrl[i].role := STANDBY;
  ctrl[i].reclaim := false;
  ctrl[i].claim := false;
  ctrl[i].drive := false;
  ctrl[i].accept_due := false;
  ctrl[i].withdrawn := false;
  ctrl[i].acked := false;
  ctrl[i].hb := 0;
  ctrl[i].hold := 0;
  undefine ctrl[i].timer;
  undefine ctrl[i].disarm;
  undefine ctrl[i].limit;
end;

function disarm_at(i: id_t): count_t;
begin
  if OWN_LIMIT = 1 then
    return ctrl[i].cfg + CLAIM_STEPS;
  else
    return ctrl[i].limit + CLAIM_STEPS;
  endif;
end;

procedure go_owner(i: id_t);
begin
  ctrl[i].role := OWNER;
  ctrl[i].reclaim := false;
  ctrl[i].claim := true;
  ctrl[i].accept_due := false;
  ctrl[i].withdrawn := false;
  undefine ctrl[i].hb;
  undefine ctrl[i].hold;
  undefine ctrl[i].timer;
  undefine ctrl[i].limit;
end;

-- Timer step of one controller, with the line as read at the tick
procedure step(i: id_t; line_now: boolean);
begin
  switch ctrl[i].role
  case LISTEN, STANDBY:
    if ctrl[i].hb < HB_TIMEOUT then ctrl[i].hb := ctrl[i].hb + 1; endif;
    if line_now then
      ctrl[i].hold := 0;
    elsif ctrl[i].hold < HOLDOFF then
      ctrl[i].hold := ctrl[i].hold + 1;
    endif;
    if ctrl[i].hb = HB_TIMEOUT & ctrl[i].hold = HOLDOFF then
      ctrl[i].role := PULSE;
      ctrl[i].claim := true;
      ctrl[i].timer := 0;
      undefine ctrl[i].hb;
      undefine ctrl[i].hold;
    endif;
  -- A claim on the tick of the disarm still counts, as in the unit. A
  -- disarm while the old owner has dropped leaves nobody to claim until
  -- its reclaim.
  case ARMED:
    if line_now then
      ctrl[i].timer := 0;
    else
      ctrl[i].timer := ctrl[i].timer + 1;
    endif;
    if !isundefined(ctrl[i].disarm) then
      ctrl[i].disarm := ctrl[i].disarm + 1;
    endif;
    if ctrl[i].timer = ARM_CONFIRM then
      go_owner(i);
      undefine ctrl[i].disarm;
    elsif !isundefined(ctrl[i].disarm) & ctrl[i].disarm >= disarm_at(i) then
      if ctrl[1 - i].role = DROPPED then
        error "armed standby disarmed after the owner's drop";
      endif;
      go_standby(i);
    endif;
  case PULSE:
    ctrl[i].timer := ctrl[i].timer + 1;
    if ctrl[i].timer = pulse_len(i) then
      ctrl[i].role := WAIT;
      ctrl[i].claim := false;
      ctrl[i].timer := 0;
    endif;
  case WAIT:
    if line_now then
      go_standby(i);
    else
      ctrl[i].timer := ctrl[i].timer + 1;
      if ctrl[i].timer = WINDOW then
        go_owner(i);
      endif;
    endif;
  case ACKWAIT, OFFERING:
    ctrl[i].timer := ctrl[i].timer + 1;
    if ctrl[i].timer = OFFER_TIMEOUT then
      go_owner(i);
    endif;
  -- The release instant. The owner stops and drops at any tick up to the
  -- limit, and an armed standby counts towards its disarm from here.
  case HANDING:
    ctrl[i].timer := ctrl[i].timer + 1;
    if ctrl[i].timer = HB_TIMEOUT then
      ctrl[i].role := STOPPING;
      ctrl[i].timer := 0;
      if ctrl[1 - i].role = ARMED then
        ctrl[1 - i].disarm := 0;
      endif;
    endif;

  -- A channel still high at the limit cancels the handover
  case STOPPING:
    ctrl[i].timer := ctrl[i].timer + 1;
    if ctrl[i].timer = ctrl[i].limit then
      go_owner(i);
    endif;

  -- Only the line at the end of the wait decides, so a claim of the armed
  -- standby that has ended by then, as when it is reset, does not stop the
  -- reclaim. The reclaim arbitrates like any claim but skips the timeouts.
  case DROPPED:
    ctrl[i].timer := ctrl[i].timer + 1;
    if ctrl[i].timer = ctrl[i].limit + RECLAIM_EXTRA then
      undefine ctrl[i].limit;
      if line_now then
        go_standby(i);
      else
        ctrl[i].role := PULSE;
        ctrl[i].claim := true;
        ctrl[i].timer := 0;
        ctrl[i].reclaim := true;
      endif;
    endif;
  else
  endswitch;
end;

startstate "both powered down"
  for i: id_t do
    ctrl[i].role := DEAD;
    ctrl[i].claim := false;
    ctrl[i].drive := false;
    ctrl[i].sent := false;
    ctrl[i].accept_due := false;
    undefine ctrl[i].hb;
    undefine ctrl[i].hold;
    undefine ctrl[i].timer;
    undefine ctrl[i].disarm;
    ctrl[i].reclaim := false;
    ctrl[i].cfg := LIMIT_MIN;
    undefine ctrl[i].limit;
    ctrl[i].withdrawn := false;
    link[i] := NO_FRAME;
    undefine link_limit[i];
    ctrl[i].tag := false;
    ctrl[i].acked := false;
    link_tag[i] := false;
    link_ack[i] := false;
  endfor;
endstartstate;

-- Time advances once every frame of the tick is delivered or lost and every
-- live controller has sent its frame.
rule "tick"
  link[0] = NO_FRAME & link[1] = NO_FRAME &
  (ctrl[0].role = DEAD | ctrl[0].sent) &
  (ctrl[1].role = DEAD | ctrl[1].sent)
==>
var line_now: boolean;
begin
  line_now := line();
  for i: id_t do
    if ctrl[i].role != DEAD & ctrl[i].role != ARMED then
      step(i, line_now);
      ctrl[i].sent := false;
    endif;
  endfor;
  -- The armed standby steps last, so that it sees the release instant of
  -- this tick
  for i: id_t do
    if ctrl[i].role = ARMED then
      step(i, line_now);
      ctrl[i].sent := false;
    endif;
  endfor;
end;

ruleset i: id_t do

  rule "power up"
    ctrl[i].role = DEAD
  ==>
  begin
    ctrl[i].role := LISTEN;
    ctrl[i].hb := 0;
    ctrl[i].hold := 0;
    ctrl[i].sent := false;
  end;

  rule "die"
    ctrl[i].role != DEAD
  ==>
  begin
    ctrl[i].role := DEAD;
    ctrl[i].claim := false;
    ctrl[i].drive := false;
    ctrl[i].sent := false;
    ctrl[i].accept_due := false;
    undefine ctrl[i].hb;
    undefine ctrl[i].hold;
    undefine ctrl[i].timer;
    undefine ctrl[i].disarm;
    undefine ctrl[i].limit;
    ctrl[i].withdrawn := false;
    ctrl[i].acked := false;
    ctrl[i].reclaim := false;
  end;

  -- The first tick after the release instant in which no channel is high
  rule "drop"
    ctrl[i].role = STOPPING
  ==>
  begin
    ctrl[i].role := DROPPED;
    ctrl[i].claim := false;
    ctrl[i].drive := false;
    ctrl[i].timer := 0;
  end;

  -- Drive follows ownership, the own claim and the line read back
  rule "drive enable"
    owns(ctrl[i].role) & ctrl[i].claim & line() & !ctrl[i].drive
  ==>
  begin
    ctrl[i].drive := true;
  end;

  rule "send frame"
    ctrl[i].role != DEAD & !ctrl[i].sent
  ==>
  begin
    switch ctrl[i].role
    case OWNER:
      link[i] := HEARTBEAT;
    case SETTING:
      link[i] := SET_FRAME;
      ctrl[i].role := ACKWAIT;
      ctrl[i].timer := 0;
    case ACKWAIT:
      link[i] := HEARTBEAT;
    case OFFERING:
      link[i] := OFFER;
      link_limit[i] := ctrl[i].limit;
      link_tag[i] := ctrl[i].tag;
    case HANDING, STOPPING:
      link[i] := HANDING_FRAME;
    case ARMED:
      if ctrl[i].accept_due then
        link[i] := ACCEPT;
        link_tag[i] := ctrl[i].tag;
        ctrl[i].accept_due := false;
      elsif ctrl[i].withdrawn then
        link[i] := STANDBY_FRAME;
      else
        link[i] := ARMED_FRAME;
      endif;
    case STANDBY:
      link[i] := STANDBY_FRAME;
      link_ack[i] := ctrl[i].acked;
    else
      link[i] := STANDBY_FRAME;
    endswitch;
    ctrl[i].sent := true;
  end;

  rule "lose frame"
    link[i] != NO_FRAME
  ==>
  begin
    link[i] := NO_FRAME;
    undefine link_limit[i];
    link_tag[i] := false;
    link_ack[i] := false;
  end;

  rule "deliver frame"
    link[i] != NO_FRAME
  ==>
  var r: id_t;
  begin
    r := 1 - i;
    if ctrl[r].role != DEAD then
      if is_owner_frame(link[i]) then
        switch ctrl[r].role
        case LISTEN, STANDBY:
          ctrl[r].hb := 0;
        case DROPPED:
        case ARMED:
          go_standby(r);
        -- The reclaim skips the holdoff, so its pulse can start while a
        -- standby that timed out in the wait is confirming its own claim.
        -- That standby wins, and the reclaim backs off on its window.
        case PULSE, WAIT:
          if !ctrl[r].reclaim then
            error "owner frame while claiming";
          endif;
        case OWNER, SETTING, ACKWAIT, OFFERING, HANDING, STOPPING:
          error "owner frame while owning";
        else
        endswitch;
        if link[i] = SET_FRAME & ctrl[r].role = STANDBY then
          ctrl[r].acked := true;
        endif;
      endif;
      if link[i] = OFFER then
        switch ctrl[r].role
        case STANDBY:
          ctrl[r].acked := false;
          ctrl[r].role := ARMED;
          ctrl[r].accept_due := true;
          ctrl[r].withdrawn := false;
          ctrl[r].limit := link_limit[i];
          ctrl[r].tag := link_tag[i];
          ctrl[r].timer := 0;
          undefine ctrl[r].hb;
          undefine ctrl[r].hold;
        else
        endswitch;
      endif;
      if link[i] = ACCEPT then
        switch ctrl[r].role
        case OFFERING:
          if link_tag[i] = ctrl[r].tag then
            ctrl[r].role := HANDING;
            ctrl[r].timer := 0;
          endif;
        case OWNER, SETTING, ACKWAIT, HANDING, STOPPING, LISTEN, STANDBY:
        else
          error "token accept not expected";
        endswitch;
      endif;
      -- A STATUS frame other than ARMED after the ACCEPT cancels
      if link[i] = STANDBY_FRAME & (ctrl[r].role = HANDING | ctrl[r].role = STOPPING) then
        go_owner(r);
      endif;
      if link[i] = STANDBY_FRAME & link_ack[i] & ctrl[r].role = ACKWAIT then
        ctrl[r].role := OFFERING;
        ctrl[r].timer := 0;
        ctrl[r].limit := ctrl[r].cfg;
        ctrl[r].tag := !ctrl[r].tag;
      endif;
    endif;
    link[i] := NO_FRAME;
    undefine link_limit[i];
    link_tag[i] := false;
    link_ack[i] := false;
  end;

  rule "host asks for handover"
    ctrl[i].role = OWNER & ctrl[i].drive
  ==>
  begin
    ctrl[i].role := SETTING;
  end;

  -- A commit of the timing fields cancels a handover on the owner and makes
  -- an armed standby withdraw. A withdrawn standby still claims a released
  -- line until its disarm.
  ruleset v: limit_t do
    rule "commit timing"
      ctrl[i].role != DEAD & ctrl[i].cfg != v
    ==>
    begin
      ctrl[i].cfg := v;
      switch ctrl[i].role
      case OFFERING, HANDING, STOPPING:
        go_owner(i);
      case ARMED:
        if WITHDRAW_KEEPS = 1 then
          ctrl[i].withdrawn := true;
        elsif ctrl[1 - i].role = DROPPED then
          error "armed standby disarmed after the owner's drop";
        else
          go_standby(i);
        endif;
      else
      endswitch;
    end;
  endruleset;

endruleset;

invariant "at most one controller drives"
  !(ctrl[0].drive & ctrl[1].drive);

invariant "drive only while claiming and reading the line"
  forall i: id_t do ctrl[i].drive -> (ctrl[i].claim & owns(ctrl[i].role)) endforall;

invariant "a dead controller releases its pins"
  forall i: id_t do ctrl[i].role = DEAD -> (!ctrl[i].claim & !ctrl[i].drive) endforall;

liveness "a live controller eventually drives"
  (ctrl[0].role = DEAD & ctrl[1].role = DEAD) | ctrl[0].drive | ctrl[1].drive;

liveness "a planned handover completes or falls back"
  forall i: id_t do
    ctrl[i].role != OFFERING & ctrl[i].role != HANDING & ctrl[i].role != STOPPING
  endforall;
