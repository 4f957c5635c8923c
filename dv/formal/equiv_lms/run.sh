#!/bin/bash
set -uo pipefail

# $1 unit, $2 kept netlist, $3 work folder; the rest are
# parameters of the unit as NAME=VALUE. The environment gives FILE_LIST,
# LIBS (the Liberty files of synthesis), ENGINES, GROUP_SECONDS, JOBS, CHUNK and
# LIMIT.
unit=$1
netlist=$2
work=$3
shift 3
here=$(cd "$(dirname "$0")" && pwd)
python=${PYTHON:-python3}
mkdir -p "$work"
work=$(cd "$work" && pwd)

options=""
for assignment in "$@"; do
  options="$options -G $assignment"
done

# UNIT MODULE
# A unit whose places came out as several modules would leave some unproved,
# so it stops the run. The LMS products kept as modules of their own come
# with it, and are flattened into it.
awk -v unit="$unit" -v file="$work/module.v" '
  /^module / {
    name = $2; sub(/\(.*/, "", name); sub(/^\\/, "", name)
    keep = (name == unit) || (name ~ /^bqk_lms_(product|square|complex_product|weighted_sum|guard_moment)/)
  }
  keep { print > file }
  /^endmodule/ { keep = 0 }
' "$netlist"
[ -s "$work/module.v" ] || { echo "error: $netlist has no module $unit"; exit 1; }
if grep -qE "^module \\?$unit\\$" "$netlist"; then
  echo "error: $unit came out as several modules of $netlist"
  exit 1
fi

# REFERENCE
# Registers stay single bits with their own names, and every enable and
# reset is a multiplexer ahead of a plain flip-flop, as in the netlist.
cat > "$work/reference.ys" <<SCRIPT
read_slang -f $FILE_LIST --top $unit $options -D SYNTHESIS
hierarchy -top $unit
proc
flatten
opt -nosdff -nodffe
memory
opt -nosdff -nodffe
dffunmap
techmap
opt -nosdff -nodffe
dffunmap
setundef -undriven -zero
setundef -zero
check -assert
write_blif $work/reference.blif
SCRIPT
yosys -q -l "$work/reference.log" "$work/reference.ys" > /dev/null || {
  tail -n 5 "$work/reference.log"; echo "error: no reference of $unit"; exit 1; }

# NETLIST
# Only the combinational libraries are read, so that a cell without a
# function stops the run. The flip-flops are cut by cut.py.
flops=""
combinational=""
for lib in $LIBS; do
  case "$lib" in
    *_SEQ_*) flops="$flops $lib" ;;
    *fakeregfile*) ;;
    *) combinational="$combinational$(printf '\nread_liberty %s' "$lib")" ;;
  esac
done
"$python" "$here/cut.py" --netlist "$work/module.v" --netlist-out "$work/netlist_cut.v" \
  --reference "$work/reference.blif" --reference-out "$work/reference_cut.blif" \
  --libs $flops --registers "$work/registers.json" || exit 1
cat > "$work/netlist.ys" <<SCRIPT
$combinational
read_verilog $work/netlist_cut.v
hierarchy -check -top $unit
flatten
techmap
opt_clean
check -assert
write_blif $work/netlist.blif
SCRIPT
yosys -q -l "$work/netlist.log" "$work/netlist.ys" > /dev/null || {
  tail -n 5 "$work/netlist.log"; echo "error: the netlist of $unit could not be read"; exit 1; }

# REGISTERS ON ONE SIDE
(cd "$work" && yosys-abc -q "read reference_cut.blif; strash; write_aiger -s reference_cut.aig") || exit 1
"$python" "$here/resolve.py" --reference-aig "$work/reference_cut.aig" --registers "$work/registers.json" \
  --out "$work/ties.json" || exit 1
"$python" "$here/tie.py" --reference "$work/reference_cut.blif" --netlist "$work/netlist.blif" \
  --ties "$work/ties.json" --reference-out "$work/reference_tied.blif" --netlist-out "$work/netlist_tied.blif" || exit 1
(cd "$work" && yosys-abc -q "read reference_tied.blif; strash; write_aiger -s reference.aig; \
  read netlist_tied.blif; strash; write_aiger -s netlist.aig") || exit 1

# PROOF
mkdir -p "$work/cones"
"$python" "$here/prove.py" --reference "$work/reference.aig" --netlist "$work/netlist.aig" \
  --work "$work/cones" --engines "$ENGINES" --seconds "$GROUP_SECONDS" --jobs "$JOBS" --chunk "$CHUNK" --limit "$LIMIT" \
  --report "$work/report.json"
status=$?
rm -rf "$work/cones"
exit $status
