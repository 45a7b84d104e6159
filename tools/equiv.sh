#!/usr/bin/env bash
# Equivalence of a gate netlist with its RTL

set -eu
top=$1
list=$(realpath "$2")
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
libs+=("$lib_dir/fakeram7_128x64.lib" "$lib_dir/fakeram7_2048x39.lib")

# Inputs one folder below the working folder, which is never a link
rm -rf "$out"
mkdir -p "$out/in"
out=$(realpath "$out")
cp "$netlist" "$out/in/net.v"

echo "equivalence: writing the reference of $top"
gatesyn ref --top "$top" $(printf -- '--lib %s ' "${libs[@]}") -D KDB_MACROS \
  -o "$out/in/ref.v" --findings "$out/in/ref.found" -F "$list" > "$out/ref.log" 2>&1 || {
  tail -n 20 "$out/ref.log"
  echo "0 passed, 1 failed"
  exit 1
}

# Job file for the checker
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  printf "liberty_files: [%s]\n" "$(printf "'%s', " "${libs[@]}" | sed 's/, $//')"
  echo "mode: replace"
  echo "golden_x: free"
  echo "coarse_cells: true"
  echo "clock: ['clk']"
  echo "reset: {rst_n: 0}"
  echo "reset_cycles: 4"
  echo "ignored_cells: ['TAPCELL*', 'FILLER*', 'DECAP*']"
  echo "budget_wall_s: 1800"
  echo "threads: 2"
  echo "report_json: 'report.json'"
  echo "log_file: 'eqcheck.log'"
  if [ -n "$stages" ]; then
    mkdir -p "$out/in/stages"
    cp -r "$(realpath "$stages")/." "$out/in/stages/"
    echo "hints: ['in/stages']"
  fi
} > "$out/job.yaml"

echo "equivalence: proving the netlist of $top"
status=0
(cd "$out" && eqcheck --config job.yaml > run.log 2>&1) || status=$?
tail -n 5 "$out/run.log"
if [ "$status" -eq 0 ]; then
  echo "1 passed, 0 failed"
else
  echo "equivalence: no proof (exit $status, see $out/run.log)"
  echo "0 passed, 1 failed"
  exit 1
fi
