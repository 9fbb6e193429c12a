#!/usr/bin/env bash
# Equivalence of a routed netlist and its sources
set -euo pipefail

top=$1
reference=$2
netlist=$3
stages=$4
libraries=$5
work=$6
threads=${7:-2}
synthesized=${8:-}
budget=${EQ_BUDGET_S:-1200}

# Gather the inputs one folder below the work folder, as real files
rm -rf "$work"
mkdir -p "$work/in/lib"
work=$(realpath "$work")
cp "$reference" "$work/in/ref.v"
cp "$reference.boxes" "$work/in/ref.v.boxes"
cp "$netlist" "$work/in/net.v"
if [ -n "$synthesized" ]; then
  cp "$synthesized" "$work/in/syn.v"
fi
if [ -d "$stages" ]; then
  cp -r "$stages" "$work/in/stages"
fi
library_list=""
for library in $libraries; do
  name=$(basename "$library" .gz)
  if [[ $library == *.gz ]]; then
    gzip -dc "$library" >"$work/in/lib/$name"
  else
    cp "$library" "$work/in/lib/$name"
  fi
  library_list="$library_list${library_list:+, }'in/lib/$name'"
done

# Write the job that proves a netlist against the sources
# $1 job file, $2 netlist under in/, $3 name of the step
write_source_job() {
  {
    echo "input_paths:"
    echo "  - ['in/ref.v', 'in/ref.v.boxes']"
    echo "  - ['$2', 'in/ref.v.boxes']"
    echo "verilog_design1_top: '$top'"
    echo "verilog_design2_top: '$top'"
    echo "liberty_files: [$library_list]"
    echo "mode: replace"
    echo "golden_x: free"
    echo "coarse_cells: true"
    echo "clock: ['clk_i']"
    echo "reset: {rst_ni: 0}"
    echo "reset_cycles: 2"
    if [ -d "$work/in/stages" ]; then
      echo "hints: ['in/stages']"
    fi
    echo "report_json: '$3.json'"
    echo "log_file: '$3.log'"
    echo "budget_wall_s: $budget"
    echo "threads: $threads"
  } >"$1"
}

# Write the job that proves the routed netlist against the synthesized one
# Layout sizes, buffers and copies gates but keeps every register, so the
# registers are paired one to one.
write_netlist_job() {
  {
    echo "input_paths:"
    echo "  - ['in/syn.v', 'in/ref.v.boxes']"
    echo "  - ['in/net.v', 'in/ref.v.boxes']"
    echo "verilog_design1_top: '$top'"
    echo "verilog_design2_top: '$top'"
    echo "liberty_files: [$library_list]"
    echo "registers: paired"
    echo "clock: ['clk_i']"
    echo "report_json: '$2.json'"
    echo "log_file: '$2.log'"
    echo "budget_wall_s: $budget"
    echo "threads: $threads"
  } >"$1"
}

# Run one job in the work folder, where only exit 0 is a proof
run_job() {
  local name=$1 status=0 start
  start=$(date +%s)
  echo "equivalence: $top, step $name"
  eqcheck --config "$name.yaml" >"$name.run.log" 2>&1 || status=$?
  echo "$name exit $status seconds $(($(date +%s) - start))" >>steps.txt
  tail -n 5 "$name.run.log"
  return $status
}

cd "$work"
: >steps.txt
status=0
if [ -n "$synthesized" ]; then
  # Prove the sources against the synthesized netlist, then that netlist
  # against the routed one
  write_source_job sources.yaml in/syn.v sources
  write_netlist_job layout.yaml layout
  run_job sources || status=$?
  if [ "$status" -eq 0 ]; then
    run_job layout || status=$?
  fi
else
  write_source_job direct.yaml in/net.v direct
  run_job direct || status=$?
fi

case $status in
  0) verdict=equivalent ;;
  1) verdict=different ;;
  2) verdict=undecided ;;
  *) verdict=error ;;
esac
echo "equivalence $verdict exit $status" >result.txt
sed 's/^/equivalence: /' steps.txt
echo "equivalence: $top $verdict (exit $status)"
[ "$status" -eq 0 ]
