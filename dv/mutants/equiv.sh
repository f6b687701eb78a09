#!/usr/bin/env bash
# proves each given mutant equivalent to the design: the mutated copy and the
# original sit in one miter whose outputs must agree in every cycle after a
# common reset; only a PASS of every unbounded proof counts, and a proof that
# reaches the time limit of its .sby file fails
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

  # the miter of each file, and the builds it is proved in
  sync_reset=0
  case "$file" in
    rtl/cellin/mgz_cellin_sat_lane.sv)
      module=mgz_cellin_sat_lane
      proof=sat_lane
      tasks=$(tr 'A-Z' 'a-z' <<<"$id")
      ;;
    rtl/cellin/mgz_cellin_lane_out.sv)
      module=mgz_cellin_lane_out
      proof=lane_out
      tasks="mem sat"
      ;;
    rtl/bch/mgz_bch.sv)
      module=mgz_bch
      proof=bch
      tasks="large small"
      ;;
    rtl/bch/mgz_bch_search.sv)
      module=mgz_bch_search
      proof=bch_search
      tasks="large small fail_read"
      ;;
    rtl/bitdi/mgz_bitdi_rows.sv)
      module=mgz_bitdi_rows
      proof=rows
      tasks="first second"
      ;;
    rtl/demap/mgz_demap_scale.sv)
      module=mgz_demap_scale
      proof=scale
      tasks="wide narrow"
      ;;
    rtl/bitdi/mgz_bitdi.sv)
      module=mgz_bitdi
      proof=bitdi
      tasks=bitdi
      sync_reset=1
      ;;
    rtl/bitdi/mgz_bitdi_colrow.sv)
      module=mgz_bitdi_colrow
      proof=colrow
      tasks=colrow
      sync_reset=1
      ;;
    rtl/tdi/mgz_tdi_fill.sv)
      module=mgz_tdi_fill
      proof=fill
      tasks=fill
      ;;
    *)
      echo "FAIL $id: no miter for ${file:-a row not in the table}"
      failed=$((failed + 1))
      continue
      ;;
  esac

  dir="$work/$id"
  rm -rf "$dir"
  mkdir -p "$dir"
  # a proof that turns registers into inputs reads both copies with their
  # asynchronous resets made synchronous, alike in both, from original.sv
  OLD="$old" NEW="$new" LINE="$line" MODULE="$module" SYNC_RESET="$sync_reset" python3 - "$file" "$dir/mutant.sv" "$dir/original.sv" <<'PY'
import os, re, sys
text = open(sys.argv[1]).read()
if os.environ['SYNC_RESET'] == '1':
    text = text.replace('always_ff @(posedge clk or negedge rst_n)', 'always_ff @(posedge clk)')
open(sys.argv[3], 'w').write(text)
lines = text.split('\n')
old = os.environ['OLD']
n = int(os.environ['LINE']) - 1
if not (0 <= n < len(lines) and lines[n].strip() == old):
    # the line may have moved; it is used only if its text is unique
    hits = [k for k, text in enumerate(lines) if text.strip() == old]
    if len(hits) != 1:
        sys.exit('line not found')
    n = hits[0]
lines[n] = lines[n].replace(old, os.environ['NEW'], 1)
module = os.environ['MODULE']
text = re.sub(r'\bmodule ' + module + r'\b', 'module ' + module + '_mutant', '\n'.join(lines), count=1)
open(sys.argv[2], 'w').write(text)
PY
  if [ $? -ne 0 ]; then
    echo "FAIL $id: mutated line not found"
    failed=$((failed + 1))
    continue
  fi
  sed "s|@ROOT@|$root|" "dv/mutants/equiv/$proof.sby" >"$dir/$proof.sby"

  proved=1
  for task in $tasks; do
    start=$(date +%s)
    (cd "$dir" && sby -f -d "$task" "$proof.sby" "$task") >"$dir/$task.log" 2>&1
    seconds=$(($(date +%s) - start))
    status=$(head -n 1 "$dir/$task/status" 2>/dev/null | cut -d ' ' -f 1)
    if [ "$status" = PASS ]; then
      echo "  $id $proof $task: proved in ${seconds}s"
    else
      echo "  $id $proof $task: ${status:-no status} after ${seconds}s, see $dir/$task.log"
      proved=0
    fi
  done

  if [ "$proved" -eq 1 ]; then
    echo "PASS $id: equivalent to the design"
    passed=$((passed + 1))
  else
    echo "FAIL $id: not proved"
    failed=$((failed + 1))
  fi
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
