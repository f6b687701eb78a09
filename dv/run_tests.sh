#!/usr/bin/env bash
# runs each suite target, adds up the suites' closing lines and checks the
# failures against the known-issues list
set -u
build=${BUILD:-build}
logs="$build/test-logs"
mkdir -p "$logs"
known=doc/known_issues.rst
passed=0
failed=0
unexpected=0

for suite in "$@"; do
  log="$logs/$suite.log"
  make --no-print-directory "$suite" >"$log" 2>&1
  rc=$?
  line=$(grep -E '^([A-Za-z-]+: )?[0-9]+ passed, [0-9]+ failed' "$log" | tail -n 1)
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
  echo "$suite: $p passed, $f failed"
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
    if [ "$f" -gt 0 ] && ! grep -qE '^FAIL[: ]' "$log"; then
      echo "  failures without names in $log"
      unexpected=$((unexpected + 1))
    fi
  fi
done

echo "$passed passed, $failed failed"
[ "$unexpected" -eq 0 ]
