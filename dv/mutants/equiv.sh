#!/usr/bin/env bash
# proves each given mutant of the satellite lane equivalent to the design: the
# mutated copy and the original sit in one miter whose outputs must agree in
# every cycle after a common reset; only a PASS of the unbounded proof counts
set -uo pipefail
cd "$(dirname "$0")/../.."
root=$(pwd)
table=dv/mutants/mutants.tsv
work=$(mkdir -p "${BUILD:-build}/mutants/equiv" && cd "${BUILD:-build}/mutants/equiv" && pwd)
passed=0
failed=0

for id in "$@"; do
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  IFS=$'\t' read -r _ unit file line class old new test <<<"$row"
  if [ "$file" != rtl/cellin/mgz_cellin_sat_lane.sv ]; then
    echo "FAIL $id: no miter for $file"
    failed=$((failed + 1))
    continue
  fi
  dir="$work/$id"
  rm -rf "$dir"
  mkdir -p "$dir"
  OLD="$old" NEW="$new" python3 - "$file" "$dir/mutant.sv" <<'PY'
import os, sys
lines = open(sys.argv[1]).read().split('\n')
hits = [n for n, text in enumerate(lines) if text.strip() == os.environ['OLD']]
if len(hits) != 1:
    sys.exit('line not found once')
lines[hits[0]] = lines[hits[0]].replace(os.environ['OLD'], os.environ['NEW'], 1)
text = '\n'.join(lines).replace('module mgz_cellin_sat_lane', 'module mgz_cellin_sat_lane_mutant', 1)
open(sys.argv[2], 'w').write(text)
PY
  if [ $? -ne 0 ]; then
    echo "FAIL $id: mutated line not found"
    failed=$((failed + 1))
    continue
  fi
  sed "s|@ROOT@|$root|" dv/mutants/equiv/equiv.sby >"$dir/equiv.sby"
  (cd "$dir" && sby -f -d run equiv.sby) >"$dir.log" 2>&1
  if grep -q 'DONE (PASS, rc=0)' "$dir.log"; then
    echo "PASS $id: equivalent to the design"
    passed=$((passed + 1))
  else
    echo "FAIL $id: not proved, see $dir.log"
    failed=$((failed + 1))
  fi
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
