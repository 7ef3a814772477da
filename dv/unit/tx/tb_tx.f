rtl/tsh_pkg.sv
-f rtl/common.f
-f rtl/macros.f
-f rtl/tx/tx.f
dv/unit/tx/tb_tx.sv
