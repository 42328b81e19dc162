#!/bin/sh
# Credit protocol model checks

set -u

here=$(cd "$(dirname "$0")" && pwd)
root=$(dirname "$here")
out=$root/build/model
limit=300
cc=${CC:-cc}
failed=0

# Rumur flags: one thread, no stuttering check (time can always pass, and
# deadlock is checked by the liveness properties), 32-bit arithmetic.
rumur_flags="--threads 1 --deadlock-detection off --value-type int32_t"

if ! command -v rumur >/dev/null 2>&1; then
  echo "FAIL: rumur not found (Debian package rumur)"
  exit 1
fi
for tool in "$cc" timeout sed grep; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "FAIL: $tool not found"
    exit 1
  fi
done
mkdir -p "$out" || exit 1

proto=$here/credit_proto.m
pipe=$here/credit_pipe.m

# Copy a model and set constants, NAME=VALUE each
configure() {
  cfg_src=$1
  cfg_dst=$2
  shift 2
  cp "$cfg_src" "$cfg_dst" || return 1
  for cfg_setting in "$@"; do
    cfg_name=${cfg_setting%%=*}
    cfg_value=${cfg_setting#*=}
    if ! grep -q "^  $cfg_name *: *-*[0-9]*;" "$cfg_dst"; then
      echo "no constant $cfg_name in $cfg_src"
      return 1
    fi
    sed -i "s/^\(  $cfg_name *:\) *-*[0-9]*;/\1 $cfg_value;/" "$cfg_dst"
  done
}

# Build a verifier; the C is compiled for one core without host tuning
build() {
  rumur $rumur_flags "$1.m" -o "$1.c" > "$1.gen.log" 2>&1 || { cat "$1.gen.log"; return 1; }
  $cc -O3 -mcx16 -o "$1" "$1.c" -lpthread > "$1.cc.log" 2>&1 || { cat "$1.cc.log"; return 1; }
}

# Run a verifier under the time limit and leave its report in NAME.log
verify() {
  started=$(date +%s)
  timeout $limit "./$1" > "$1.log" 2>&1
  status=$?
  took=$(( $(date +%s) - started ))
  states=$(grep -E '^[[:space:]]*[0-9]+ states, [0-9]+ rules fired in' "$1.log" | tail -1 \
    | sed 's/^[[:space:]]*//; s/ rules fired in .*//')
  [ -n "$states" ] || states="no state count"
  states="$states rules, ${took} s"
  return $status
}

# check NAME MODEL SETTINGS...: the model must pass
check() {
  name=$1
  model=$2
  shift 2
  echo "== $name"
  cd "$out" || exit 1
  if ! configure "$model" "$name.m" "$@" || ! build "$name"; then
    echo "FAIL $name: does not build"
    failed=$((failed + 1))
    return
  fi
  verify "$name"
  status=$?
  if [ $status -eq 124 ]; then
    echo "FAIL $name: over $limit s ($states)"
    failed=$((failed + 1))
  elif [ $status -eq 0 ] && grep -q "No error found" "$name.log"; then
    echo "pass $name: $states"
  else
    reason=$(grep -m1 -A2 "error trace for\|violated" "$name.log" | tr -s '\n\t' '  ')
    echo "FAIL $name: $states: $reason"
    failed=$((failed + 1))
  fi
}

# expect NAME MODEL EDIT MESSAGE SETTINGS...: a copy with a deliberate bug
# (EDIT is a sed script, or - for settings only) must fail with MESSAGE
expect() {
  name=$1
  model=$2
  edit=$3
  message=$4
  shift 4
  echo "== $name (deliberate bug)"
  cd "$out" || exit 1
  if ! configure "$model" "$name.m" "$@"; then
    echo "FAIL $name: cannot configure"
    failed=$((failed + 1))
    return
  fi
  if [ "$edit" != "-" ]; then
    cp "$name.m" "$name.orig"
    sed -i "$edit" "$name.m"
    if cmp -s "$name.m" "$name.orig"; then
      echo "FAIL $name: the edit matched nothing"
      failed=$((failed + 1))
      return
    fi
  fi
  if ! build "$name"; then
    echo "FAIL $name: does not build"
    failed=$((failed + 1))
    return
  fi
  verify "$name"
  status=$?
  if [ $status -ne 0 ] && [ $status -ne 124 ] && grep -q "$message" "$name.log"; then
    echo "caught $name: $message ($states)"
  else
    echo "FAIL $name: not caught (exit $status, $states)"
    failed=$((failed + 1))
  fi
}

echo "$(rumur --version 2>&1 | head -1), limit $limit s per model"

# message model configurations
untimed="TIMED=0 TIMED_ENTRIES=0 NEWS_ONLY=1 LINK_FAILS=0 CELL_LOSS=0 SRC_RESETS=0 DST_RESETS=0 SRC_DEATHS=0 OTHER=0"
sessions="NSRC=1 NPLANE=1 TRAFFIC=1 SEG_MAX=1 VOQ_SEGS=2 RETURNS=0 TIMED=1 TIMED_ENTRIES=1 NEWS_ONLY=0 CELL_LOSS=0"

pool="$untimed NSRC=2 NPLANE=1 TRAFFIC=2 SEG_MAX=2 VOQ_SEGS=1 RETURNS=0"
pool_return="$untimed NSRC=2 NPLANE=1 TRAFFIC=1 SEG_MAX=2 VOQ_SEGS=2 RETURNS=1"
segments="$untimed NSRC=1 NPLANE=1 TRAFFIC=3 SEG_MAX=2 VOQ_SEGS=2 RETURNS=2 NEWS_ONLY=0"
loss="NSRC=1 NPLANE=2 TRAFFIC=2 SEG_MAX=2 VOQ_SEGS=2 RETURNS=1 TIMED=1 TIMED_ENTRIES=0 NEWS_ONLY=1 CELL_LOSS=1 LINK_FAILS=1 SRC_RESETS=0 DST_RESETS=0 SRC_DEATHS=0 OTHER=1"
restart="$sessions LINK_FAILS=0 SRC_RESETS=1 DST_RESETS=1 SRC_DEATHS=0 OTHER=0"
dst_reset="$sessions LINK_FAILS=0 SRC_RESETS=0 DST_RESETS=1 SRC_DEATHS=0 OTHER=1"
reclaim="$sessions LINK_FAILS=1 SRC_RESETS=0 DST_RESETS=0 SRC_DEATHS=1 OTHER=1"
answer="$sessions NEWS_ONLY=1 LINK_FAILS=0 SRC_RESETS=1 DST_RESETS=1 SRC_DEATHS=0 OTHER=0"

check pool "$proto" $pool
check pool_return "$proto" $pool_return
check segments "$proto" $segments
check loss "$proto" $loss
check restart "$proto" $restart
check dst_reset "$proto" $dst_reset
check reclaim "$proto" $reclaim
check answer "$proto" $answer

# pipeline model
check pipeline "$pipe"

# deliberate test bugs, each applied to a copy
one_cell='s/^  return dst\[s\]\.ev;/  if ahead(dst[s].g, dst[s].rv) then return cadd(dst[s].g, 1); end; return dst[s].ev;/'
no_answer='s/^  return ack & !up;/  return false;/'
no_seg_check='s/^    if !is_seg_end(s, off) then error "grant ends inside a segment"; end;//'

expect bug_split_grant "$proto" "$one_cell" "grant ends inside a segment" $pool_return
expect bug_split_deadlock "$proto" "$one_cell; $no_seg_check" "liveness property" $pool_return LIMIT=2
expect bug_block_timer "$proto" '/^  dst\[s\]\.inc := 0;$/{n;/^  undefine dst\[s\]\.bt;$/d}' "intact cell declared lost" $loss
expect bug_short_timeout "$proto" - "intact cell declared lost" $loss TIMEOUT=1
expect bug_loss_unsent "$proto" 's/ & sahead(dst\[s\]\.e, dst\[s\]\.nv) & / \& /' "cell declared lost that was never lost" $loss
expect bug_early_return "$proto" 's/ & src\[s\]\.req = src\[s\]\.gs$//' "grant ends inside a segment" $segments
expect bug_short_quiet "$proto" - "destination took entries of two source sessions" $restart QUIET=2
expect bug_no_entry_up "$proto" "s/^  if dst\\[s\\]\\.st = SYNC_ST & dst\\[s\\]\\.seen then destination_up(s); end;//; $no_answer" "liveness property" $restart
expect bug_no_answer "$proto" "$no_answer" 'liveness property "sessions come up"' $answer
expect bug_short_hold "$proto" - "cells in flight never exceed the pool" $dst_reset HOLD=1
expect bug_short_reclaim "$proto" - "cells in flight never exceed the pool" $reclaim RECLAIM=1
expect bug_no_reclaim "$proto" 's/^      if dst\[s\]\.ut = RECLAIM & dst\[s\]\.st = UP_ST & !isolated then/      if false then/' "liveness property" $reclaim

expect bug_same_flow "$pipe" 's/^    if !holds(!isundefined(c2\.f), c2\.f, pick) & !holds(!isundefined(c3\.f), c3\.f, pick) then/    if true then/' "decision on a stale grant total" REQUESTS=2
expect bug_no_forward "$pipe" 's/^    if holds(!isundefined(rs\.f), rs\.f, in_res) then/    if false then/' "resolve and return tables exact" REQUESTS=2
expect bug_want_cleared "$pipe" 's/^    elsif c3\.g = c3\.total & !c3\.stale & req_writes != c3\.f then/    elsif c3.g = c3.total then/' "no request left without want" REQUESTS=2
expect bug_no_gate_check "$pipe" 's/^        if nc3\.g = c2\.g & open\[c2\.f\] & ahead(c2\.g, t)/        if nc3.g = c2.g \& ahead(c2.g, t)/' "pool counter exact" REQUESTS=2
expect bug_flush_no_wait "$pipe" 's/^        if !holds(!isundefined(rq\.f), rq\.f, pick) & !holds(!isundefined(rs\.f), rs\.f, pick)/        if true/' "pool counter below zero" REQUESTS=2

if [ $failed -ne 0 ]; then
  echo "model: $failed failed"
  exit 1
fi
echo "model: all passed"
