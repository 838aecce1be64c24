#!/bin/sh
# ============================================================================
# run_proofs.sh : scheduler pool and queue proofs
# ============================================================================

set -u
export TMPDIR=/tmp
out="${GW_BUILD_DIR:-build}/formal/sched"
mkdir -p "$out"
status=0

# Any result other than PASS (FAIL, UNKNOWN, ERROR or a time-out) fails.
for proof in "gw_sched_pool prove" "gw_sched_pool full" "gw_sched_pool cover" \
             "gw_sched_queue prove" "gw_sched_queue cover"; do
  set -- $proof
  if timeout 600 sby -f -d "$out/$1_$2" "formal/sched/$1.sby" "$2" > "$out/$1_$2.log" 2>&1; then
    echo "PASS $1 $2"
  else
    echo "FAIL $1 $2 (see $out/$1_$2.log)"
    tail -5 "$out/$1_$2.log"
    status=1
  fi
done

if [ "$status" -eq 0 ]; then
  echo "TEST PASSED"
else
  echo "TEST FAILED"
fi
exit "$status"
