#!/usr/bin/env bash
# Print the absolute source list for one unit top, package and common wrappers first
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
unit=${1:?usage: files.sh <top module>}

case "$unit" in
  msl_top) lists="rtl/msl_top.f" ;;
  msl_corr_lane | msl_lane_front | msl_lane_datapath | msl_lane_accum) lists="rtl/lane.f" ;;
  msl_sched | msl_sched_elig | msl_sched_pick | msl_sched_job | msl_sched_store | msl_sched_chan | \
    msl_sched_power | msl_sched_prop | msl_sched_prop_issue) lists="rtl/sched.f" ;;
  msl_loop_engine | msl_meas | msl_loop_intake | msl_loop_state | msl_loop_regs | msl_loop_start | \
    msl_loop_update | msl_loop_window | msl_loop_disc | msl_loop_lock | msl_loop_filter) lists="rtl/loop.f" ;;
  msl_data) lists="rtl/data.f" ;;
  msl_fe_port | msl_sample_ring | msl_fe_stats) lists="rtl/fe.f" ;;
  msl_acq | msl_acq_regs | msl_acq_ctrl | msl_acq_capture | msl_acq_decim | msl_acq_snapshot | \
    msl_acq_code_fill | msl_acq_stream | msl_acq_rotator | msl_acq_code_line | msl_acq_corr | \
    msl_acq_drain | msl_acq_max_table | msl_acq_scan | msl_acq_handoff) lists="rtl/acq.f" ;;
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
