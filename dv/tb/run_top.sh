#!/usr/bin/env bash
# runs top-level tests one process each, TB_JOBS at a time, and ends with
# "N passed, N failed"
# usage: run_top.sh LOG_DIR TEST... with TB_RUN set to the command that runs
# one test (it gets +TEST=, +VECTORS= and the seed options appended)
set -u
log_dir=$1
shift
known_list="$(dirname "$0")/../../doc/known_issues.rst"
mkdir -p "$log_dir"
: "${TB_RUN:?TB_RUN names the simulation command}"
: "${TB_VECTORS:=}"
: "${TB_SEED_OPTION:=+verilator+seed+}"
: "${TB_EXTRA:=}"
: "${TB_TIMEOUT:=1800}"
# tests named in TB_STATE_TESTS also get TB_STATE_OPTION with their seed, so
# each starts the design from a random state of its own
: "${TB_STATE_OPTION:=}"
: "${TB_STATE_TESTS:=}"
: "${TB_JOBS:=$(nproc)}"

passed=0
failed=0
known=0

# with no simulator build every test fails
runner=${TB_RUN%% *}
if ! command -v "$runner" >/dev/null 2>&1; then
  for test in "$@"; do
    echo "FAIL $test: no simulator build ($runner)"
  done
  echo "0 passed, $# failed (simulator build missing)"
  exit 1
fi
# a fixed seed for each test, taken from its name
test_seed() {
  echo $(( $(printf '%s' "$1" | cksum | cut -d' ' -f1) % 100000 + 1 ))
}

run_one() {
  local test=$1 seed state=""
  seed=$(test_seed "$test")
  if [ -n "$TB_STATE_OPTION" ] && [[ " $TB_STATE_TESTS " == *" $test "* ]]; then
    state="${TB_STATE_OPTION}${seed}"
  fi
  # shellcheck disable=SC2086
  timeout "$TB_TIMEOUT" $TB_RUN +TEST="$test" +VECTORS="$TB_VECTORS" \
    ${TB_SEED_OPTION}${seed} $state $TB_EXTRA >"$log_dir/$test.log" 2>&1
  echo $? >"$log_dir/$test.rc"
}

# run, then judge in list order
for test in "$@"; do
  rm -f "$log_dir/$test.rc"
  while [ "$(jobs -rp | wc -l)" -ge "$TB_JOBS" ]; do wait -n; done
  run_one "$test" &
done
wait

for test in "$@"; do
  seed=$(test_seed "$test")
  log="$log_dir/$test.log"
  rc=$(cat "$log_dir/$test.rc" 2>/dev/null || echo 255)
  reason=""
  # an assertion or simulator error fails the test even if the simulator
  # was told to carry on past it
  if [ $rc -eq 0 ] && grep -q "^PASS $test " "$log" &&
    ! grep -qE "Assertion failed|AssertFail|^%Error|^ERROR:" "$log"; then
    echo "PASS $test (seed $seed)"
    passed=$((passed + 1))
    continue
  elif [ $rc -eq 124 ]; then
    reason="timed out after ${TB_TIMEOUT} s"
  elif grep -q "^PASS $test " "$log"; then
    first=$(grep -m1 -E "Assertion failed|AssertFail|^%Error|^ERROR:" "$log")
    reason="its own checks passed but the simulation reported an error (exit $rc); first: $first"
  elif grep -q "^FAIL $test" "$log"; then
    reason=$(grep -m1 "^FAIL $test" "$log" | sed -E "s/^FAIL $test:? *//")
    first=$(grep -m1 " ERROR " "$log" | sed -E 's/^\[[0-9]+\] ERROR [^:]*: //')
    [ -n "$first" ] && reason="$reason; first: $first"
  else
    reason="no result line (exit $rc)"
  fi
  failed=$((failed + 1))
  note=""
  if [ -f "$known_list" ] && grep -qF -- "- \`\`test-top $test\`\`" "$known_list"; then
    known=$((known + 1))
    note=" (listed in the known issues)"
  fi
  echo "FAIL $test: $reason, log $log$note"
done
echo "$passed passed, $failed failed ($known of the failures known)"
[ "$failed" -eq "$known" ]
