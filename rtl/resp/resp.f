rtl/resp/tsh_resp_pkg.sv
rtl/resp/tsh_resp_decide.sv
rtl/resp/tsh_resp_held.sv
rtl/resp/tsh_resp_bitmaps.sv
rtl/resp/tsh_resp.sv
