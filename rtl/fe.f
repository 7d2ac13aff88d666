rtl/rs/msl_rs_pkg.sv
rtl/fe/msl_fe_port.sv
rtl/fe/msl_fe_stats.sv
rtl/fe/msl_stream_monitor.sv
rtl/ring/msl_sample_ring.sv
