rtl/tsh_pkg.sv
-f rtl/macros.f
-f rtl/common.f
-f rtl/resp/resp.f
dv/unit/resp/tb_tsh_resp.sv
