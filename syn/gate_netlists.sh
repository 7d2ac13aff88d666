#!/usr/bin/env bash
# Print the netlist of each named unit of make synth: gate_netlists.sh <syn dir> <out dir> <unit>...
# msl_top stands for the glue, whose parameter values are stripped into <out dir>/glue.v when
# the link step of make synth has not written its own copy yet
set -euo pipefail

syn=$1
out=$2
shift 2

for unit in "$@"; do
  if [[ $unit == msl_top ]]; then
    netlist=$syn/msl_top/glue.v
    if [[ ! -s $netlist ]]; then
      raw=$syn/msl_top/orfs/results/asap7/msl_top/base/1_2_yosys.v
      [[ -s $raw ]] || { echo "gate_netlists.sh: no glue netlist at $raw" >&2; exit 1; }
      mkdir -p "$out"
      netlist=$out/glue.v
      perl -0pe 's/^(  \w+) #\(\n(?:    \.\w+\([^\n]*\),?\n)+  \) /$1 /mg' "$raw" > "$netlist"
      if grep -q '#(' "$netlist"; then
        echo "gate_netlists.sh: parameter values left in $netlist" >&2
        exit 1
      fi
    fi
  else
    netlist=$syn/$unit/orfs/results/asap7/$unit/base/1_2_yosys.v
  fi
  [[ -s "$netlist" ]] || { echo "gate_netlists.sh: no netlist at $netlist" >&2; exit 1; }
  echo "$netlist"
done
