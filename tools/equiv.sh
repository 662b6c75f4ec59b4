#!/bin/bash
# proves a netlist equal to its RTL with eqcheck; any end but a proof fails
# usage: equiv.sh TOP FILE_LIST NETLIST STAGES OUT_DIR [BOXES], boxes separated by commas;
# EQ_PARAMS gives the top's parameters as name=value words
set -euo pipefail
top=$1 file_list=$2 netlist=$3 stages=$4 out=$5 box=${6:-}
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
libs=$(ls $lib_dir/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_SS_nldm_*.lib* $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib \
  $lib_dir/fakeram7_2048x39.lib)
box_args=()
for name in ${box//,/ }; do
  box_args+=(--blackbox "$name")
done
param_args=()
for param in ${EQ_PARAMS:-}; do
  param_args+=(-G "$param")
done

# the checker takes its inputs one folder below the folder it runs in
rm -rf "$out"
mkdir -p "$out/in"
cp "$netlist" "$out/in/net.v"
cp -r "$stages" "$out/in/stages"
# sources of rtl/, and the headers of a list in syn/ that sets a layout's own size
sources=$(sed -n 's/^\(rtl\/.*\.v\|syn\/.*\.vh\)$/\1/p' "$file_list")
gatesyn ref --top "$top" $(printf -- '--lib %s ' $libs) "${box_args[@]}" "${param_args[@]}" --findings "$out/in/ref.findings" \
  -o "$out/in/ref.v" -I rtl --ignore-assertions $sources

# the stages name the boxes too, so each gets their declarations
if [ -n "$box" ]; then
  for stage in "$out"/in/stages/*.v; do
    cat "$out/in/ref.v.boxes" >>"$stage"
  done
fi

lib_list=$(printf "'%s', " $libs)
# a unit without a clock port, such as a table, is checked without a clock
clock="['clk']"
grep -Eq '^\s*input\s+clk\s*;' "$netlist" || clock='[]'

cat >"$out/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: free
coarse_cells: true
clock: $clock
hints: ['in/stages']
report_json: 'report.json'
log_file: 'eqcheck.log'
budget_wall_s: ${EQ_BUDGET_S:-3000}
budget_rss_gb: ${EQ_RSS_GB:-4}
threads: ${EQ_THREADS:-2}
JOB
cd "$out"
set +e
eqcheck --config job.yaml
rc=$?
set -e
case $rc in
  0) echo "equivalence of $top: proved" ;;
  1) echo "equivalence of $top: FAIL, not equivalent" ;;
  2) echo "equivalence of $top: FAIL, no answer" ;;
  *) echo "equivalence of $top: FAIL, eqcheck ended with $rc" ;;
esac
exit $rc
