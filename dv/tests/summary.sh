#!/bin/sh
# ============================================================================
# summary.sh
# Tally of test results against the known failures
# ============================================================================
#
# summary.sh RESULT_DIR KNOWN_FAILURES RESULT...
#
# A listed test that fails counts as XFAIL only when its log holds the
# failure of the check that its entry names and no other failure. Failure
# lines are the error and fatal lines of both simulators and the FAIL lines
# of a proof. The count of mismatches at the testbench's stop, the stop of
# Verilator at its first error and a fatal line of the event-driven
# simulator, which stops there, close that failure. A simulator log without
# such a closing line was cut short by a crash or a time-out, so it fails.

result_dir=$1
known=$2
shift 2

# Check and reason of the first entry whose glob matches the test, as two
# lines
entry() {
  awk -v name="$1" '
    /^#/ || NF < 2 { next }
    {
      pattern = $1
      gsub(/\./, "\\.", pattern); gsub(/\*/, ".*", pattern)
      if (name !~ "^" pattern "$") next
      line = $0
      sub(/^[^ ]+ +/, "", line)
      if (substr(line, 1, 1) != "\"") { print ""; print line; exit }
      line = substr(line, 2)
      end = index(line, "\"")
      print substr(line, 1, end - 1)
      line = substr(line, end + 1)
      sub(/^ +/, "", line)
      print line
      exit
    }' "$known"
}

# Prints "match" when the log holds the check's failure and no other
# failure, else what it found instead
classify() {
  CHECK=$2 awk '
    BEGIN { check = ENVIRON["CHECK"]; seen = 0; other = ""; simulator = 0; closed = 0 }
    {
      simulator_line = $0 ~ /^(ERROR|FATAL):/ || $0 ~ /%(Error|Fatal)/
      if (!simulator_line && $0 !~ /^FAIL /) next
      if (simulator_line) simulator = 1
      if ($0 ~ /^FATAL:/) closed = 1
      if ($0 ~ check) { seen = 1; next }
      if ($0 ~ /[0-9]+ mismatches$/ || $0 ~ /too many mismatches$/ || $0 ~ /Verilog \$stop/) {
        closed = 1
        next
      }
      if (other == "") other = $0
    }
    END {
      if (check == "") print "no check named in the known failures"
      else if (other != "") print "other failure: " other
      else if (!seen) print "the check did not fail"
      else if (simulator && !closed) print "the run ended without its closing line"
      else print "match"
    }' "$1"
}

passed=0
failed=0
expected=0
for result in "$@"; do
  name=$(basename "$result" .res)
  log="${result%.res}.log"
  status=FAIL
  [ -f "$result" ] && status=$(cat "$result")
  listed=$(entry "$name")
  check=$(printf '%s\n' "$listed" | sed -n 1p)
  reason=$(printf '%s\n' "$listed" | sed -n 2p)
  if [ "$status" = PASS ]; then
    passed=$((passed + 1))
    if [ -n "$listed" ]; then
      echo "XPASS $name (listed as a known failure: $reason)"
    else
      echo "PASS  $name"
    fi
  elif [ -n "$listed" ]; then
    found="no log"
    [ -f "$log" ] && found=$(classify "$log" "$check")
    if [ "$found" = match ]; then
      expected=$((expected + 1))
      echo "XFAIL $name ($reason)"
    else
      failed=$((failed + 1))
      echo "FAIL  $name (listed for another failure, $found; log: $result_dir/$name.log)"
    fi
  else
    failed=$((failed + 1))
    echo "FAIL  $name (log: $result_dir/$name.log)"
  fi
done

echo "known failures: $expected"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
