+incdir+rtl/include
rtl/host/msl_host_pkg.sv
rtl/host/msl_host_chan.sv
rtl/host/msl_host_regs.sv
rtl/host/msl_host_decode.sv
rtl/host/msl_host_front.sv
rtl/host/msl_host.sv
rtl/host/msl_dma_writer.sv
