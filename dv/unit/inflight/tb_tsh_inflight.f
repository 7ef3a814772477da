-f rtl/macros.f
rtl/tsh_pkg.sv
-f rtl/common.f
-f rtl/inflight/inflight.f
dv/unit/inflight/tb_tsh_inflight.sv
