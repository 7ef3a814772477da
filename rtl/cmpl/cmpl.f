rtl/cmpl/tsh_cmpl_pkg.sv
rtl/cmpl/tsh_cmpl_cqe.sv
rtl/cmpl/tsh_cmpl_events.sv
rtl/cmpl/tsh_cmpl.sv
