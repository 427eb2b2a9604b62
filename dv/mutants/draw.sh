#!/usr/bin/env bash
set -euo pipefail

if [ $# -lt 3 ]; then
  echo "usage: $0 UNIT COUNT FILE=TEST [FILE=TEST ...]" >&2
  exit 2
fi

cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
unit=$1
count=$2
shift 2

if [ ! -f "$table" ]; then
  printf 'id\tfile\tline\told_text\tdeliberate_bug\tunit\tlogic\ttest\twaiver\n' > "$table"
fi

# A fixed key stream, so the same files and table always give the same draw.
random_source() {
  openssl enc -aes-256-ctr -pass "pass:bingley-ssu-mutants:$1" -nosalt < /dev/zero 2> /dev/null
}

# CANDIDATES
# TEST is a unit testbench (group/tb_name) or a top-level test (name:seed).
# Lines that are already in the table are never drawn again. With DRAW_SINCE
# set to a commit, only lines added or changed since that commit are drawn,
# so a feature's rows come from its own lines.
candidates=$(mktemp)
trap 'rm -f "$candidates"' EXIT
added_lines() {
  if [ -z "${DRAW_SINCE:-}" ]; then
    awk '{ print NR }' "$1"
  else
    git diff -U0 "$DRAW_SINCE" -- "$1" \
      | sed -n -E 's/^@@ [^+]*\+([0-9]+)(,([0-9]+))? @@.*/\1 \3/p' \
      | awk '{ count = ($2 == "") ? 1 : $2; for (k = 0; k < count; k++) print $1 + k }'
  fi
}
for pair in "$@"; do
  file=${pair%%=*}
  test=${pair#*=}
  awk -v file="$file" -v test="$test" -f dv/mutants/operators.awk "$file" \
    | awk -F'\t' 'NR == FNR { keep[$1] = 1; next } ($2 in keep)' <(added_lines "$file") -
done | awk -F'\t' 'NR == FNR { if (FNR > 1) used[$2 FS $3] = 1; next } !(($1 FS $2) in used)' \
  "$table" - > "$candidates"

# SHARES
# New rows keep the whole table at half control and half data lines.
read -r control data next_id < <(awk -F'\t' '
  FNR > 1 { if ($7 == "control") control++; else data++; sub(/^M/, "", $1); if ($1 + 0 > last) last = $1 + 0 }
  END { print control + 0, data + 0, last + 1 }' "$table")
total=$((control + data + count))
want_control=$(((total + 1) / 2 - control))
[ "$want_control" -lt 0 ] && want_control=0
[ "$want_control" -gt "$count" ] && want_control=$count
want_data=$((count - want_control))

# A unit short of one kind gives the rest to the other, and later draws even
# out the table.
control_lines=$(awk -F'\t' '$3 == "control"' "$candidates" | wc -l)
data_lines=$(awk -F'\t' '$3 == "data"' "$candidates" | wc -l)
if [ "$want_data" -gt "$data_lines" ]; then
  want_control=$((count - data_lines))
  want_data=$data_lines
elif [ "$want_control" -gt "$control_lines" ]; then
  want_data=$((count - control_lines))
  want_control=$control_lines
fi

# DRAW
drawn=0
for class in control data; do
  want=$want_control
  [ "$class" = data ] && want=$want_data
  [ "$want" -eq 0 ] && continue
  available=$(awk -F'\t' -v class="$class" '$3 == class' "$candidates" | wc -l)
  if [ "$available" -lt "$want" ]; then
    echo "draw.sh: $unit has $available $class lines left, $want asked for" >&2
    exit 1
  fi
  while IFS=$'\t' read -r file line logic old new test; do
    printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t-\n' \
      "$((next_id + drawn))" "$file" "$line" "$old" "$new" "$unit" "$logic" "$test" >> "$table"
    drawn=$((drawn + 1))
  done < <(awk -F'\t' -v class="$class" '$3 == class' "$candidates" \
    | shuf -n "$want" --random-source=<(random_source "$unit:$class"))
done

echo "draw.sh: added $drawn rows for $unit"
