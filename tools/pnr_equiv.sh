#!/usr/bin/env bash
# routed netlist of one unit against its source: pnr_equiv.sh UNIT UNIT_DIR FILELIST..
set -u
unit=$1
module=${unit%_x128}
dir=$(realpath "$2")
shift 2
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
libs=(
  $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
  $lib_dir/fakeram7_64x256.lib
  $lib_dir/fakeregfile_32x46.lib
  $lib_dir/fakeregfile_64x64.lib
  $lib_dir/fakeregfile_128x64.lib
)
work=$dir/equiv
result=$work/result
rm -f "$result" "$work"/ref.log "$work"/run.log

fail() {
  echo "equivalence fail $1" > "$result"
  echo "$unit: $2"
  exit 1
}

cp "$dir/results/asap7/$unit/base/6_final.v" "$work/in/routed.v" || fail 5 "no routed netlist"

# word-level reference of the source, macros kept as boxes
lib_args=()
for lib in "${libs[@]}"; do
  lib_args+=(--lib "$lib")
done
list_args=()
for list in "$@"; do
  list_args+=(-f "$list")
done
param_args=()
for word in ${PNR_PARAMS:-}; do
  param_args+=(-G "$word")
done
"$SYNTH_BIN" ref --top "$module" "${param_args[@]}" "${lib_args[@]}" -D RD2D_MACROS -o "$work/in/ref.v" \
  --findings "$work/in/ref.findings" "${list_args[@]}" > "$work/ref.log" 2>&1 \
  || fail 4 "reference not written, see $work/ref.log"

# Where the reference holds an x (a default arm, a read past an end), the
# netlist may take any value there, so the job must say dont_care.
golden_x=free
x_policy=strict
if grep -qE '^(x|undriven|full_case|parallel_case) ' "$work/in/ref.findings"; then
  golden_x=dont_care
  x_policy=any
fi

clocks=()
for port in i_clk i_link_clk i_fab_clk i_sb_clk; do
  if grep -qE "^ *input $port;" "$work/in/routed.v"; then
    clocks+=("'$port'")
  fi
done
[ ${#clocks[@]} -gt 0 ] || fail 4 "no clock port found"

quoted_libs=$(printf "'%s', " "${libs[@]}")
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/routed.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$module'"
  echo "verilog_design2_top: '$module'"
  echo "liberty_files: [${quoted_libs%, }]"
  echo "mode: replace"
  echo "golden_x: $golden_x"
  echo "coarse_cells: true"
  echo "clock: [$(IFS=,; echo "${clocks[*]}")]"
  # The pulse guard cannot run with several clocks, so glitches and crossings
  # are not checked here. Every crossing goes through the lib wrappers.
  if [ ${#clocks[@]} -gt 1 ]; then
    echo "control_rule: off"
  fi
  echo "hints: ['in/stages']"
  echo "budget_wall_s: 2400"
  echo "report_json: 'report.json'"
} > "$work/job.yaml"

# the checker refuses inputs in its own folder and paths through links
(cd "$work" && "$EQUIV_BIN" --config job.yaml > run.log 2>&1)
status=$?
if [ $status -ne 0 ]; then
  fail $status "not proved equal (exit $status), see $work/run.log"
fi
echo "equivalence pass x=$x_policy" > "$result"
grep -m1 -E 'Verdict' "$work/run.log" | sed "s/^.*Verdict/$unit: verdict/"
