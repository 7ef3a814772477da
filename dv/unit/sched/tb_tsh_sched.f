-f rtl/macros.f
rtl/tsh_pkg.sv
-f rtl/common.f
-f rtl/sched/sched.f
dv/unit/sched/tb_tsh_sched.sv
