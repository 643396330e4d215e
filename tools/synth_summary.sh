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
    row[++n] = sprintf("%-12s %10s %8s %10s %10s %12s", unit, cells, macros, slack, estimate, share)
    if (seen) used[group] += cells
    else missing[group] = 1
    limit[group] = share
    if (!(group in order)) { order[group] = ++groups; name[groups] = group }
  }
  END {
    printf("%-12s %10s %8s %10s %10s %12s\n", "Unit", "Cells", "Macros", "Slack", "Estimate", "Share")
    for (i = 1; i <= n; i++) print row[i]
    print ""
    printf("%-12s %10s %12s %6s\n", "Group", "Cells", "Share", "Fit")
    for (i = 1; i <= groups; i++) {
      g = name[i]
      if (g in missing) printf("%-12s %10s %12d %6s\n", g, "-", limit[g], "-")
      else printf("%-12s %10d %12d %6s\n", g, used[g], limit[g], used[g] <= limit[g] ? "yes" : "no")
      if (g != "top" && !(g in missing)) units_sum += used[g]
    }
    # The instance limit applies to the whole design, so the sum of the units
    # stands beside the full-size run.
    printf("\n%-12s %10d\n", "Sum of units", units_sum)
    exit failed
  }
' "$units" > "$out"
status=$?
cat "$out"
exit $status
