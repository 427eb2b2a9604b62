#!/bin/sh
# Usage: report.sh PNR_DIR UNIT...

pnr_dir=$1
shift
status=0

echo "| unit | size | cells | area (um2) | setup slack WC (ps) | hold slack BC (ps) | recovery slack WC (ps) | recovery slack BC (ps) | removal slack WC (ps) | removal slack BC (ps) | DRC violations | unrouted nets | result |"
echo "|---|---|---|---|---|---|---|---|---|---|---|---|---|"

for unit in "$@"; do
  reports=$pnr_dir/$unit/reports/asap7/$unit/base
  size=full
  if [ -s "$pnr_dir/$unit/parameters.txt" ] && [ -n "$(tr -d ' \n' < "$pnr_dir/$unit/parameters.txt")" ]; then
    size=$(tr '\n' ' ' < "$pnr_dir/$unit/parameters.txt" | sed 's/ *$//')
  fi

  missing=
  files=
  for file in "$reports/6_corners.rpt" "$reports/5_route_drc.rpt"; do
    if [ -f "$file" ]; then files="$files $file"; else missing="$missing $file"; fi
  done

  # Every line of both reports must be read, or the unit fails. A unit with
  # asynchronous pins needs recovery and removal slack at both corners.
  awk -v unit="$unit" -v size="$size" -v missing="$missing" '
    function number(value) { return value ~ /^-?[0-9]+(\.[0-9]+)?$/ }
    FILENAME ~ /6_corners.rpt$/ {
      if ($2 == "slack" && NF == 4 && number($4)) {
        if ($1 == "setup") { setup[$3] = $4; next }
        if ($1 == "hold") { hold[$3] = $4; next }
        if ($1 == "recovery") { recovery[$3] = $4; next }
        if ($1 == "removal") { removal[$3] = $4; next }
      }
      if ($1 == "asynchronous" && $2 == "pins" && NF == 3 && $3 ~ /^[0-9]+$/) { async = $3; next }
      if ($1 == "cells" && NF == 2) { cells = $2; next }
      if ($1 == "area" && NF == 2) { area = $2; next }
      if ($1 == "unrouted" && $2 == "nets" && NF == 3) { unrouted = $3; next }
      bad = bad "\n  unparsed in " FILENAME ": " $0; next
    }
    FILENAME ~ /5_route_drc.rpt$/ {
      if ($0 ~ /^violation type:/) { drc++; next }
      if ($0 ~ /^[ \t]+(srcs|bbox|comment|congestion)/) { next }
      bad = bad "\n  unparsed in " FILENAME ": " $0; next
    }
    END {
      count = split(missing, absent, " ")
      for (i = 1; i <= count; i++) bad = bad "\n  missing " absent[i]
      split("WC BC", corners, " ")
      for (i = 1; i <= 2; i++) {
        if (!(corners[i] in setup) || !(corners[i] in hold)) bad = bad "\n  no slack for corner " corners[i]
        if (async > 0 && (!(corners[i] in recovery) || !(corners[i] in removal)))
          bad = bad "\n  no recovery or removal slack for corner " corners[i]
      }
      if (async == "") bad = bad "\n  count of asynchronous pins missing"
      if (cells == "" || area == "" || unrouted == "") bad = bad "\n  cells, area or unrouted nets missing"
      result = "pass"
      for (i = 1; i <= 2; i++) {
        if (setup[corners[i]] < 0) result = "fail (setup " corners[i] ")"
        if (hold[corners[i]] < 0) result = "fail (hold " corners[i] ")"
        if (async > 0 && recovery[corners[i]] < 0) result = "fail (recovery " corners[i] ")"
        if (async > 0 && removal[corners[i]] < 0) result = "fail (removal " corners[i] ")"
      }
      if (drc > 0) result = "fail (DRC)"
      if (unrouted > 0) result = "fail (unrouted)"
      if (bad != "") {
        drc_count = missing ~ /5_route_drc/ ? "" : drc + 0
        printf "| %s | %s | | | | | | | | | %s | | fail (report) |%s\n", unit, size, drc_count, bad
        exit 1
      }
      for (i = 1; i <= 2; i++) {
        recovery_text[i] = async > 0 ? sprintf("%.1f", recovery[corners[i]]) : "none"
        removal_text[i] = async > 0 ? sprintf("%.1f", removal[corners[i]]) : "none"
      }
      printf "| %s | %s | %d | %.1f | %.1f | %.1f | %s | %s | %s | %s | %d | %d | %s |\n", unit, size, cells, area,
        setup["WC"], hold["BC"], recovery_text[1], recovery_text[2], removal_text[1], removal_text[2], drc, unrouted, result
      exit (result != "pass")
    }' /dev/null $files || status=1
done

exit $status
