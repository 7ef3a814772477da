rtl/retx/tsh_retx_sack.sv
rtl/retx/tsh_retx_wheel.sv
rtl/retx/tsh_retx_expiry.sv
rtl/retx/tsh_retx_decide.sv
rtl/retx/tsh_retx.sv
