rtl/sched/tsh_sched_recip.sv
rtl/sched/tsh_sched_wheel.sv
rtl/sched/tsh_sched.sv
