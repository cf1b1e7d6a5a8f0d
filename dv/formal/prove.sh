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

# the timeout of a task's sby file is applied as a bound on processor time of each of its
# processes, not on wall-clock time, so that a proof decides the same on a loaded machine.
# the wall-clock limit only stops a run that hangs
cfg=$(cd "$dir" && sby --dumpcfg "gal_$unit.sby" "$task")
bound=$(printf '%s\n' "$cfg" | sed -n 's/^timeout *\([0-9][0-9]*\) *$/\1/p' | tail -1)
bound=${bound:-1800}
(cd "$dir" && printf '%s\n' "$cfg" | grep -v '^timeout ' | \
  (ulimit -t "$bound" && timeout 7200 sby -f -d "$build/$name")) > "$log" 2>&1
rc=$?
seconds=$(( $(date +%s) - start ))
cpu=$(sed -n 's/.*Elapsed process time.*(\([0-9]*\)).*/\1/p' "$log" | tail -1)

if [ $rc -eq 0 ] && grep -q "DONE (PASS" "$log"; then
  echo "TEST $name PASS ($seconds s, ${cpu:-?} s processor)"
else
  verdict=$(grep -o "DONE ([A-Z]*" "$log" | tail -1 | cut -c7-)
  echo "TEST $name FAIL (${verdict:-no result}, exit $rc, $seconds s, ${cpu:-?} s processor of" \
    "$bound s for each process, see $log)"
fi > "$build/$name.line"
