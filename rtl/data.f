+incdir+rtl/include
rtl/msl_pkg.sv
rtl/common/msl_ram_1p.sv
rtl/data/msl_data_pkg.sv
rtl/data/msl_data_regs.sv
rtl/data/msl_data_place.sv
rtl/data/msl_data_step.sv
rtl/data/msl_data.sv
