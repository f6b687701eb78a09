#!/usr/bin/env bash
# runs each suite target, adds up the suites' closing lines and checks the
# failures against the known-issues list. With RUN_TESTS_FROM=FILE it runs
# nothing and judges the records of runs that ended after FILE was written.
set -u
build=${BUILD:-build}
logs="$build/test-logs"
mkdir -p "$logs"
known=doc/known_issues.rst
jobs=${TEST_JOBS:-$(nproc)}
from=${RUN_TESTS_FROM:-}
passed=0
failed=0
unexpected=0

# the CPU seconds of the children's line of a file that times wrote. times
# itself must run in the shell whose children are counted, since a subshell
# starts its count from zero.
cpu_of() {
  tail -n 1 "$1" | awk '{
    split($1, u, /[ms]/); split($2, s, /[ms]/); printf "%.0f", u[1] * 60 + u[2] + s[1] * 60 + s[2] }'
}

# the builds and vectors that several suites share are made first, side by
# side, so that no two suites make the same file at once; a build error
# shows up as a failure of the suites that need it
if [ -z "$from" ]; then
  prepare_start=$(date +%s)
  make --no-print-directory -k -j "$jobs" test-prepare >"$logs/prepare.log" 2>&1
  prepare_rc=$?
  LC_ALL=C times >"$logs/prepare.times"
  echo "test-prepare: exit $prepare_rc after $(($(date +%s) - prepare_start)) s, $(cpu_of "$logs/prepare.times") s CPU"

  # the suites run side by side and are judged in list order
  for suite in "$@"; do
    while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
    (
      start=$(date +%s)
      make --no-print-directory "$suite" >"$logs/$suite.log" 2>&1
      rc=$?
      LC_ALL=C times >"$logs/$suite.times"
      echo "$rc $(($(date +%s) - start)) $(cpu_of "$logs/$suite.times")" >"$logs/$suite.rc"
    ) &
  done
  wait
elif [ ! -e "$from" ]; then
  echo "FAIL: $from, after which the runs must have ended, is missing"
  exit 1
fi

for suite in "$@"; do
  log="$logs/$suite.log"
  # a record from before RUN_TESTS_FROM is no run of this one
  if [ -n "$from" ] && [ ! "$logs/$suite.rc" -nt "$from" ]; then
    echo "FAIL $suite: no run that ended after $from"
    failed=$((failed + 1))
    unexpected=$((unexpected + 1))
    continue
  fi
  read -r rc seconds cpu < <(cat "$logs/$suite.rc" 2>/dev/null || echo "255 0 0")
  line=$(grep -E '^([A-Za-z-]+: )?[0-9]+ passed, [0-9]+ failed' "$log" 2>/dev/null | tail -n 1)
  if [ -z "$line" ]; then
    echo "FAIL $suite: no result line (exit $rc), see $log"
    failed=$((failed + 1))
    if ! grep -qF -- "- \`\`$suite\`\`" "$known" 2>/dev/null; then unexpected=$((unexpected + 1)); fi
    continue
  fi
  p=$(sed -E 's/^([A-Za-z-]+: )?([0-9]+) passed, ([0-9]+) failed.*/\2/' <<<"$line")
  f=$(sed -E 's/^([A-Za-z-]+: )?([0-9]+) passed, ([0-9]+) failed.*/\3/' <<<"$line")
  passed=$((passed + p))
  failed=$((failed + f))
  echo "$suite: $p passed, $f failed (${seconds} s, ${cpu} s CPU)"
  if [ "$f" -gt 0 ] || [ "$rc" -ne 0 ]; then
    # a failing test is accepted only if the known-issues list names it
    while read -r name; do
      if ! grep -qF -- "- \`\`$suite $name\`\`" "$known" 2>/dev/null; then
        echo "  unexpected failure: $suite $name"
        unexpected=$((unexpected + 1))
      else
        echo "  known failure: $suite $name"
      fi
    done < <(grep -E '^FAIL[: ] *' "$log" | sed -E 's/^FAIL[: ] *([^ :]+).*/\1/' | sort -u)
    # failures or a non-zero exit with no test named cannot be matched
    if ! grep -qE '^FAIL[: ]' "$log"; then
      echo "  exit $rc and $f failures without names in $log"
      unexpected=$((unexpected + 1))
    fi
  fi
done

echo "$passed passed, $failed failed"
[ "$unexpected" -eq 0 ]
