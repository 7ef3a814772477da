[tasks]
bmc
cover

[options]
bmc: mode bmc
cover: mode cover
depth 20
multiclock off

[engines]
bmc: abc bmc3
cover: smtbmc bitwuzla

[script]
bmc: read_slang -f rtl.f fv_resp.sv --top fv_resp
cover: read_slang -D COVER_READY -f rtl.f fv_resp.sv --top fv_resp
prep -top fv_resp
async2sync

[files]
rtl.f
fv_resp.sv
