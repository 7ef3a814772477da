rtl/tsh_pkg.sv
-f rtl/macros.f
-f rtl/common.f
-f rtl/rx/rx.f
dv/unit/rx/tb_tsh_rx.sv
