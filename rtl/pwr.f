+incdir+rtl/include
rtl/msl_pkg.sv
rtl/pwr/msl_pwr_pkg.sv
rtl/pwr/msl_pwr_regs.sv
rtl/pwr/msl_pwr_seq.sv
rtl/pwr/msl_pwr.sv
