rtl/inflight/tsh_inflight.sv
