#!/bin/sh
# Usage: gr_eqcheck.sh TOP WORK NETLIST STAGES LIBRARIES -- READ_WORDS..
# Proves a routed netlist equal to the RTL. The reference and the job file are
# written below WORK, and only exit 0 of eqcheck passes.
set -eu
top=$1
work=$2
netlist=$3
stages=$4
libraries=$5
shift 5
[ "$1" = "--" ] && shift

# INPUTS
# eqcheck refuses inputs in its working folder and paths through links, so
# the inputs are copied one folder below a real folder.
rm -rf "$work"
mkdir -p "$work/in"
work=$(cd "$work" && pwd -P)
cp "$netlist" "$work/in/net.v"
cp -r "$stages" "$work/in/st"
libs=$(grep -v '^#' "$libraries" | envsubst | tr '\n' ' ')
lib_words=""
lib_list=""
for lib in $libs; do
  lib_words="$lib_words --lib $lib"
  lib_list="$lib_list${lib_list:+, }'$lib'"
done

# REFERENCE
gatesyn ref --top "$top" $lib_words -o "$work/in/ref.v" --findings "$work/in/ref.found" "$@" \
  > "$work/ref.log" 2>&1 || { tail -20 "$work/ref.log"; exit 1; }

# An x of the reference (reads past an array's end, undriven bits) may take
# any value in the netlist, as synthesis is free to choose there.
golden_x=free
if grep -Eq '^(x|undriven|full_case|parallel_case)\b' "$work/in/ref.found"; then
  golden_x=dont_care
fi

# JOB
cat > "$work/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$lib_list]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk']
hints: ['in/st']
budget_wall_s: 1800
report_json: report.json
JOB

cd "$work"
status=0
eqcheck --config job.yaml > eqcheck.log 2>&1 || status=$?
tail -5 eqcheck.log
echo "eqcheck $top: exit $status, golden_x $golden_x"
exit $status
