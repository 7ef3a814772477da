`verilator_config

// The common package holds every unit's constants; the register port uses only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/tsh_pkg.sv"
// MSI addresses are 4-byte aligned, so the two low address bits are always zero.
lint_off -rule UNUSEDSIGNAL -file "*rtl/regs/tsh_regs_cq.sv" -match "*'msi_addr_out_r'*"
// The CQE count of a write report feeds the completion unit's counter, not the MSI logic.
lint_off -rule UNUSEDSIGNAL -file "*rtl/regs/tsh_regs_cq.sv" -match "*'i_cqe_done'*"
