#!/usr/bin/env bash
# draws mutant lines once with shuf and appends them to mutants.tsv; rows are
# never rewritten, later draws only add rows. With units named after the seed,
# each of them gets count rows of its own, taken from its files in turn.
# --files 'F ...' draws from those files alone, and --since REV from the lines
# that were added or changed after commit REV alone.
set -euo pipefail
cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
only_files=""
since=""
while [ $# -gt 0 ]; do
  case "$1" in
    --files) only_files=" $2 "; shift 2 ;;
    --since) since=$2; shift 2 ;;
    *) break ;;
  esac
done
if [ -n "$since" ]; then
  git rev-parse --verify --quiet "$since^{commit}" >/dev/null || { echo "draw.sh: no commit $since" >&2; exit 1; }
fi
count=${1:-30}
seed=${2:-megrez}
shift 2 || true
only_units=("$@")

# the common folder's FIFO is exercised by the input-path bench; its other
# files have benches of their own, so a draw there names the FIFO with --files
declare -A unit_test=(
  [regs]=sim-regs [cellin]=sim-cellin [demap]=sim-inpath [bitdi]=sim-inpath
  [pool]=sim-poolout [out]=sim-poolout [seq]=sim-decoder [ldpc]=sim-decoder
  [bch]=sim-bch [common]=sim-inpath [tdi]=sim-tdi
)

control_re='valid|ready|state|count|cnt|_en|enable|last|full|empty|busy|idle|grant|req|ptr|index|pending|stall|hazard|flush|pause|quota|free|kind|addr|_ok'

# candidate lines: logic lines of the units' synthesis sources holding one of
# the operators below
candidates() {
  local units=("${only_units[@]}")
  [ "${#units[@]}" -gt 0 ] || units=("${!unit_test[@]}")
  for unit in "${units[@]}"; do
    for file in rtl/"$unit"/*.sv; do
      case "$file" in *_chk.sv) continue ;; esac
      [ -z "$only_files" ] || [[ "$only_files" == *" $file "* ]] || continue
      grep -nE '(==|!=|&&|\|\||<=|>=| < | > | \+ 1|1.b[01]|!)' "$file" |
        grep -vE '^[0-9]+:\s*(//|`|import|parameter|localparam|module|input|output|logic\b|typedef)' |
        grep -vE 'always_ff|posedge|negedge|assert|\$|rst_n|for \(' |
        sed -E "s|^([0-9]+):.*|$unit\t$file\t\1|" |
        if [ -n "$since" ]; then
          awk -F'\t' 'NR == FNR { keep[$1] = 1; next } keep[$3]' <(changed_lines "$file") -
        else
          cat
        fi
    done
  done
}

# line numbers of the file that differ from commit $since, a new file wholly
changed_lines() {
  git diff -U0 --no-color "$since" -- "$1" |
    sed -nE 's/^@@ -[0-9,]+ \+([0-9]+)(,([0-9]+))? @@.*/\1 \3/p' |
    awk '{ n = ($2 == "") ? 1 : $2; for (k = 0; k < n; k++) print $1 + k }'
  echo 0
}

pick_fault() {
  local text=$1
  local -a ops=('==/!=' '!=/==' '&&/||' '||/&&' ' + 1/ - 1' ' >= / > ' ' > / >= ' ' < / <= ' "1'b1/1'b0" "1'b0/1'b1" '!/')
  local op from to
  for op in "${ops[@]}"; do
    from=${op%%/*}
    to=${op#*/}
    if [[ "$text" == *"$from"* ]]; then
      printf '%s\t%s\n' "$from" "$to"
      return
    fi
  done
}

[ -f "$table" ] || printf '# deliberate test bugs, each applied alone to a copy of the tree by dv/mutants/run.sh; drawn by dv/mutants/draw.sh\nid\tunit\tfile\tline\tclass\told\tnew\ttest\n' >"$table"
# ids continue from the highest one, since a row whose line is gone leaves
next=$(($(sed -nE 's/^M0*([0-9]+)\t.*/\1/p' "$table" | sort -n | tail -n 1) + 1))

# lines already in the table are not drawn again
all=$(comm -23 <(candidates | sort) <(awk -F'\t' '$1 ~ /^M/ { print $2 "\t" $3 "\t" $4 }' "$table" | sort))
ctrl=$(while IFS=$'\t' read -r unit file line; do
  if sed -n "${line}p" "$file" | grep -qE "$control_re"; then printf '%s\t%s\t%s\n' "$unit" "$file" "$line"; fi
done <<<"$all")
data=$(comm -23 <(echo "$all") <(echo "$ctrl"))

# round robin over the files of the shuffled pool, so that a unit's rows
# spread over its files
spread() {
  awk -F'\t' '{ print (seen[$2]++) "\t" NR "\t" $0 }' | sort -t$'\t' -k1,1n -k2,2n | cut -f3-
}

# shuffles the whole pool once and keeps the first n lines that take a fault
draw() {
  local class=$1 n=$2 pool=$3
  [ -n "$pool" ] || return 0
  shuf --random-source=<(yes "$seed-$class") <<<"$pool" | spread |
    while IFS=$'\t' read -r unit file line; do
      [ "$n" -gt 0 ] || break
      old=$(sed -n "${line}p" "$file" | sed -E 's/^\s+//')
      from="" to=""
      IFS=$'\t' read -r from to < <(pick_fault "$old") || true
      [ -n "${from:-}" ] || continue
      new=${old/"$from"/"$to"}
      n=$((n - 1))
      printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$unit" "$file" "$line" "$class" "$old" "$new" "${unit_test[$unit]}"
    done
}

{
  if [ "${#only_units[@]}" -eq 0 ]; then
    draw control $((count / 2)) "$ctrl"
    draw data $((count - count / 2)) "$data"
  else
    for unit in "${only_units[@]}"; do
      draw control $((count / 2)) "$(grep -P "^$unit\t" <<<"$ctrl" || true)"
      draw data $((count - count / 2)) "$(grep -P "^$unit\t" <<<"$data" || true)"
    done
  fi
} | while IFS= read -r row; do
  printf 'M%02d\t%s\n' "$next" "$row"
  next=$((next + 1))
done >>"$table"
