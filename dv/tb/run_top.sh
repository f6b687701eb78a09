#!/usr/bin/env bash
# runs top-level tests one process each and ends with "N passed, N failed"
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
for test in "$@"; do
  # a fixed seed for each test, taken from its name
  seed=$(( $(printf '%s' "$test" | cksum | cut -d' ' -f1) % 100000 + 1 ))
  log="$log_dir/$test.log"
  state=""
  if [ -n "$TB_STATE_OPTION" ] && [[ " $TB_STATE_TESTS " == *" $test "* ]]; then
    state="${TB_STATE_OPTION}${seed}"
  fi
  # shellcheck disable=SC2086
  timeout "$TB_TIMEOUT" $TB_RUN +TEST="$test" +VECTORS="$TB_VECTORS" \
    ${TB_SEED_OPTION}${seed} $state $TB_EXTRA >"$log" 2>&1
  rc=$?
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
