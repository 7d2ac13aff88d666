+incdir+rtl/include
rtl/msl_pkg.sv
rtl/common/msl_clock_gate.sv
rtl/common/msl_ram_1p.sv
rtl/loop/msl_loop_pkg.sv
rtl/loop/msl_loop_rate_mul.sv
rtl/acq/msl_acq_pkg.sv
rtl/acq/msl_acq_regs.sv
rtl/acq/msl_acq_ctrl.sv
rtl/acq/msl_acq_capture.sv
rtl/acq/msl_acq_decim.sv
rtl/acq/msl_acq_snapshot.sv
rtl/acq/msl_acq_code_fill.sv
rtl/acq/msl_acq_code_line.sv
rtl/acq/msl_acq_stream.sv
rtl/acq/msl_acq_rotator.sv
rtl/acq/msl_acq_corr.sv
rtl/acq/msl_acq_drain.sv
rtl/acq/msl_acq_max_table.sv
rtl/acq/msl_acq_scan.sv
rtl/acq/msl_acq_handoff.sv
rtl/acq/msl_acq.sv
rtl/acq/msl_acq_cm_arb.sv
