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
bmc: read_slang -f rtl.f fv_cmpl.sv --top fv_cmpl
cover: read_slang -D COVER_READY -f rtl.f fv_cmpl.sv --top fv_cmpl
prep -top fv_cmpl
async2sync

[files]
rtl.f
fv_cmpl.sv
