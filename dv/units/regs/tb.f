rtl/cfec_pkg.sv
rtl/cfec_regs.sv
rtl/cfec_irq.sv
dv/units/regs/tb.sv
