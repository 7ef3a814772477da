-f rtl/macros.f
rtl/tsh_pkg.sv
-f rtl/common.f
-f rtl/wqe/wqe.f
dv/unit/wqe/tb_tsh_wqe.sv
