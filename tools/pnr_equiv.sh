#!/usr/bin/env bash
# routed netlist of one unit against its source: pnr_equiv.sh UNIT UNIT_DIR FILELIST..
set -u
unit=$1
module=${unit%_x128}
module=${module%_reduced}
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

# Synthesis removes a macro whose read data reach nothing (the W receive
# buffer's column that holds only the last bit, in the single-stack protocol
# unit). Each macro of the reference that the routed netlist lacks is taken out
# of the reference and of the synthesis stages that guide the check, and its
# read data become an input of every design, which the routed netlist leaves
# unread. The check then holds for every value of that data, so it proves that
# nothing reads it rather than assuming so.
rm -rf "$work/in/hints"
python3 - "$module" "$work/in/ref.v" "$work/in/routed.v" "$work/in/stages" "$work/in/hints" "${libs[@]}" \
  > "$work/freed.txt" <<'PYTHON' || fail 4 "unread macros not freed, see $work/freed.txt"
import re
import shutil
import sys
from pathlib import Path

module, ref_path, routed_path, stage_dir, hint_dir, *lib_paths = sys.argv[1:]

# output buses of each macro and their widths
outputs = {}
for path in lib_paths:
    if path.endswith(".gz"):
        continue
    text = open(path).read()
    cell = re.search(r"\bcell\s*\(\s*(\w+)\s*\)", text)
    if not cell:
        continue
    widths = dict(re.findall(r"type\s*\(\s*(\w+)\s*\)\s*\{[^}]*?bit_width\s*:\s*(\d+)", text))
    pins = {}
    for match in re.finditer(r"\b(bus|pin)\s*\(\s*(\w+)\s*\)\s*\{", text):
        head = text[match.end():match.end() + 400]
        direction = re.search(r"direction\s*:\s*(\w+)", head)
        if not direction or direction[1] != "output":
            continue
        bus_type = re.search(r"bus_type\s*:\s*(\w+)", head)
        pins[match[2]] = int(widths[bus_type[1]]) if match[1] == "bus" else 1
    outputs[cell[1]] = pins

instance = re.compile(r"^\s*(" + "|".join(map(re.escape, outputs)) + r")\s+(\\\S+|[\w$]+)\s*\(")


def instances(lines):
    return {match[2]: number for number, line in enumerate(lines) if (match := instance.match(line))}


def connections(text):
    # pin name to connection, over the text between the instance's parentheses
    pins = {}
    for match in re.finditer(r"\.(\w+)\s*\(", text):
        depth, position = 1, match.end()
        while depth:
            depth += {"(": 1, ")": -1}.get(text[position], 0)
            position += 1
        pins[match[1]] = text[match.end():position - 1].strip()
    return pins


def free(lines, names):
    found = instances(lines)
    for name, start in sorted(((name, found[name]) for name in names if name in found),
                              key=lambda item: item[1], reverse=True):
        cell = instance.match(lines[start])[1]
        end = start
        while not lines[end].rstrip().endswith(");"):
            end += 1
        text = " ".join(lines[start:end + 1])
        pins = connections(text[instance.match(text).end():])
        lines[start:end + 1] = [f"  assign {pins[pin]} = {ports[(name, pin)][0]};"
                                for pin in outputs[cell] if pins.get(pin)]


def add_ports(lines):
    header = re.compile(r"^module\s+" + re.escape(module) + r"\s*\(")
    for number, line in enumerate(lines):
        if header.match(line):
            names = ", ".join(port for port, _ in ports.values())
            lines[number] = line.replace("(", f"({names}, ", 1)
            end = number
            while not lines[end].rstrip().endswith(");"):
                end += 1
            lines[end + 1:end + 1] = [f"  input [{width - 1}:0] {port};" for port, width in ports.values()]
            return
    sys.exit(f"no module {module}")


def read(path):
    return open(path).read().split("\n")


def write(path, lines):
    open(path, "w").write("\n".join(lines))


ref_lines = read(ref_path)
routed_lines = read(routed_path)
golden = set(instances(ref_lines))
kept = set(instances(routed_lines))
if kept - golden:
    sys.exit(f"macros of the routed netlist that the reference lacks: {' '.join(sorted(kept - golden))}")
missing = sorted(golden - kept)
ports = {}
for name in missing:
    cell = instance.match(ref_lines[instances(ref_lines)[name]])[1]
    for pin, width in outputs[cell].items():
        ports[(name, pin)] = (f"free_{len(ports)}_{pin}", width)
if ports:
    free(ref_lines, missing)
    add_ports(ref_lines)
    write(ref_path, ref_lines)
    add_ports(routed_lines)
    write(routed_path, routed_lines)
    shutil.copytree(stage_dir, hint_dir)
    for stage in sorted(Path(hint_dir).glob("*.v")):
        lines = read(stage)
        free(lines, missing)
        add_ports(lines)
        write(stage, lines)
for (name, pin), (port, _) in ports.items():
    print(f"{name} {pin} -> {port}")
PYTHON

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
  if [ -d "$work/in/hints" ]; then
    echo "hints: ['in/hints']"
  else
    echo "hints: ['in/stages']"
  fi
  echo "budget_wall_s: 2400"
  echo "report_json: 'report.json'"
} > "$work/job.yaml"

# the checker refuses inputs in its own folder and paths through links
(cd "$work" && "$EQUIV_BIN" --config job.yaml > run.log 2>&1)
status=$?
if [ $status -ne 0 ]; then
  fail $status "not proved equal (exit $status), see $work/run.log"
fi
unread=$(wc -l < "$work/freed.txt")
echo "equivalence pass x=$x_policy unread=$unread" > "$result"
grep -m1 -E 'Verdict' "$work/run.log" | sed "s/^.*Verdict/$unit: verdict/"
