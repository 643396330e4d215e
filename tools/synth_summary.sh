#!/bin/sh
# ============================================================================
# synth_summary.sh
# Table of gatesyn cells and slack per unit
# ============================================================================
#
# Slack is that of report_results, with ideal clocks and fan-out wires before
# any repair. Estimate is that of the FLOW-040 note, by the layout estimate.
# The reset fan-out is the worst slack of reset_fanout.tcl at the reset pins
# of the units in the full-size netlist.

units=$1
synth_dir=$2
out=$3

awk -v dir="$synth_dir" '
  function fit(cells, share) { return cells <= share ? "yes" : "no" }

  # Cells, macros, slack and estimate of one log, and the count of every
  # module that the run kept in place, macros excluded
  function read_log(file, collect,    line, f, section) {
    cells = "-"; slack = "-"; estimate = "-"; macros = 0; seen = 0; section = ""
    reset_slack = "-"; reset_place = "-"
    while ((getline line < file) > 0) {
      split(line, f, " ")
      if (line ~ /^==== cells /) section = "flat"
      else if (line ~ /^==== modules /) section = "modules"
      else if (line ~ /^=== design hierarchy ===/) section = ""
      else if (line ~ /^=== .* ===$/) module = f[2]
      if (!collect) section = (section == "modules") ? "" : section
      if (line ~ /^cells [0-9]+$/) { cells = f[2]; seen = 1 }
      if (line ~ /^worst slack /) slack = f[3]
      if (section == "flat" && line ~ /fakeram_256x64/ && f[1] ~ /^[0-9]+$/) macros = f[1]
      if (section == "modules" && f[3] == "cells" && f[1] ~ /^[0-9]+$/) kept[module] = f[1]
      if (section == "modules" && line ~ /fakeram_256x64/ && f[1] ~ /^[0-9]+$/) kept[module] -= f[1]
      if (line ~ /^reset fan-out slack /) { reset_slack = f[4]; reset_place = f[7] }
      if (line ~ /FLOW-040/ && match(line, /[0-9.]+ ps to spare/))
        estimate = substr(line, RSTART, RLENGTH - 12)
      else if (line ~ /FLOW-040/ && match(line, /(missed|short) by [0-9.]+ ps/)) {
        estimate = substr(line, RSTART, RLENGTH - 3); sub(/^[a-z]+ by /, "-", estimate)
      }
    }
    close(file)
    if (seen) cells -= macros
  }

  /^#/ || NF < 3 { next }
  {
    unit[++n] = $1; group[n] = $2; share[n] = $3
    if ($2 == "top") { top = $1; top_share = $3; limit = (NF >= 4) ? $4 : "" }
  }

  END {
    if (top == "") {
      print "error: syn/units.txt has no row of group top" > "/dev/stderr"
      exit 1
    }
    if (limit == "") {
      print "error: the top row of syn/units.txt has no limit" > "/dev/stderr"
      exit 1
    }

    # The full-size run keeps the units in place, so it is read first
    read_log(dir "/" top "/synth.log", 1)
    full_seen = seen; full_cells = cells
    full_reset_slack = reset_slack; full_reset_place = reset_place

    printf("%-12s %10s %10s %8s %10s %10s %10s\n", "Unit", "Cells", "In place", "Macros", "Slack", "Estimate", "Share")
    for (i = 1; i <= n; i++) {
      u = unit[i]; g = group[i]
      read_log(dir "/" u "/synth.log", 0)
      in_place = (u in kept) ? kept[u] : "-"
      printf("%-12s %10s %10s %8s %10s %10s %10s\n", u, cells, in_place, macros, slack, estimate, share[i])
      if (!seen) failed = 1
      if (g == "top") continue
      if (seen) { used[g] += cells; units_sum += cells }
      else { missing[g] = 1; missing_count++ }
      if (u in kept) kept_sum += kept[u]
      else kept_missing = 1
      budget[g] = share[i]
      if (!(g in order)) { order[g] = ++groups; name[groups] = g; shares_sum += share[i] }
    }

    print ""
    printf("%-20s %10s %10s %6s\n", "Group", "Cells", "Share", "Fit")
    for (i = 1; i <= groups; i++) {
      g = name[i]
      if (g in missing) printf("%-20s %10s %10d %6s\n", g, "-", budget[g], "-")
      else printf("%-20s %10d %10d %6s\n", g, used[g], budget[g], fit(used[g], budget[g]))
    }

    # The limit applies to the whole instance, so the full-size run stands
    # beside the sum of the units. The difference is the top level with its
    # wrappers, made up of the growth of the units in place and the cells of
    # zf_top itself.
    print ""
    printf("%-20s %10s %10s %6s\n", "Design", "Cells", "Share", "Fit")
    complete = (missing_count == 0)
    if (complete) printf("%-20s %10d %10d %6s\n", "Sum of units", units_sum, shares_sum, fit(units_sum, shares_sum))
    else printf("%-20s %10s %10d %6s\n", "Sum of units", "-", shares_sum, "-")
    if (full_seen && complete && !kept_missing && (top in kept)) {
      printf("%-20s %10d\n", "Units in place", kept_sum - units_sum)
      printf("%-20s %10d\n", "zf_top itself", kept[top])
    }
    if (full_seen && complete)
      printf("%-20s %10d %10d %6s\n", "Top and wrappers", full_cells - units_sum, top_share,
             fit(full_cells - units_sum, top_share))
    else printf("%-20s %10s %10d %6s\n", "Top and wrappers", "-", top_share, "-")
    if (full_seen) printf("%-20s %10d %10d %6s\n", "Full size", full_cells, limit, fit(full_cells, limit))
    else printf("%-20s %10s %10d %6s\n", "Full size", "-", limit, "-")

    # The reset tree of the full-size netlist against the reset pin budget of
    # the units; a log without it fails
    print ""
    if (full_reset_slack == "-") {
      printf("%-20s %10s\n", "Reset fan-out", "-")
      print "error: the full-size log gives no reset fan-out slack" > "/dev/stderr"
      failed = 1
    } else printf("%-20s %10s ps at %s\n", "Reset fan-out", full_reset_slack, full_reset_place)
    exit failed
  }
' "$units" > "$out"
status=$?
cat "$out"
exit $status
