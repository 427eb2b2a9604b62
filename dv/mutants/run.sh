#!/usr/bin/env bash
set -uo pipefail

cd "$(dirname "$0")/../.."
repo=$PWD
table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
out=${MUTANT_DIR:-build/mutants}
wall=${MUTANT_WALL_SECONDS:-600}
jobs=${MUTANT_JOBS:-$(nproc)}

for setting in "MUTANT_WALL_SECONDS=$wall" "MUTANT_JOBS=$jobs"; do
  if ! [[ "${setting#*=}" =~ ^[1-9][0-9]*$ ]]; then
    echo "run.sh: ${setting%%=*} must be a whole number"
    exit 1
  fi
done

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

# HARNESS CACHE
# Top-level rows compile the same C++ testbench, so they share a compiler
# cache, the caller's own where CCACHE_DIR is set. Paths under the repository
# are hashed relative to the build folder, which is alike in every copy.
cache=
if command -v ccache > /dev/null; then
  cache=ccache
  export CCACHE_DIR=${CCACHE_DIR:-$(cd "$out" && pwd -P)/ccache} CCACHE_BASEDIR=$(pwd -P)
fi

# A copy of rtl/ with the repository's dv/, tools/ and Makefile beside it.
make_copy() {
  rm -rf "$1"
  mkdir -p "$1"
  cp -r rtl "$1/rtl"
  ln -s "$repo/dv" "$repo/tools" "$repo/Makefile" "$1/"
}

# An empty test list builds the harness and runs nothing.
build_harness() {
  echo '# build only' > "$1/out.list"
  make -s --no-print-directory -C "$1" top-results TEST_LIST=out.list BUILD=out JOBS="$2" \
    SIM_CPP_CACHE="$cache" > "$1/build.log" 2>&1
  [ ! -e "$1/out/top/results/harness.result" ] && [ -x "$1/out/top/obj/Vbss_top" ]
}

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
    build_harness "$copy" 2 || { echo NO_BUILD; return; }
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

# COPY, MUTATE AND RUN
# The fault goes on the line that still holds the old text, nearest to the
# recorded number, so edits above it do not lose the row. The row's result
# line is left in its copy as row.tsv.
run_row() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 unit=$6 test=$7 waiver=$8
  local copy=$out/$id found status
  make_copy "$copy"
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
  printf '%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$file:${found:-$line}" "$test" "$status" \
    | tee "$copy/row.tsv"
}

# ROWS
# Up to MUTANT_JOBS rows run at once. The unchanged design is built first, in
# the background, so that the top-level rows find its objects in the cache.
# Unit rows run meanwhile, and the top-level rows follow.
wanted=" $* "
is_selected() {
  [ "$1" != id ] && { [ "$wanted" = "  " ] || [[ "$wanted" == *" $1 "* ]]; }
}

top_rows=0
while IFS=$'\t' read -r id _ _ _ _ _ _ test _; do
  is_selected "$id" && [[ "$test" != */* ]] && top_rows=$((top_rows + 1))
done < "$table"

base=
if [ -n "$cache" ] && [ "$top_rows" -gt 0 ]; then
  { make_copy "$out/base"
    build_harness "$out/base" "$jobs" || echo "run.sh: the unchanged design did not build (see $out/base/build.log)"
  } < /dev/null &
  base=$!
fi

for pass in unit top; do
  [ "$pass" = top ] && [ -n "$base" ] && wait "$base"
  while IFS=$'\t' read -r id file line old new unit logic test waiver; do
    is_selected "$id" || continue
    if [[ "$test" == */* ]]; then kind=unit; else kind=top; fi
    [ "$kind" = "$pass" ] || continue
    while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
      wait -n
    done
    run_row "$id" "$file" "$line" "$old" "$new" "$unit" "$test" "$waiver" < /dev/null &
  done < "$table"
done
wait

# SUMMARY
# Rows are gathered in table order. A row that left no result line fails.
while IFS=$'\t' read -r id _; do
  is_selected "$id" || continue
  if [ -s "$out/$id/row.tsv" ]; then
    cat "$out/$id/row.tsv"
  else
    printf '%s\t-\t-\t-\tNO_RESULT\n' "$id"
  fi
done < "$table" > "$results"

awk -F'\t' '
  { rows++ }
  $5 == "KILLED" { killed++ }
  $5 ~ /waived/ { waived++ }
  END { printf "%d mutants, %d killed, %d waived, %d not killed\n", rows, killed, waived, rows - killed - waived
        exit (rows == 0 || rows - killed - waived > 0) }' "$results"
