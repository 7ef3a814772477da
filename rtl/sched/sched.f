rtl/sched/tsh_sched.sv
