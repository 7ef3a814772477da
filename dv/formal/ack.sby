[options]
mode bmc
depth 16
multiclock off

[engines]
abc bmc3

[script]
read_slang -f rtl.f fv_ack.sv --top fv_ack
prep -top fv_ack
async2sync

[files]
rtl.f
fv_ack.sv
