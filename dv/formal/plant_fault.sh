#!/bin/bash
# usage: plant_fault.sh WORK UNIT TASK FILE OLD NEW
# OLD is one whole line of FILE in the copy under WORK, and NEW replaces it. Only a
# failed property counts as a catch, so an error, a time-out or a pass fails the script.
set -u
work=$1 unit=$2 task=$3 file=$4 old=$5 new=$6
root=$(cd "$(dirname "$0")/../.." && pwd)

rm -rf "$work"
mkdir -p "$work/dv"
cp -r "$root/rtl" "$work/rtl"
cp -r "$root/dv/formal" "$work/dv/formal"

pattern=$(printf '%s' "$old" | sed 's/[][\.*^$/]/\\&/g')
count=$(grep -c -- "^[[:space:]]*$pattern[[:space:]]*\$" "$work/$file")
if [ "$count" != 1 ]; then
  echo "FAIL plant $unit.$task: $file holds the old text $count times"
  exit 1
fi
escaped=$(printf '%s' "$new" | sed 's/[&/\]/\\&/g')
sed -i "s/^\([[:space:]]*\)$pattern[[:space:]]*\$/\1$escaped/" "$work/$file"
if cmp -s "$root/$file" "$work/$file"; then
  echo "FAIL plant $unit.$task: $file unchanged"
  exit 1
fi
diff "$root/$file" "$work/$file"

cd "$work/dv/formal/$unit"
timeout "${PROVE_TIMEOUT:-900}" sby -f -d "$work/run" "$unit.sby" "$task" > /dev/null
status=$?
if [ $status = 2 ] && grep -q "DONE (FAIL" "$work/run/logfile.txt"; then
  echo "PASS plant $unit.$task: the proof fails on the planted fault"
  grep "failed assertion\|Assert failed" "$work/run/logfile.txt" | head -3
  exit 0
fi
echo "FAIL plant $unit.$task: sby returned $status, the fault is not detected"
tail -5 "$work/run/logfile.txt"
exit 1
