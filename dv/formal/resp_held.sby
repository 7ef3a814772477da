[tasks]
bmc
cover

[options]
bmc: mode bmc
cover: mode cover
depth 17
multiclock off

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -f rtl.f fv_resp_held.sv --top fv_resp_held
prep -top fv_resp_held
async2sync

[files]
rtl.f
fv_resp_held.sv
