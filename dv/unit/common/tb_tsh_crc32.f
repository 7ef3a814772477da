-f rtl/common.f
dv/unit/common/tb_tsh_crc32.sv
