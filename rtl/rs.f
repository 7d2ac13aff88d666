+incdir+rtl/include
rtl/msl_pkg.sv
rtl/rs/msl_rs_pkg.sv
rtl/common/msl_clock_gate.sv
rtl/common/msl_mul32.sv
rtl/rs/msl_rate_switch.sv
