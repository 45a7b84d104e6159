#!/usr/bin/env bash
# Equivalence of a gate netlist with its RTL or with an earlier netlist

set -eu
golden_kind=rtl
boxes=()
control_rule=on
reset=on
macros="fakeram7_128x64 fakeram7_2048x39"
ref_args=()
while [ $# -gt 0 ]; do
  case $1 in
    --netlist) golden_kind=netlist; shift ;;
    --box) boxes+=("$2"); shift 2 ;;
    --no-control-rule) control_rule=off; shift ;;
    --no-reset) reset=off; shift ;;
    --macros) macros=${2//,/ }; shift 2 ;;
    --names) ref_args+=(--names "$2"); shift 2 ;;
    --param) ref_args+=(-G "$2"); shift 2 ;;
    *) break ;;
  esac
done
top=$1
golden=$(realpath "$2")
netlist=$(realpath "$3")
out=$4
stages=${5:-}
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM

# Cells of the slow corner, then the macros, which stay boxes
libs=()
for group in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SIMPLE_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib; do
  libs+=("$lib_dir/asap7sc7p5t_$group")
done
for macro in $macros; do
  libs+=("$lib_dir/$macro.lib")
done

# Inputs one folder below the working folder, which is never a link
rm -rf "$out"
mkdir -p "$out/in"
out=$(realpath "$out")
cp "$netlist" "$out/in/net.v"

# Drop the modules that stay boxes from the netlist, so both sides compare them at their pins
box_args=()
for box in "${boxes[@]+"${boxes[@]}"}"; do
  box_args+=(--blackbox "$box")
  awk -v name="$box" '$1 == "module" && ($2 == name || index($2, name "(") == 1) {skip = 1}
    !skip {print} skip && $1 == "endmodule" {skip = 0}' "$out/in/net.v" > "$out/in/net.tmp"
  mv "$out/in/net.tmp" "$out/in/net.v"
  grep -q "^ *module $box\b" "$out/in/net.v" && { echo "equivalence: $box still in the netlist"; echo "0 passed, 1 failed"; exit 1; }
done

# Write the reference from the RTL, or take the earlier netlist as it is
if [ "$golden_kind" = rtl ]; then
  echo "equivalence: writing the reference of $top"
  gatesyn ref --top "$top" $(printf -- '--lib %s ' "${libs[@]}") -D KDB_MACROS \
    "${box_args[@]+"${box_args[@]}"}" "${ref_args[@]+"${ref_args[@]}"}" -o "$out/in/ref.v" --findings "$out/in/ref.found" -F "$golden" > "$out/ref.log" 2>&1 || {
    tail -n 20 "$out/ref.log"
    echo "0 passed, 1 failed"
    exit 1
  }
else
  cp "$golden" "$out/in/ref.v"
fi

# Job file for the checker
# Two netlists are compared register by register, because layout keeps the
# register names of synthesis and only resizes, buffers and rebuilds logic.
{
  echo "input_paths:"
  if [ "$golden_kind" = rtl ]; then
    echo "  - ['in/ref.v', 'in/ref.v.boxes']"
    echo "  - ['in/net.v', 'in/ref.v.boxes']"
  else
    echo "  - ['in/ref.v']"
    echo "  - ['in/net.v']"
  fi
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  printf "liberty_files: [%s]\n" "$(printf "'%s', " "${libs[@]}" | sed 's/, $//')"
  if [ "$golden_kind" = rtl ]; then
    # The netlist has to agree for every value that an x of the reference holds
    echo "mode: replace"
    echo "golden_x: free"
    echo "coarse_cells: true"
    if [ "$reset" = on ]; then
      echo "reset: {rst_n: 0}"
      echo "reset_cycles: 4"
    fi
  else
    echo "registers: paired"
  fi
  echo "clock: ['clk']"
  if [ "$control_rule" = off ]; then
    # The second stage of the reset synchronizer drives the clears but finds
    # no partner of its own in the reference, so pulses on them go unchecked
    echo "control_rule: off"
  fi
  echo "ignored_cells: ['TAPCELL*', 'FILLER*', 'DECAP*']"
  echo "budget_wall_s: ${EQUIV_BUDGET_S:-2400}"
  echo "threads: 2"
  echo "report_json: 'report.json'"
  echo "log_file: 'eqcheck.log'"
  if [ -n "$stages" ]; then
    mkdir -p "$out/in/stages"
    cp -r "$(realpath "$stages")/." "$out/in/stages/"
    echo "hints: ['in/stages']"
  fi
} > "$out/job.yaml"

echo "equivalence: proving the netlist of $top against the $golden_kind"
status=0
(cd "$out" && /usr/bin/time -f "%e %M" -o usage.txt eqcheck --config job.yaml > run.log 2>&1) || status=$?
tail -n 5 "$out/run.log"
read -r wall_s peak_kb < <(tail -n 1 "$out/usage.txt") || { wall_s=unknown; peak_kb=0; }
case $status in
  0) verdict="equivalent" ;;
  1) verdict="not equivalent" ;;
  2) verdict="undecided" ;;
  *) verdict="error (exit $status)" ;;
esac
echo "equivalence: $top $verdict after $wall_s s, peak memory $((peak_kb / 1024)) MB"
if [ "$status" -eq 0 ]; then
  echo "1 passed, 0 failed"
else
  echo "0 passed, 1 failed"
  exit 1
fi
