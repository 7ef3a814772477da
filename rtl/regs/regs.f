rtl/regs/tsh_regs_pkg.sv
rtl/regs/tsh_regs_axil.sv
rtl/regs/tsh_regs_port.sv
rtl/regs/tsh_regs_cq.sv
rtl/regs/tsh_regs_mr.sv
rtl/regs/tsh_regs_window.sv
rtl/regs/tsh_regs_qp.sv
rtl/regs/tsh_regs.sv
