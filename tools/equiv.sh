#!/bin/sh
# Equivalence of a routed netlist against its RTL
#
# usage: equiv.sh TOP CLOCK SYNTH_DIR NETLIST WORK_DIR BUDGET_S LIBERTY...
# SYNTH_DIR holds the reference (ref.v, ref.v.boxes, ref.findings) and the
# stages that synthesis wrote for TOP. Exit 0 only for a proof of equivalence.

set -eu

top=$1
clock=$2
synth_dir=$3
netlist=$4
work=$5
budget=$6
shift 6

for file in "$synth_dir/ref.v" "$synth_dir/ref.v.boxes" "$synth_dir/ref.findings" \
  "$synth_dir/stages/hints.lec" "$netlist"; do
  test -f "$file" || { echo "equiv: $top: missing $file"; exit 1; }
done
for lib in "$@"; do
  test -f "$lib" || { echo "equiv: $top: missing $lib"; exit 1; }
done

# Copy the inputs one folder below the real working folder, because eqcheck
# refuses inputs in its own folder and paths through a symbolic link
rm -rf "$work"
mkdir -p "$work/in"
work=$(cd "$work" && pwd -P)
cp "$synth_dir/ref.v" "$synth_dir/ref.v.boxes" "$synth_dir/ref.findings" "$work/in/"
cp -r "$synth_dir/stages" "$work/in/stages"
cp "$netlist" "$work/in/net.v"

# Let an x of the RTL take any value only where the reference holds one
golden_x=free
if grep -q '^x ' "$work/in/ref.findings"; then
  golden_x=dont_care
  echo "equiv: $top: the RTL holds x, so the job takes golden_x: dont_care"
  grep '^x ' "$work/in/ref.findings" | sed "s/^/equiv: $top: finding: /"
fi

libs=""
for lib in "$@"; do
  libs="$libs${libs:+, }'$lib'"
done

# Write the job
cat > "$work/job.yaml" <<EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$libs]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['$clock']
hints: ['in/stages']
budget_wall_s: $budget
report_json: report.json
log_file: eqcheck.log
EOF

# Run it; 1 is a difference, 2 no answer, 3 to 5 a refused input or a failed run
echo "equiv: $top: proving the routed netlist against the RTL in $work"
status=0
(cd "$work" && ${EQUIV:-eqcheck} --config job.yaml) > "$work/run.log" 2>&1 || status=$?
tail -n 15 "$work/run.log" | sed "s/^/equiv: $top: /"
case $status in
  0) echo "equiv: $top: equivalent" ;;
  1) echo "equiv: $top: not equivalent" ;;
  2) echo "equiv: $top: no answer within $budget s" ;;
  *) echo "equiv: $top: the check did not run (exit $status)" ;;
esac
exit $status
