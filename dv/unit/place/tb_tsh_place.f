rtl/tsh_pkg.sv
-f rtl/macros.f
-f rtl/common.f
-f rtl/place/place.f
dv/unit/place/tb_tsh_place.sv
