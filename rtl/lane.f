+incdir+rtl/include
rtl/msl_pkg.sv
rtl/common/msl_ram_1p.sv
rtl/lane/msl_lane_pkg.sv
rtl/lane/msl_code_mem.sv
rtl/lane/msl_code_gen.sv
rtl/lane/msl_carrier_nco.sv
rtl/lane/msl_lane_accum.sv
rtl/lane/msl_lane_front.sv
rtl/lane/msl_lane_datapath.sv
rtl/lane/msl_corr_lane.sv
