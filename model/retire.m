-- Retirements on the cross-strap, frame level
--
-- One owner sends one frame per rule firing (a RETIRE copy, a MIRROR part or
-- a STATUS frame), each with its retired mask, over a link that may lose any
-- frame. Channels retire and the host clears them at any moment, the owner's
-- loop may be idle (refreshing the snapshot) at any moment, and the standby
-- may be reset at any moment. Sets have PARTS parts. The standby stages
-- parts, adopts whole sets, keeps the sticky mask and the masks since part 0,
-- and takes RETIRE copies by their number.

const
  CHANNELS: 2;
  PARTS: 3;          -- parts of a set
  RETIRE_MAX: 3;     -- retirements in a run
  CLEAR_MAX: 2;      -- host clears in a run
  COPIES: 2;         -- RETIRE copies per retirement
  NUMBER_MOD: 4;     -- retirement numbers
  SET_MOD: 4;        -- set numbers
  LOSS_MAX: 3;       -- frames lost in a run

  -- Rules of the design, each 1; make model sets one to 0 in a variant that
  -- must fail
  DISCARD_AT_RETIRE: 1;  -- a new RETIRE discards a partial set
  SINCE_AT_ADOPT: 1;     -- an adoption keeps the masks since part 0
  DROP_SNAP: 1;          -- a retirement between sets drops the snapshot

type
  ch_t: 0..CHANNELS-1;
  mask_t: array [ch_t] of boolean;
  part_t: 0..PARTS-1;
  retires_t: 0..RETIRE_MAX;
  number_t: 0..NUMBER_MOD-1;
  kind_t: enum {RETIRE, MIRROR, STATUS};

  -- What a snapshot or a RETIRE tells: the retired mask and, as a ghost, the
  -- number of retirements before it was taken
  state_t: record
    mask: mask_t;
    retires: retires_t;
  end;

var
  -- Owner
  retired: mask_t;
  retires: retires_t;
  clears: 0..CLEAR_MAX;
  number: number_t;
  copies: 0..COPIES;
  spacer: boolean;
  snap_ok: boolean;
  snap: state_t;
  active: boolean;
  part: part_t;
  set_number: 0..SET_MOD-1;
  losses: 0..LOSS_MAX;

  -- Standby
  sticky: mask_t;
  since: mask_t;
  number_valid: boolean;
  last_number: number_t;
  staging: boolean;
  next_part: part_t;
  staged_set: 0..SET_MOD-1;
  stage: state_t;
  image_valid: boolean;
  image: state_t;

  -- Ghosts: the owner has kept channel c retired since a frame that showed
  -- it reached the standby, and the most retirements a RETIRE has told
  told: mask_t;
  told_retires: retires_t;

function no_mask(): mask_t;
var m: mask_t;
begin
  for c: ch_t do m[c] := false; endfor;
  return m;
end;

function either(a: mask_t; b: mask_t): mask_t;
var m: mask_t;
begin
  for c: ch_t do m[c] := a[c] | b[c]; endfor;
  return m;
end;

procedure standby_reset();
begin
  sticky := no_mask();
  since := no_mask();
  number_valid := false;
  last_number := 0;
  staging := false;
  next_part := 0;
  staged_set := 0;
  undefine stage;
  image_valid := false;
  undefine image;
  told := no_mask();
  told_retires := 0;
end;

-- A frame the standby takes, with the owner's mask at its take
procedure receive(kind: kind_t; mask: mask_t; p: part_t; s: 0..SET_MOD-1; st: state_t; n: number_t);
var adopt: boolean;
begin
  adopt := false;
  for c: ch_t do
    if mask[c] then told[c] := true; endif;
  endfor;
  sticky := either(sticky, mask);
  if kind = MIRROR & p = 0 then since := mask; else since := either(since, mask); endif;

  if kind = RETIRE then
    if (!number_valid | n != last_number) & DISCARD_AT_RETIRE = 1 then staging := false; endif;
    number_valid := true;
    last_number := n;
    if st.retires > told_retires then told_retires := st.retires; endif;
    if image_valid then image := st; endif;
  elsif kind = MIRROR then
    if p = 0 then
      staging := true;
      staged_set := s;
      stage := st;
      if PARTS > 1 then next_part := 1; else adopt := true; endif;
    elsif staging & p = next_part & s = staged_set then
      if p = PARTS - 1 then
        adopt := true;
      else
        next_part := p + 1;
      endif;
    else
      staging := false;
    endif;
  endif;

  if adopt then
    if stage.retires < told_retires then
      error "a set older than a retirement the standby was told of is adopted";
    endif;
    staging := false;
    image_valid := true;
    image := stage;
    if SINCE_AT_ADOPT = 1 then
      sticky := either(stage.mask, since);
    else
      sticky := stage.mask;
    endif;
  endif;
end;

startstate
begin
  retired := no_mask();
  retires := 0;
  clears := 0;
  number := 0;
  copies := 0;
  spacer := false;
  snap_ok := false;
  undefine snap;
  active := false;
  part := 0;
  set_number := 0;
  losses := 0;
  standby_reset();
end;

ruleset c: ch_t do
  rule "retire"
    !retired[c] & retires < RETIRE_MAX
  ==>
  begin
    retired[c] := true;
    retires := retires + 1;
    number := (number + 1) % NUMBER_MOD;
    copies := COPIES;
    spacer := false;
    if !active & DROP_SNAP = 1 then snap_ok := false; endif;
  end;

  rule "host clear"
    retired[c] & clears < CLEAR_MAX
  ==>
  begin
    retired[c] := false;
    clears := clears + 1;
    told[c] := false;
  end;
endruleset;

rule "loop idle"
  !active
==>
begin
  snap_ok := true;
  snap.mask := retired;
  snap.retires := retires;
end;

rule "standby reset"
  true
==>
begin
  standby_reset();
end;

ruleset lost: boolean do
  rule "send a frame"
    !lost | losses < LOSS_MAX
  ==>
  var
    kind: kind_t;
    st: state_t;
    p: part_t;
    s: 0..SET_MOD-1;
  begin
    p := 0;
    s := set_number;
    st.mask := retired;
    st.retires := retires;
    if copies > 0 & !spacer then
      kind := RETIRE;
      copies := copies - 1;
      spacer := true;
    elsif active | snap_ok then
      kind := MIRROR;
      spacer := false;
      p := part;
      st := snap;
      if part = PARTS - 1 then
        active := false;
        snap_ok := false;
        part := 0;
        set_number := (set_number + 1) % SET_MOD;
      else
        active := true;
        part := part + 1;
      endif;
    else
      kind := STATUS;
      spacer := false;
    endif;
    if lost then
      losses := losses + 1;
    else
      receive(kind, retired, p, s, st, number);
    endif;
  end;
endruleset;

invariant "a channel the standby was told of stays in its sticky mask"
  forall c: ch_t do told[c] -> sticky[c] endforall;
