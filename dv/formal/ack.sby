[tasks]
bmc
cover

[options]
bmc: mode bmc
cover: mode cover
bmc: depth 22
cover: depth 17
multiclock off

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
bmc: read_slang -f rtl.f fv_ack.sv --top fv_ack
cover: read_slang -D COVER_READY -f rtl.f fv_ack.sv --top fv_ack
prep -top fv_ack
async2sync
memory_map -formal fv_ack/*passed_r
chtype -map $shiftx $shift t:$shiftx

[files]
rtl.f
fv_ack.sv
