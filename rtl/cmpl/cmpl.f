rtl/cmpl/tsh_cmpl_cqe.sv
rtl/cmpl/tsh_cmpl.sv
