#!/usr/bin/env bash
# applies each mutant of the given units to a copy of the tree and runs its
# test there; a mutant is killed only when the test runs and reports a failure.
# MUTANT_IDS narrows the rows to those ids.
set -uo pipefail
cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
build=${BUILD:-build}
work=$build/mutants
mkdir -p "$work"
units=" $* "
ids_only=" ${MUTANT_IDS:-} "
jobs=${MUTANT_JOBS:-$(nproc)}

# one mutant in its own copy; the verdict goes to $work/$id.result
run_one() {
  local id=$1 unit=$2 file=$3 line=$4 old=$5 new=$6 test=$7
  local copy="$work/$id" current moved result fails verdict
  rm -rf "$copy"
  mkdir -p "$copy"
  git ls-files -z | xargs -0 cp -p --parents -t "$copy"
  # generated vectors keep their times, so the copy does not remake them
  for vectors in decoder/vectors bch/vectors.txt bch/bm_vectors.txt inpath/ref tdi/vectors; do
    if [ -e "$build/$vectors" ]; then
      mkdir -p "$copy/build/$(dirname "$vectors")"
      cp -rp "$build/$vectors" "$copy/build/$vectors"
    fi
  done
  current=$(sed -n "${line}p" "$copy/$file" | sed -E 's/^\s+//')
  if [ "$current" != "$old" ]; then
    # the line may have moved; it is used only if its text is unique
    moved=$(OLD="$old" python3 -c 'import os, sys
old = os.environ["OLD"]
hits = [n + 1 for n, text in enumerate(open(sys.argv[1]).read().split("\n")) if text.strip() == old]
print(hits[0] if len(hits) == 1 else "")' "$copy/$file")
    if [ -z "$moved" ]; then
      echo "broken $id: line gone, not run" >"$work/$id.result"
      rm -rf "$copy"
      return
    fi
    line=$moved
  fi
  OLD="$old" NEW="$new" LINE="$line" python3 - "$copy/$file" <<'PY'
import os, sys
path = sys.argv[1]
lines = open(path).read().split('\n')
n = int(os.environ['LINE']) - 1
lines[n] = lines[n].replace(os.environ['OLD'], os.environ['NEW'], 1)
open(path, 'w').write('\n'.join(lines))
PY
  # the test stops at its first failing run, which is enough for a kill
  env -u MAKEFLAGS -u MAKELEVEL make --no-print-directory -C "$copy" BUILD=build SIM_STOP_FIRST=1 \
    "$test" >"$copy.log" 2>&1
  result=$(grep -E '^([A-Za-z-]+: )?[0-9]+ passed, [0-9]+ failed' "$copy.log" | tail -n 1)
  fails=$(sed -E 's/^([A-Za-z-]+: )?[0-9]+ passed, ([0-9]+) failed.*/\2/' <<<"$result")
  if [ -z "$result" ]; then
    verdict="broken $id $unit: no result (build error or crash), not a kill"
  elif [ "$fails" -gt 0 ]; then
    verdict="killed $id $unit: killed by $test"
  elif grep -qF -- "- \`\`mutant $id\`\`" doc/known_issues.rst; then
    verdict="listed $id $unit: survived $test (listed in the known issues)"
  else
    verdict="survived $id $unit: SURVIVED $test"
  fi
  echo "$verdict" >"$work/$id.result"
  rm -rf "$copy"
}

# the vector sets are made once, before any copy, because the BCH set alone
# takes gigabytes to make; a step that runs beside this one must not be making
# them at the same time. Only the decoder, BCH and input-path benches read
# them.
if awk -F'\t' -v units="$units" -v ids="$ids_only" '$1 ~ /^M/ && (units == "  " || index(units, " " $2 " ")) &&
    (ids == "  " || index(ids, " " $1 " ")) && $8 ~ /^sim-(decoder|bch|inpath)/ { found = 1 }
    END { exit !found }' "$table"; then
  make --no-print-directory test-vectors >"$work/vectors.log" 2>&1 ||
    echo "vector generation failed, see $work/vectors.log"
fi
# the deinterleaver's vectors take seconds, so its rows alone make just these
if awk -F'\t' -v units="$units" -v ids="$ids_only" '$1 ~ /^M/ && (units == "  " || index(units, " " $2 " ")) &&
    (ids == "  " || index(ids, " " $1 " ")) && $8 ~ /^sim-tdi$/ { found = 1 }
    END { exit !found }' "$table"; then
  make --no-print-directory tdi-vectors >"$work/tdi-vectors.log" 2>&1 ||
    echo "vector generation failed, see $work/tdi-vectors.log"
fi

ids=()
while IFS=$'\t' read -r id unit file line class old new test; do
  [ "$id" = id ] && continue
  [[ "$id" == "#"* ]] && continue
  [ -n "${*}" ] && [[ "$units" != *" $unit "* ]] && continue
  [ -n "${MUTANT_IDS:-}" ] && [[ "$ids_only" != *" $id "* ]] && continue
  ids+=("$id")
  rm -f "$work/$id.result"
  if [[ " ${MUTANTS_PROVED:-} " == *" $id "* ]]; then
    echo "proved $id $unit: proved equivalent by make mutants-equiv, not run against $test" >"$work/$id.result"
    continue
  fi
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
  run_one "$id" "$unit" "$file" "$line" "$old" "$new" "$test" &
done <"$table"
wait

killed=0
survived=0
broken=0
listed=0
proved=0
for id in "${ids[@]}"; do
  verdict=$(cat "$work/$id.result" 2>/dev/null || echo "broken $id: no verdict")
  echo "${verdict#* }"
  case "${verdict%% *}" in
    killed) killed=$((killed + 1)) ;;
    listed) listed=$((listed + 1)) ;;
    proved) proved=$((proved + 1)) ;;
    survived) survived=$((survived + 1)) ;;
    *) broken=$((broken + 1)) ;;
  esac
done

echo "mutants: $killed killed, $((survived + listed)) survived ($listed listed), $proved proved equivalent, $broken not run"
[ "$survived" -eq 0 ] && [ "$broken" -eq 0 ]
