rtl/tsh_pkg.sv
-f rtl/macros.f
-f rtl/common.f
-f rtl/path/path.f
dv/unit/cmpl/tb_ctx_model.sv
dv/unit/path/tb_tsh_path.sv
