#!/usr/bin/env bash
# faulty copy of one unit against the design: mutant_equiv.sh GOLD_ROOT WORK TOP [NAME=VALUE..]
# GOLD_ROOT and WORK each hold rtl/; the result goes to WORK/equiv
set -u
gold=$(realpath "$1")
work=$(realpath "$2")
top=$3
shift 3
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
dir=$work/equiv
rm -rf "$dir"
mkdir -p "$dir/in" "$dir/synth"
tools=$(dirname "$(realpath "$0")")

fail() {
  echo "$top: $1"
  exit "${2:-5}"
}

# reference of the design as written
param_args=()
for word in "$@"; do
  param_args+=(-G "$word")
done
lib_args=()
for lib in "${libs[@]}"; do
  lib_args+=(--lib "$lib")
done
(cd "$gold" && "$SYNTH_BIN" ref --top "$top" "${param_args[@]}" "${lib_args[@]}" -D RD2D_MACROS \
  -o "$dir/in/ref.v" --findings "$dir/in/ref.findings" -f rtl/rd2d.f) > "$dir/ref.log" 2>&1 \
  || fail "reference not written, see $dir/ref.log" 4

# netlist of the faulty copy, with the inner stages as hints
(cd "$work" && SYNTH_PARAMS="$*" SYNTH_STAGES="$dir/in/stages" \
  "$SYNTH_BIN" "$tools/synth.tcl" "$top" "$gold/syn/unit.sdc" "$dir/synth" rtl/rd2d.f) \
  > "$dir/synth.log" 2>&1 || fail "faulty copy not synthesized, see $dir/synth.log" 4
cp "$dir/synth/$top.v" "$dir/in/net.v"

golden_x=free
if grep -qE '^(x|undriven|full_case|parallel_case) ' "$dir/in/ref.findings"; then
  golden_x=dont_care
fi

clocks=()
for port in i_clk i_link_clk i_fab_clk i_sb_clk; do
  if grep -qE "^ *input $port;" "$dir/in/net.v"; then
    clocks+=("'$port'")
  fi
done
[ ${#clocks[@]} -gt 0 ] || fail "no clock port found" 4

# Registers are compared from reset rather than one to one, because the fault
# may change when a register loads while the ports stay the same.
quoted_libs=$(printf "'%s', " "${libs[@]}")
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  echo "liberty_files: [${quoted_libs%, }]"
  echo "mode: reset"
  echo "reset: {i_rst_n: 0}"
  echo "reset_cycles: 2"
  echo "golden_x: $golden_x"
  echo "coarse_cells: true"
  echo "clock: [$(IFS=,; echo "${clocks[*]}")]"
  if [ ${#clocks[@]} -gt 1 ]; then
    echo "control_rule: off"
  fi
  echo "hints: ['in/stages']"
  echo "budget_wall_s: ${MUTANT_EQUIV_WALL:-1500}"
  echo "report_json: 'report.json'"
} > "$dir/job.yaml"

# the checker refuses inputs in its own folder and paths through links
(cd "$dir" && "$EQUIV_BIN" --config job.yaml > run.log 2>&1)
status=$?
grep -m1 -E 'Verdict' "$dir/run.log" | sed "s/^.*Verdict/$top: verdict/"
[ $status -eq 0 ] || fail "not proved equal (exit $status), see $dir/run.log" $status
echo "$top: proved equal"
