#!/bin/sh
# Equivalence of one routed netlist with its RTL, by gatesyn ref and eqcheck
#
#   tools/eq_run.sh WORK TOP NETLIST STAGES SYNTH_SUMMARY SOURCE_WORDS..
#
# The parameters are those that synthesis applied, read back from its
# summary. eqcheck wants its inputs one folder below the folder it runs in
# and no symbolic link on the way, so everything is copied under WORK.
# Libraries and defines come from the environment (SYN_LIBS, SYN_DEFINES).
set -eu

work=$1
top=$2
netlist=$3
stages=$4
summary=$5
shift 5

rm -rf "$work"
mkdir -p "$work/in"
work=$(cd "$work" && pwd -P)

params=$(sed -n 's/^parameters //p' "$summary")
lib_args=""
for lib in $SYN_LIBS; do
  lib_args="$lib_args --lib $lib"
done
define_args=""
for name in $SYN_DEFINES; do
  define_args="$define_args -D$name"
done
param_args=""
for assignment in $params; do
  param_args="$param_args -G$assignment"
done

# Reference: the RTL in word-level cells, macros as boxes
# shellcheck disable=SC2086
TMPDIR=/tmp gatesyn ref --top "$top" $lib_args $define_args $param_args \
  --ignore-assertions --findings "$work/in/ref.found" -o "$work/in/ref.v" "$@" \
  > "$work/ref.log" 2>&1 || { tail -n 20 "$work/ref.log"; exit 1; }

cp "$netlist" "$work/in/net.v"
cp -r "$stages" "$work/in/stages"

# Any x in the reference lets the netlist take any value there
golden_x=free
if grep -Eq '^(x|undriven|full_case|parallel_case)\b' "$work/in/ref.found"; then
  golden_x=dont_care
fi

libs=""
for lib in $SYN_LIBS; do
  libs="$libs${libs:+, }'$lib'"
done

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
clock: ['i_clk']
hints: ['in/stages']
budget_wall_s: ${EQ_BUDGET_S:-3600}
report_json: 'report.json'
EOF

cd "$work"
status=0
eqcheck --config job.yaml > eq.log 2>&1 || status=$?
tail -n 5 eq.log
case $status in
  0) echo "equivalent: $top" ;;
  1) echo "NOT equivalent: $top" ;;
  2) echo "no answer: $top" ;;
  *) echo "eqcheck could not judge $top (exit $status)" ;;
esac
exit $status
