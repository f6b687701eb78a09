#!/usr/bin/env bash
# runs the input-path scenarios INPATH_JOBS at a time, each on the reference
# vectors that inpath_ref.py wrote into REF_DIR/SCENARIO-SEED, and judges them
# in list order
# usage: run.sh BENCH OUT_DIR REF_DIR SCENARIO:SEED:PLUSARGS...
set -u
bench=$1
out=$2
refs=$3
shift 3
jobs=${INPATH_JOBS:-$(nproc)}
[ "$jobs" -ge 1 ] || jobs=1

run_one() {
  local scenario seed args name dir vectors
  IFS=: read -r scenario seed args <<<"$1"
  name=$scenario-$seed
  dir=$out/$name
  vectors=$refs/$name
  rm -f "$dir.verdict" "$dir.log"
  [ -e "$vectors/.complete" ] || echo "ERROR: no reference vectors in $vectors" >"$dir.log"
  # shellcheck disable=SC2086
  if [ -e "$vectors/.complete" ] &&
    "$bench" +vectors="$vectors" +seed="$seed" ${args//+/ +} +verilator+seed+"$seed" \
      +verilator+rand+reset+2 +verilator+coverage+file+"$dir.cov.dat" >"$dir.log" 2>&1 &&
    grep -q '^RESULT PASS' "$dir.log"; then
    echo PASS >"$dir.verdict"
  else
    echo FAIL >"$dir.verdict"
  fi
}

for run in "$@"; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
  run_one "$run" &
done
wait

passed=0
failed=0
for run in "$@"; do
  IFS=: read -r scenario seed _ <<<"$run"
  name=$scenario-$seed
  dir=$out/$name
  if [ "$(cat "$dir.verdict" 2>/dev/null)" = PASS ]; then
    passed=$((passed + 1))
    echo "PASS $name"
  else
    failed=$((failed + 1))
    echo "FAIL $name (see $dir.log)"
    grep -m 5 'ERROR\|Error\|error' "$dir.log"
  fi
done
echo "test-inpath: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
