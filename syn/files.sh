#!/usr/bin/env bash
# Print the absolute source list for one unit top, package and common wrappers first
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
unit=${1:?usage: files.sh <top module>}

case "$unit" in
  msl_top) lists="rtl/msl_top.f" ;;
  msl_corr_lane | msl_lane_front | msl_lane_datapath | msl_lane_accum) lists="rtl/lane.f" ;;
  msl_sched | msl_sched_prop) lists="rtl/sched.f" ;;
  msl_loop_engine | msl_meas) lists="rtl/loop.f" ;;
  msl_data) lists="rtl/data.f" ;;
  msl_fe_port | msl_sample_ring | msl_fe_stats) lists="rtl/fe.f" ;;
  msl_acq) lists="rtl/acq.f" ;;
  msl_rate_switch) lists="rtl/rs.f" ;;
  msl_host | msl_host_chan | msl_dma_writer) lists="rtl/host.f" ;;
  msl_pwr) lists="rtl/pwr.f" ;;
  *)
    echo "files.sh: no file list known for $unit" >&2
    exit 1
    ;;
esac

# Nested -f lists are followed, +incdir lines are left to VERILOG_INCLUDE_DIRS
expand() {
  local list=$1
  [[ -f "$root/$list" ]] || { echo "files.sh: missing $list" >&2; exit 1; }
  while read -r line; do
    line=${line%%//*}
    line=$(echo "$line" | xargs)
    case "$line" in
      "" | +incdir+*) ;;
      -f\ *) expand "${line#-f }" ;;
      *) echo "$root/$line" ;;
    esac
  done < "$root/$list"
}

{
  echo "$root/rtl/msl_pkg.sv"
  expand rtl/common.f
  for list in $lists; do
    expand "$list"
  done
} | awk '!seen[$0]++'
