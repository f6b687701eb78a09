#!/usr/bin/env bash
# runs top-level tests TB_JOBS at a time and ends with "N passed, N failed"
# usage: run_top.sh LOG_DIR TEST... with TB_RUN set to the command that runs
# one test (it gets +TEST=, +VECTORS= and the seed options appended), or
# TB_BATCH to one that runs them all from the file TB_ROWS, a test a row with
# its options, and leaves each test's log and exit code in TB_LOG_DIR
set -u
log_dir=$1
shift
known_list="$(dirname "$0")/../../doc/known_issues.rst"
mkdir -p "$log_dir"
: "${TB_RUN:=}"
: "${TB_BATCH:=}"
[ -n "$TB_RUN$TB_BATCH" ] || { echo "TB_RUN or TB_BATCH names the simulation command"; exit 1; }
: "${TB_VECTORS:=}"
: "${TB_SEED_OPTION:=+verilator+seed+}"
: "${TB_EXTRA:=}"
: "${TB_TIMEOUT:=1800}"
# tests named in TB_STATE_TESTS also get TB_STATE_OPTION with their seed, so
# each starts the design from a random state of its own
: "${TB_STATE_OPTION:=}"
: "${TB_STATE_TESTS:=}"
# options that a batch gives every test ahead of its own; tests named in
# TB_ALONE_TESTS run a process each by TB_RUN, after the batch
: "${TB_TEST_OPTIONS:=}"
: "${TB_ALONE_TESTS:=}"
: "${TB_JOBS:=$(nproc)}"

passed=0
failed=0
known=0

# with no simulator build every test fails
runner=${TB_BATCH:-$TB_RUN}
runner=${runner%% *}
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

# the random-state option of a test that TB_STATE_TESTS names
state_option() {
  if [ -n "$TB_STATE_OPTION" ] && [[ " $TB_STATE_TESTS " == *" $1 "* ]]; then
    echo "${TB_STATE_OPTION}$2"
  fi
}

run_one() {
  local test=$1 seed state
  seed=$(test_seed "$test")
  state=$(state_option "$test" "$seed")
  # shellcheck disable=SC2086
  timeout "$TB_TIMEOUT" $TB_RUN +TEST="$test" +VECTORS="$TB_VECTORS" \
    ${TB_SEED_OPTION}${seed} $state $TB_EXTRA >"$log_dir/$test.log" 2>&1
  echo $? >"$log_dir/$test.rc"
}

# run, then judge in list order
batch=()
alone=()
for test in "$@"; do
  rm -f "$log_dir/$test.rc" "$log_dir/$test.log"
  if [ -n "$TB_BATCH" ] && [[ " $TB_ALONE_TESTS " != *" $test "* ]]; then
    batch+=("$test")
  else
    alone+=("$test")
  fi
done

if [ ${#batch[@]} -gt 0 ]; then
  rows=$log_dir/tests.rows
  for test in "${batch[@]}"; do
    seed=$(test_seed "$test")
    echo "$test $TB_TEST_OPTIONS +TEST=$test +VECTORS=$TB_VECTORS ${TB_SEED_OPTION}${seed}" \
      "$(state_option "$test" "$seed") $TB_EXTRA"
  done >"$rows"
  # shellcheck disable=SC2086
  TB_ROWS=$rows TB_LOG_DIR=$log_dir TB_TIMEOUT=$TB_TIMEOUT TB_JOBS=$TB_JOBS $TB_BATCH
fi

for test in "${alone[@]}"; do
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
