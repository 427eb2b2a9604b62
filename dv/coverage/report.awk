# Inputs in order: the exclusion list, the merged lcov data, then the cover point files.

function trim(text) {
  sub(/^[ \t]+/, "", text)
  sub(/[ \t]+$/, "", text)
  return text
}

# EXCLUSIONS
# "<file> | <source line> | <reason>", where the source line is matched after trimming
FILENAME == ARGV[1] {
  if ($0 ~ /^[ \t]*(#|$)/) next
  count = split($0, field, " [|] ")
  if (count != 3 || trim(field[3]) == "") {
    printf "%s:%d: expected <file> | <source line> | <reason>\n", FILENAME, FNR
    broken = 1
    next
  }
  exclusions++
  excluded_file[exclusions] = trim(field[1])
  excluded_text[exclusions] = trim(field[2])
  excluded_reason[exclusions] = trim(field[3])
  next
}

# LCOV DATA
/^SF:/ {
  file = substr($0, 4)
  sub(/.*\/rtl\//, "rtl/", file)
  keep = file ~ /^rtl\/bss_[^\/]*\.sv$/
  if (keep) files[file] = 1
  delete branch_ordinal
  next
}
keep && /^DA:/ {
  split(substr($0, 4), field, ",")
  key = file " " field[1]
  line_seen[key] = 1
  if (field[2] > 0) line_hit[key] = 1
  next
}
keep && /^BRDA:/ {
  # Points of one line may share a block and a name, so they are told apart by their order
  split(substr($0, 6), field, ",")
  key = file " " field[1] " " ++branch_ordinal[field[1]]
  branch_seen[key] = 1
  if (field[4] != "-" && field[4] > 0) branch_hit[key] = 1
  next
}

# COVER POINTS
FILENAME ~ /\.points$/ {
  if (!($1 in point_count)) point_order[++points] = $1
  point_count[$1] += $2
  next
}

END {
  if (broken) exit 1

  # Each exclusion names exactly one source line
  for (i = 1; i <= exclusions; i++) {
    source = excluded_file[i]
    found = 0
    number = 0
    while ((getline text < source) > 0) {
      number++
      if (trim(text) == excluded_text[i]) {
        found++
        excluded_line[source " " number] = 1
      }
    }
    close(source)
    if (found != 1) {
      printf "exclusion %d (%s) matches %d lines of %s\n", i, excluded_text[i], found, source
      broken = 1
    }
  }
  if (broken) exit 1

  for (key in line_seen) {
    split(key, part, " ")
    if ((part[1] " " part[2]) in excluded_line) { line_excluded++; continue }
    lines[part[1]]++
    if (key in line_hit) lines_hit[part[1]]++
  }
  for (key in branch_seen) {
    split(key, part, " ")
    if ((part[1] " " part[2]) in excluded_line) { branch_excluded++; continue }
    branches[part[1]]++
    if (key in branch_hit) branches_hit[part[1]]++
  }

  # PER FILE
  printf "%-32s %17s %17s\n", "file", "lines", "branches"
  count = 0
  for (file in files) order[++count] = file
  for (i = 2; i <= count; i++)
    for (j = i; j > 1 && order[j - 1] > order[j]; j--) {
      swap = order[j]; order[j] = order[j - 1]; order[j - 1] = swap
    }
  for (i = 1; i <= count; i++) {
    file = order[i]
    line_total += lines[file]
    line_total_hit += lines_hit[file]
    branch_total += branches[file]
    branch_total_hit += branches_hit[file]
    printf "%-32s %5.1f%% %4d/%-4d  %5.1f%% %4d/%-4d\n", file,
      lines[file] ? 100 * lines_hit[file] / lines[file] : 100, lines_hit[file], lines[file],
      branches[file] ? 100 * branches_hit[file] / branches[file] : 100, branches_hit[file], branches[file]
  }
  line_percent = line_total ? 100 * line_total_hit / line_total : 0
  branch_percent = branch_total ? 100 * branch_total_hit / branch_total : 0
  printf "%-32s %5.1f%% %4d/%-4d  %5.1f%% %4d/%-4d\n", "total", line_percent, line_total_hit, line_total,
    branch_percent, branch_total_hit, branch_total
  printf "%d line and %d branch points excluded by %d exclusions\n", line_excluded, branch_excluded, exclusions

  # COVER POINTS
  missed = 0
  printf "\n%-32s %10s\n", "cover point", "hits"
  for (i = 1; i <= points; i++) {
    printf "%-32s %10d\n", point_order[i], point_count[point_order[i]]
    if (point_count[point_order[i]] == 0) missed++
  }

  failed = 0
  if (line_percent < minimum) { printf "line coverage below %d%%\n", minimum; failed = 1 }
  if (branch_percent < minimum) { printf "branch coverage below %d%%\n", minimum; failed = 1 }
  if (points == 0) { print "no cover point data"; failed = 1 }
  if (missed) { printf "%d cover points never hit\n", missed; failed = 1 }
  exit failed
}
