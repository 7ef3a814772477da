rtl/common/tsh_fifo.sv
rtl/common/tsh_skid.sv
rtl/common/tsh_time.sv
rtl/common/tsh_crc32.sv
rtl/common/tsh_ram_sp_tile.sv
rtl/common/tsh_ram_sp.sv
rtl/common/tsh_ram_1r1w_tile.sv
rtl/common/tsh_ram_1r1w.sv
