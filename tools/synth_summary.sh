#!/bin/sh
# ============================================================================
# synth_summary.sh
# Table of gatesyn cells and slack per unit
# ============================================================================
#
# Slack is that of report_results, with ideal clocks and fan-out wires before
# any repair. Estimate is that of the FLOW-040 note, by the layout estimate.

units=$1
synth_dir=$2
out=$3

awk -v dir="$synth_dir" '
  function fit(cells, share) { return cells <= share ? "yes" : "no" }

  /^#/ || NF < 3 { next }
  {
    unit = $1; group = $2; share = $3
    log_file = dir "/" unit "/synth.log"
    cells = "-"; slack = "-"; estimate = "-"; macros = 0; seen = 0
    while ((getline line < log_file) > 0) {
      split(line, f, " ")
      if (line ~ /^cells [0-9]+$/) { cells = f[2]; seen = 1 }
      if (line ~ /^worst slack /) slack = f[3]
      if (line ~ /fakeram_256x64/ && f[1] ~ /^[0-9]+$/) macros = f[1]
      if (line ~ /FLOW-040/ && match(line, /[0-9.]+ ps to spare/))
        estimate = substr(line, RSTART, RLENGTH - 12)
      else if (line ~ /FLOW-040/ && match(line, /(missed|short) by [0-9.]+ ps/)) {
        estimate = substr(line, RSTART, RLENGTH - 3); sub(/^[a-z]+ by /, "-", estimate)
      }
    }
    close(log_file)
    if (seen) cells -= macros
    else failed = 1
    row[++n] = sprintf("%-12s %10s %8s %10s %10s %10s", unit, cells, macros, slack, estimate, share)

    # The full-size design is set apart from the groups of the units
    if (group == "top") {
      full_seen = seen; full_cells = cells; top_share = share; limit = (NF >= 4) ? $4 : ""
      next
    }
    if (seen) { used[group] += cells; units_sum += cells }
    else { missing[group] = 1; missing_count++ }
    budget[group] = share
    if (!(group in order)) { order[group] = ++groups; name[groups] = group; shares_sum += share }
  }
  END {
    printf("%-12s %10s %8s %10s %10s %10s\n", "Unit", "Cells", "Macros", "Slack", "Estimate", "Share")
    for (i = 1; i <= n; i++) print row[i]

    print ""
    printf("%-20s %10s %10s %6s\n", "Group", "Cells", "Share", "Fit")
    for (i = 1; i <= groups; i++) {
      g = name[i]
      if (g in missing) printf("%-20s %10s %10d %6s\n", g, "-", budget[g], "-")
      else printf("%-20s %10d %10d %6s\n", g, used[g], budget[g], fit(used[g], budget[g]))
    }

    # The limit applies to the whole instance, so the full-size run stands
    # beside the sum of the units, and the difference is the top level with
    # its wrappers.
    print ""
    printf("%-20s %10s %10s %6s\n", "Design", "Cells", "Share", "Fit")
    units_complete = (missing_count == 0)
    if (units_complete) printf("%-20s %10d %10d %6s\n", "Sum of units", units_sum, shares_sum, fit(units_sum, shares_sum))
    else printf("%-20s %10s %10d %6s\n", "Sum of units", "-", shares_sum, "-")
    if (top_share == "") {
      print "error: syn/units.txt has no row of group top" > "/dev/stderr"
      exit 1
    }
    if (full_seen && units_complete)
      printf("%-20s %10d %10d %6s\n", "Top and wrappers", full_cells - units_sum, top_share,
             fit(full_cells - units_sum, top_share))
    else printf("%-20s %10s %10d %6s\n", "Top and wrappers", "-", top_share, "-")
    if (limit == "") {
      print "error: the top row of syn/units.txt has no limit" > "/dev/stderr"
      exit 1
    }
    if (full_seen) printf("%-20s %10d %10d %6s\n", "Full size", full_cells, limit, fit(full_cells, limit))
    else printf("%-20s %10s %10d %6s\n", "Full size", "-", limit, "-")
    exit failed
  }
' "$units" > "$out"
status=$?
cat "$out"
exit $status
