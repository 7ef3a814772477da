[options]
mode bmc
depth 17
multiclock off

[engines]
abc bmc3

[script]
read_slang -f rtl.f fv_resp.sv --top fv_resp
prep -top fv_resp
async2sync

[files]
rtl.f
fv_resp.sv
