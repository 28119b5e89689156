#!/bin/sh
# =============================================================================
# equiv.sh : eqcheck of a routed netlist against its RTL
# =============================================================================
# Exits 0 only if eqcheck proves the two equal.

set -eu

files=$1
top=$2
defines=$3
params=$4
netlist=$5
stages=$6
work=$7
libs=$8

# eqcheck refuses links and inputs in its own folder, so the inputs are
# copied one folder below the real work folder.
rm -rf "$work"
mkdir -p "$work/in"
work=$(cd "$work" && pwd -P)
cp "$netlist" "$work/in/net.v"
cp -R "$stages" "$work/in/st"

# -----------------------------------------------------------------------------
# Reference
# -----------------------------------------------------------------------------
set --
for lib in $libs; do
  set -- "$@" --lib "$lib"
done
for define in $defines; do
  set -- "$@" -D "$define"
done
for param in $params; do
  set -- "$@" -G "$param"
done
gatesyn ref --top "$top" -f "$files" "$@" -o "$work/in/ref.v" \
  --findings "$work/in/ref.found"

# -----------------------------------------------------------------------------
# Job
# -----------------------------------------------------------------------------
# The findings decide whether an x of the RTL may take any value.
golden_x=free
if grep -Eq '^(x|undriven|full_case|parallel_case)\b' "$work/in/ref.found"; then
  golden_x=dont_care
fi

lib_list=
for lib in $libs; do
  lib_list="$lib_list${lib_list:+, }'$lib'"
done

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
report_json: 'report.json'
log_file: 'eqcheck.log'
budget_wall_s: 1800
JOB

cd "$work"
eqcheck --config job.yaml
