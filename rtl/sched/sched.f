rtl/sched/tsh_sched_pkg.sv
rtl/sched/tsh_sched_recip.sv
rtl/sched/tsh_sched_wheel.sv
rtl/sched/tsh_sched_job.sv
rtl/sched/tsh_sched_retx.sv
rtl/sched/tsh_sched_wake.sv
rtl/sched/tsh_sched_lists.sv
rtl/sched/tsh_sched_ahead.sv
rtl/sched/tsh_sched_decide.sv
rtl/sched/tsh_sched_in.sv
rtl/sched/tsh_sched_out.sv
rtl/sched/tsh_sched_wb.sv
rtl/sched/tsh_sched_issue.sv
rtl/sched/tsh_sched.sv
