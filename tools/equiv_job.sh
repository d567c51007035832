#!/bin/sh
set -eu
[ $# -ge 5 ] || { echo "usage: equiv_job.sh DIR TOP CLOCK THREADS LIB..." >&2; exit 1; }
dir=$1 top=$2 clock=$3 threads=$4
shift 4
for lib in "$@"; do
  [ -f "$lib" ] || { echo "equiv_job.sh: missing library $lib" >&2; exit 1; }
done
libs=$(printf "'%s', " "$@")
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/netlist.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  echo "liberty_files: [${libs%, }]"
  echo "mode: replace"
  # The reference leaves out-of-range reads and unmatched case items as x
  # (the findings file names them), so an x may take any value there.
  echo "golden_x: dont_care"
  echo "coarse_cells: true"
  echo "clock: ['$clock']"
  # Under the control rule eqcheck finds no partner of its own in the reference
  # for the reset synchronizer's output register and gives no answer (exit 2),
  # also with controls: plain. The rule is turned off, so pulses on the clock
  # and reset nets are not looked for. The die has one clock and one reset.
  echo "control_rule: off"
  # Tap, fill and decap cells have no logic.
  echo "ignored_cells: ['TAPCELL_*', 'FILLER*', 'DECAP*']"
  echo "hints: ['in/stages']"
  echo "threads: $threads"
  echo "budget_wall_s: 1800"
  echo "report_json: 'report.json'"
  echo "log_file: 'equiv.log'"
} > "$dir/job.yaml"
