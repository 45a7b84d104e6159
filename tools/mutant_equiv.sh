#!/usr/bin/env bash
# Equivalence of a mutated unit with its product RTL

set -u

# Top, source lists of one file a line, output folder, budget in seconds,
# optionally the modules that stay boxes, and "port_controls" for a unit
# whose clocks may pass only buffers and clock gates and whose clears must
# come from one input
top=$1
golden_list=$(realpath "$2")
mutant_list=$(realpath "$3")
out=$4
budget=$5
threads=${EQUIV_THREADS:-2}

# Modules named in $6 stay boxes on both sides and are compared at their pins,
# each set of parameters as a box of its own
box_args=()
for box in ${6:-}; do
  box_args+=(--blackbox "$box")
done
[ ${#box_args[@]} -gt 0 ] && box_args+=(--boxes-by-parameters)
controls=${7:-}
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM

libs=()
for group in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SIMPLE_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib; do
  libs+=("$lib_dir/asap7sc7p5t_$group")
done
lib_flags=$(printf -- '--lib %s ' "${libs[@]}")

result() {
  echo "equivalence: $1"
  if [ "$1" = equivalent ]; then echo "1 passed, 0 failed"; else echo "0 passed, 1 failed"; fi
}

# Inputs one folder below the working folder, which is never a link
rm -rf "$out"
mkdir -p "$out/in"
out=$(realpath "$out")

# Synthesize the mutant with every register in its own polarity
echo "equivalence: synthesizing the mutant of $top"
gatesyn --top "$top" $lib_flags --same-polarity --provable --threads "$threads" \
  "${box_args[@]+"${box_args[@]}"}" --stages "$out/in/stages" -o "$out/in/net.v" $(cat "$mutant_list") > "$out/synth.log" 2>&1 || {
  tail -n 20 "$out/synth.log"
  result "error (synthesis of the mutant failed)"
  exit 3
}

echo "equivalence: writing the reference of $top"
gatesyn ref --top "$top" $lib_flags "${box_args[@]+"${box_args[@]}"}" -o "$out/in/ref.v" --findings "$out/in/ref.found" \
  $(cat "$golden_list") > "$out/ref.log" 2>&1 || {
  tail -n 20 "$out/ref.log"
  result "error (reference not written)"
  exit 3
}

# List unknown values of the reference in the log
if grep -qE '^(x|undriven|full_case|parallel_case) ' "$out/in/ref.found"; then
  echo "equivalence: the reference holds unknown values:"
  grep -E '^(x|undriven|full_case|parallel_case) ' "$out/in/ref.found" | head -n 10
fi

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
  echo "hints: ['in/stages']"
  if [ "$controls" = port_controls ]; then
    # A register that no reset sets has no partner before its first load, and
    # the control rule then leaves every proof undecided. The checker proves
    # instead that the mutant's clocks pass only buffers and clock gates and
    # its clears come from one input, so no register of its own can pulse them.
    echo "control_rule: off"
    echo "controls: plain"
  fi
  echo "budget_wall_s: $budget"
  echo "threads: $threads"
  echo "report_json: 'report.json'"
  echo "log_file: 'eqcheck.log'"
} > "$out/job.yaml"

echo "equivalence: proving the mutant of $top, budget $budget s"
start=$SECONDS
status=0
(cd "$out" && eqcheck --config job.yaml > run.log 2>&1) || status=$?
tail -n 5 "$out/run.log"
echo "equivalence: exit $status after $((SECONDS - start)) s"
case $status in
  0) result equivalent ;;
  1) result "not equivalent (see $out/run.log)" ;;
  2) result "undecided within $budget s (see $out/run.log)" ;;
  *) result "error (exit $status, see $out/run.log)" ;;
esac
exit "$status"
