rtl/resp/tsh_resp.sv
