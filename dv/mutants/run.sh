#!/usr/bin/env bash
set -uo pipefail

cd "$(dirname "$0")/../.."
repo=$PWD
table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
out=${MUTANT_DIR:-build/mutants}
wall=${MUTANT_WALL_SECONDS:-600}

if ! [[ "$wall" =~ ^[1-9][0-9]*$ ]]; then
  echo "run.sh: MUTANT_WALL_SECONDS must be a whole number of seconds"
  exit 1
fi

if [ ! -f "$table" ]; then
  echo "run.sh: $table is missing"
  exit 1
fi

waivers=$(awk -F'\t' 'FNR > 1 && $9 != "-"' "$table" | wc -l)
if [ "$waivers" -gt 2 ]; then
  echo "run.sh: $waivers waivers in $table, at most 2 are allowed"
  exit 1
fi

mkdir -p "$out"
results=$out/results.tsv
: > "$results"

# A failing test kills the mutant. A copy that does not build or a run that
# reaches the wall-clock limit kills nothing.
run_test() {
  local copy=$1 test=$2 status
  if [[ "$test" == */* ]]; then
    make -s --no-print-directory -C "$copy" unit-build TEST="$test" BUILD=out > "$copy/build.log" 2>&1 \
      || { echo NO_BUILD; return; }
    timeout "$wall" make -s --no-print-directory -C "$copy" unit-results UNIT_TESTS="$test" \
      UNIT_WALL_SECONDS=$((wall + 60)) BUILD=out > "$copy/run.log" 2>&1
    status=$?
    if [ "$status" -eq 124 ]; then
      echo TIMEOUT
    elif grep -q '^PASS' "$copy"/out/unit/*.result 2> /dev/null; then
      echo SURVIVED
    else
      echo KILLED
    fi
  else
    # An empty test list builds the harness and runs nothing.
    echo '# build only' > "$copy/out.list"
    make -s --no-print-directory -C "$copy" top-results TEST_LIST=out.list BUILD=out > "$copy/build.log" 2>&1
    if [ -e "$copy/out/top/results/harness.result" ] || [ ! -x "$copy/out/top/obj/Vbss_top" ]; then
      echo NO_BUILD
      return
    fi
    timeout "$wall" "$copy/out/top/obj/Vbss_top" "+test=${test%%:*}" "+seed=${test##*:}" \
      > "$copy/run.log" 2>&1 < /dev/null
    status=$?
    if [ "$status" -eq 124 ]; then
      echo TIMEOUT
    elif [ "$status" -eq 0 ]; then
      echo SURVIVED
    else
      echo KILLED
    fi
  fi
}

while IFS=$'\t' read -r id file line old new unit logic test waiver; do
  [ "$id" = id ] && continue
  [ $# -gt 0 ] && [[ " $* " != *" $id "* ]] && continue

  # COPY AND MUTATE
  # The fault goes on the line that still holds the old text, nearest to the
  # recorded number, so edits above it do not lose the row.
  copy=$out/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r rtl "$copy/rtl"
  ln -s "$repo/dv" "$repo/tools" "$repo/Makefile" "$copy/"
  found=$(OLD=$old awk -v line="$line" '
    { text = $0; sub(/^[ \t]+/, "", text); sub(/[ \t]+$/, "", text) }
    text == ENVIRON["OLD"] { distance = FNR > line ? FNR - line : line - FNR
      if (best == "" || distance < nearest) { best = FNR; nearest = distance } }
    END { print best }' "$file")

  if [ -z "$found" ]; then
    status=LINE_GONE
  else
    NEW=$new awk -v line="$found" '
      FNR == line { match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"] } { print }' \
      "$file" > "$copy/$file"
    status=$(run_test "$copy" "$test")
  fi

  if [ "$status" != KILLED ] && [ "$waiver" != "-" ]; then
    status="$status (waived: $waiver)"
  fi
  printf '%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$file:${found:-$line}" "$test" "$status" | tee -a "$results"
done < "$table"

# SUMMARY
awk -F'\t' '
  { rows++ }
  $5 == "KILLED" { killed++ }
  $5 ~ /waived/ { waived++ }
  END { printf "%d mutants, %d killed, %d waived, %d not killed\n", rows, killed, waived, rows - killed - waived
        exit (rows == 0 || rows - killed - waived > 0) }' "$results"
