rtl/inflight/tsh_inflight_pkg.sv
rtl/inflight/tsh_inflight_data.sv
rtl/inflight/tsh_inflight.sv
