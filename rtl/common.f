+incdir+rtl/include
rtl/common/msl_sync_bit.sv
rtl/common/msl_sync_reset.sv
rtl/common/msl_clock_gate.sv
rtl/common/msl_ram_1p.sv
rtl/common/msl_async_fifo.sv
