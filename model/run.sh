#!/usr/bin/env bash
# Build and check every Murphi model; any error, time-out or missing tool fails.
set -euo pipefail
here=$(cd "$(dirname "$0")" && pwd)
out=${MODEL_BUILD:-$here/../build/model}
mkdir -p "$out"
command -v rumur >/dev/null || { echo "rumur not found (Debian package rumur)"; exit 1; }
status=0

# Build and run one model file, leaving its log in $out/NAME.log
check() {
  local name=$1 model=$2
  rumur "$model" --output "$out/$name.c"
  cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread
  local start=$SECONDS
  local rc=0
  timeout 300 "$out/$name" >"$out/$name.log" 2>&1 || rc=$?
  echo "$((SECONDS - start))" >"$out/$name.time"
  return $rc
}

# Check one model file that must find no error
expect_pass() {
  local name=$1 model=$2
  if check "$name" "$model" && grep -q "No error found" "$out/$name.log"; then
    echo "$name: pass, $(grep -E 'states,' "$out/$name.log" | sed 's/^[[:space:]]*//'), $(cat "$out/$name.time") s"
  else
    echo "$name: FAILED"
    tail -n 40 "$out/$name.log"
    status=1
  fi
}

# Copy a model to $out/NAME.m with its constants set as NAME=VALUE edits,
# and fail if a constant is not found
copy_with_edits() {
  local name=$1 model=$2 edits=$3 edit
  cp "$here/$model.m" "$out/$name.m"
  for edit in $edits; do
    sed -i -E "s/^([[:space:]]*${edit%%=*}:)[[:space:]]*[0-9]+;/\1 ${edit#*=};/" "$out/$name.m"
    grep -qE "^[[:space:]]*${edit%%=*}: ${edit#*=};" "$out/$name.m" ||
      { echo "$name: FAILED, constant ${edit%%=*} not found"; status=1; return 1; }
  done
}

for model in "$here"/*.m; do
  expect_pass "$(basename "$model" .m)" "$model"
done

# Runs of the claim model at the other lags of the line, which must pass like
# the model itself. Each line gives a name and the constant edits.
while IFS='|' read -r name edits; do
  [ -z "$name" ] && continue
  copy_with_edits "$name" claim "$edits" || continue
  expect_pass "$name" "$out/$name.m"
done <<'PASSING'
claim_lag1|LAG0=1 LAG1=1
claim_lag2|LAG0=2 LAG1=2
claim_lag3|LAG0=3 LAG1=3
claim_lag4|LAG0=4 LAG1=4
claim_lag5|LAG0=5 LAG1=5
claim_lag6|LAG0=6 LAG1=6
claim_lag7|LAG0=7 LAG1=7
claim_lag0_7|LAG0=0 LAG1=7
claim_lag7_0|LAG0=7 LAG1=0
PASSING

# Variants that must fail the named property or error. They show that the
# models find the two-owner race with claim lengths too short for the line, a
# drain one cycle short, a release that outruns the assertion,
# a planned drop after the armed standby's limit, and each retirement rule
# left out. Each line gives a name,
# the model, the property and the constant edits.
while IFS='|' read -r name model property edits; do
  [ -z "$name" ] && continue
  copy_with_edits "$name" "$model" "$edits" || continue
  rc=0
  check "$name" "$out/$name.m" || rc=$?
  if [ $rc -ne 124 ] && grep -qE "\"$property\" (failed|violated)|^[[:space:]]+$property\$" "$out/$name.log"; then
    echo "$name: fails \"$property\" as expected, $(grep -E 'states,' "$out/$name.log" | sed 's/^[[:space:]]*//'), $(cat "$out/$name.time") s"
  else
    echo "$name: FAILED, \"$property\" was not found to fail"
    tail -n 20 "$out/$name.log"
    status=1
  fi
done <<'VARIANTS'
claim_old_values|claim|at most one controller wins|PULSE_ID0=10 DRAIN=3 LAG0=5 LAG1=5
claim_pulse19|claim|at most one controller wins|PULSE_ID0=19 LAG0=3 LAG1=3
claim_drain10|claim|a claim race ends with an owner|DRAIN=10
claim_skew2|claim|at most one controller wins|SKEW=2 LAG0=7 LAG1=7
ownership_drop_late|ownership|armed standby disarmed after the owner's drop|CLAIM_STEPS=0
ownership_own_limit|ownership|armed standby disarmed after the owner's drop|OWN_LIMIT=1
ownership_withdraw_disarm|ownership|armed standby disarmed after the owner's drop|WITHDRAW_KEEPS=0
retire_no_discard|retire|a set older than a retirement the standby was told of is adopted|DISCARD_AT_RETIRE=0
retire_no_since|retire|a channel the standby was told of stays in its sticky mask|SINCE_AT_ADOPT=0
retire_keep_snapshot|retire|a set older than a retirement the standby was told of is adopted|DROP_SNAP=0
VARIANTS
exit $status
