#!/usr/bin/env bash
# Equivalence of a routed netlist and its reference
set -euo pipefail

top=$1
reference=$2
netlist=$3
stages=$4
libraries=$5
work=$6
threads=${7:-2}

# Gather the inputs one folder below the work folder, as real files
rm -rf "$work"
mkdir -p "$work/in/lib"
work=$(realpath "$work")
cp "$reference" "$work/in/ref.v"
cp "$reference.boxes" "$work/in/ref.v.boxes"
cp "$netlist" "$work/in/net.v"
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

# Write the job
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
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
  echo "report_json: 'report.json'"
  echo "log_file: 'check.log'"
  echo "budget_wall_s: 1200"
  echo "threads: $threads"
} >"$work/job.yaml"

# Run it in the work folder, where only exit 0 is a proof
echo "equivalence: $top, routed netlist against its sources"
cd "$work"
status=0
eqcheck --config job.yaml >run.log 2>&1 || status=$?
case $status in
  0) verdict=equivalent ;;
  1) verdict=different ;;
  2) verdict=undecided ;;
  *) verdict=error ;;
esac
echo "equivalence $verdict exit $status" >result.txt
tail -n 5 run.log
echo "equivalence: $top $verdict (exit $status)"
[ "$status" -eq 0 ]
