#!/bin/sh
# Counts the PASS and FAIL lines of a test run. Tests named in the
# known-failures list still count as failed, but only an unlisted failure
# makes the exit status nonzero. A list entry is the test name, or the name
# with @SIZE for a failure seen only at that build size, then its reason.
logs="$1"
known="$2"
size="$3"
passed=$(cat "$logs"/*.log | grep -c '^PASS ')
failed=$(cat "$logs"/*.log | grep -c '^FAIL ')
unexpected=0
listed() {
  [ -f "$known" ] || return 1
  grep -v '^#' "$known" | awk '{print $1}' | grep -qx -e "$1" -e "$1@$size"
}
for name in $(cat "$logs"/*.log | grep '^FAIL ' | awk '{print $2}' | sort -u); do
  if listed "$name"; then
    echo "known failure: $name"
  else
    echo "unexpected failure: $name"
    unexpected=$((unexpected + 1))
  fi
done
# a run that stopped before its verdict (an assertion, a crash) fails, and
# counts as known when its test is listed
for log in "$logs"/*.log; do
  if ! grep -q -E '^(PASS|FAIL) ' "$log"; then
    run=$(basename "$log" .log)
    failed=$((failed + 1))
    if listed "${run%.*}"; then
      echo "known failure, no result: $run"
    else
      echo "no result: $run"
      unexpected=$((unexpected + 1))
    fi
  fi
done
echo "$passed passed, $failed failed"
[ "$unexpected" -eq 0 ]
