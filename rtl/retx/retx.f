rtl/retx/tsh_retx_sack.sv
rtl/retx/tsh_retx.sv
