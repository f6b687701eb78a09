#!/usr/bin/env bash
# runs the tests of TB_ROWS as one batch of the simulator and leaves each
# test's log and exit code in TB_LOG_DIR, as run_top.sh's own runs do; the
# design is compiled once for all tests with the same build options
# usage: TB_ROWS=FILE TB_LOG_DIR=DIR sim_batch.sh COMMAND... with a row of
# FILE being a test's name and its own options
set -u
: "${TB_ROWS:?TB_ROWS names the file of tests}"
: "${TB_LOG_DIR:?TB_LOG_DIR names the log folder}"
: "${TB_TIMEOUT:=1800}"
: "${TB_JOBS:=$(nproc)}"

out=$TB_LOG_DIR/batch
lanes=$TB_LOG_DIR/batch.lanes
rm -rf "$out"
mapfile -t tests < <(sed -E 's/ .*//' "$TB_ROWS")
sed -E 's/^[^ ]+ *//; s/  +/ /g; s/ +$//' "$TB_ROWS" >"$lanes"

# every row and every compile has the time limit of one test, and the batch
# as a whole twice the rows' share of it, so a stuck batch still ends
rounds=$(((${#tests[@]} + TB_JOBS - 1) / TB_JOBS))
timeout $((TB_TIMEOUT * (2 * rounds + 1))) "$@" --lanes "$lanes" --out "$out" -j "$TB_JOBS" \
  --timeout "$TB_TIMEOUT" --compile-timeout "$TB_TIMEOUT" >"$TB_LOG_DIR/batch.log" 2>&1

# a row's exit code is written only from its own record; a timed-out row
# gets 124, as from timeout(1), and a row without a record gets none. The
# batch keeps the files that a row writes under its own folder, by their
# path below the working folder or from the root, so they are put in place.
for row in "${!tests[@]}"; do
  test=${tests[$row]}
  log=$TB_LOG_DIR/$test.log
  cat "$out/rows/$row/stdout" "$out/rows/$row/stderr" >"$log" 2>/dev/null
  [ -d "$out/rows/$row/files" ] && cp -a "$out/rows/$row/files/." .
  [ -d "$out/rows/$row/root" ] && cp -a "$out/rows/$row/root/." /
  options=$(sed -n "$((row + 1))p" "$lanes")
  listed=$(awk -v row="$row" '$1 == row { sub(/^[0-9]+ /, ""); print }' "$out/rows.txt" 2>/dev/null)
  record=$(awk -v row="$row" '$1 == row { sub(/^[0-9]+ /, ""); print }' "$out/records.txt" 2>/dev/null)
  rc=""
  if [ ! -e "$out/records.txt" ]; then
    echo "the batch left no records, see $TB_LOG_DIR/batch.log" >>"$log"
  elif [ "$listed" != "$options" ]; then
    echo "batch row $row is not this test's (listed as '$listed'), see $TB_LOG_DIR/batch.log" >>"$log"
  elif [[ $record =~ ^V\ EXIT\ status=([0-9]+)$ ]]; then
    rc=${BASH_REMATCH[1]}
  elif [ "$record" = "V NONE timeout" ]; then
    rc=124
  else
    echo "no exit code in the batch record '$record', see $TB_LOG_DIR/batch.log" >>"$log"
  fi
  [ -n "$rc" ] && echo "$rc" >"$TB_LOG_DIR/$test.rc"
done
exit 0
