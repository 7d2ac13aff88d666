#!/usr/bin/env bash
# Builds the top-level testbench: build.sh [build-dir] [top-source-override or file list (.f)]
set -euo pipefail

repo=$(cd "$(dirname "$0")/../.." && pwd)
out=${1:-$repo/build/tb/top}
top_override=${2:-}
mkdir -p "$out"

# RTL sources, package first
if [[ "$top_override" == *.f ]]; then
  rtl=(-f "$top_override")
elif [[ -n "$top_override" ]]; then
  rtl=("$repo/rtl/msl_pkg.sv" "$top_override")
elif [[ -f "$repo/rtl/msl_top.f" ]]; then
  rtl=(-f "$repo/rtl/msl_top.f")
else
  mapfile -t rest < <(find "$repo/rtl" -name '*.sv' ! -name msl_pkg.sv | sort)
  rtl=("$repo/rtl/msl_pkg.sv" "${rest[@]}")
fi

# Checkers bound into the RTL, left out when a netlist or another top replaces it
checkers=()
if [[ -z "$top_override" ]]; then
  checkers=("$repo"/dv/tb/checkers/*.sv)
fi

# Model, synthesizer and tests are compiled into one executable
mapfile -t sources < <(ls "$repo"/dv/tb/*.cpp "$repo"/dv/tests/*.cpp "$repo"/dv/model/*.cpp "$repo"/dv/synth/*.cpp 2>/dev/null | grep -v -e '/main_.*\.cpp$' || true)

# MSL_TB_TRACE=1 writes trace.fst in the run folder
trace=()
if [[ -n "${MSL_TB_TRACE:-}" ]]; then
  trace=(--trace-fst -CFLAGS -DMSL_TB_TRACE)
fi

# MSL_TB_SAIF=1 lets a test write the switching activity of its windows as SAIF
if [[ -n "${MSL_TB_SAIF:-}" ]]; then
  trace+=(--trace-saif --trace-underscore -CFLAGS -DMSL_TB_SAIF)
fi

# Line, branch and cover-property counts, written by main.cpp at the end of every test.
# MSL_TB_COVERAGE=0 leaves them out. The coverage setup is one function of about 20,000
# statements, on which gcc -O1 spends more than five minutes, so code that runs only at
# construction is built at -O0.
coverage=()
if [[ "${MSL_TB_COVERAGE:-1}" != 0 ]]; then
  coverage=(--coverage-line --coverage-user)
fi

# MSL_TB_OPT replaces the optimization levels of the generated C++, and MSL_TB_ARGS adds
# Verilator options, both for netlist builds
verilator --cc --exe --build -j "${MSL_TB_JOBS:-8}" --assert "${trace[@]}" "${coverage[@]}" --x-assign unique --x-initial unique \
  -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD \
  --top-module msl_top -Mdir "$out" -o msl_tb \
  -I"$repo/rtl/include" -I"$repo/rtl" \
  -CFLAGS "-std=c++17 -I$repo/dv/tb -I$repo/dv/model -I$repo/dv/synth -I$repo/include" \
  -MAKEFLAGS "${MSL_TB_OPT:-OPT_FAST=-O1 OPT_GLOBAL=-O1 OPT_SLOW=-O0}" ${MSL_TB_ARGS:-} \
  "${rtl[@]}" "${checkers[@]}" "${sources[@]}" > "$out/build.log" 2>&1 || { tail -40 "$out/build.log"; exit 1; }
echo "built $out/msl_tb"
