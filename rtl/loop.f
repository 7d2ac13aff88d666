+incdir+rtl/include
rtl/msl_pkg.sv
rtl/common/msl_ram_1p.sv
rtl/loop/msl_loop_rate_mul.sv
rtl/loop/msl_loop_arbiter.sv
rtl/loop/msl_loop_engine.sv
rtl/data/msl_data_pkg.sv
rtl/meas/msl_meas.sv
