#!/usr/bin/env bash
# runs every proof named in proofs.txt and ends with "N passed, N failed";
# anything but a PASS from the solver (a failed property, an error, a
# time-out or an undecided induction) counts as a failure
set -u
here=$(cd "$(dirname "$0")" && pwd)
build=$(mkdir -p "${BUILD:-build}/formal" && cd "${BUILD:-build}/formal" && pwd)
passed=0
failed=0
unexpected=0
known_list="$here/../../doc/known_issues.rst"

# an option of the .sby file for the task: a line without a tag, or one whose
# tag is the task or one of its groups in the [tasks] section
sby_option() {
  local tags tag value
  tags=" $task $(sed -n '/^\[tasks\]/,/^\[/p' "$sby_file" | awk -v t="$task" '$1 == t { $1 = ""; print }') "
  sed -n -E "s/^((~?[a-z0-9_]+): *)?$1 +([^ ]+).*/\2|\3/p" "$sby_file" |
    while IFS='|' read -r tag value; do
      if [ -z "$tag" ] || { [ "${tag#\~}" = "$tag" ] && [[ "$tags" == *" $tag "* ]]; } ||
        { [ "${tag#\~}" != "$tag" ] && [[ "$tags" != *" ${tag#\~} "* ]]; }; then
        echo "$value"
      fi
    done | tail -n 1
}

while read -r folder task; do
  [ -z "$folder" ] && continue
  case "$folder" in \#*) continue ;; esac
  name=$folder${task:+_$task}
  sby_file="$here/$folder/$folder.sby"
  work="$build/$name"
  mode=$(sby_option mode)
  depth=$(sby_option depth)
  case "$mode" in
    bmc) kind="bounded, depth $depth" ;;
    cover) kind="every cover point reached within depth $depth" ;;
    *) kind="unbounded, induction depth $depth" ;;
  esac
  start=$(date +%s)
  (cd "$here/$folder" && sby -f -d "$work" "$folder.sby" ${task:+$task}) >"$build/$name.log" 2>&1
  seconds=$(($(date +%s) - start))
  status=$(cat "$work/status" 2>/dev/null | head -n 1 | cut -d ' ' -f 1)
  if [ "$status" = PASS ]; then
    echo "PASS $name ($kind, ${seconds}s)"
    passed=$((passed + 1))
  else
    echo "FAIL $name: ${status:-no status} ($kind, ${seconds}s), see $build/$name.log"
    grep -E 'failed assertion|unreached cover|summary: +mgz_' "$build/$name.log" | sed 's/^/  /'
    failed=$((failed + 1))
    # a failing proof is accepted only if the known-issues list names it
    if grep -qF -- "- \`\`formal $name\`\`" "$known_list" 2>/dev/null; then
      echo "  known failure: formal $name"
    else
      unexpected=$((unexpected + 1))
    fi
  fi
done <"$here/proofs.txt"

echo "$passed passed, $failed failed"
[ "$unexpected" -eq 0 ]
