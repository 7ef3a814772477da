-f rtl/macros.f
-f rtl/common.f
rtl/tsh_pkg.sv
-f rtl/regs/regs.f
dv/unit/regs/tb_tsh_regs.sv
