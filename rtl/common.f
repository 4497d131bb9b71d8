rtl/pkg/nd_pkg.sv
rtl/pkg/nd_regs_pkg.sv
rtl/common/nd_ram_sp.sv
rtl/common/nd_ram_1r1w.sv
rtl/common/nd_fifo.sv
