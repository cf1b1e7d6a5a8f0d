#!/bin/sh
# one proof: prove.sh <unit>:<task> <build folder>; prints its TEST line into <build>/<name>.line
proof=$1
build=$2
unit=${proof%%:*}
task=${proof##*:}
name=formal_${unit}_${task}
dir=dv/formal
[ "$unit" = srch ] && dir=dv/unit/srch
log=$build/$name.txt
start=$(date +%s)
(cd "$dir" && timeout 1800 sby -f -d "$build/$name" "gal_$unit.sby" "$task") > "$log" 2>&1
rc=$?
seconds=$(( $(date +%s) - start ))
if [ $rc -eq 0 ] && grep -q "DONE (PASS" "$log"; then
  echo "TEST $name PASS ($seconds s)"
else
  verdict=$(grep -o "DONE ([A-Z]*" "$log" | tail -1 | cut -c7-)
  echo "TEST $name FAIL (${verdict:-no result}, exit $rc, $seconds s, see $log)"
fi > "$build/$name.line"
