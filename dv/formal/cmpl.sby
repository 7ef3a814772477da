[options]
mode bmc
depth 16
multiclock off

[engines]
abc bmc3

[script]
read_slang -f rtl.f fv_cmpl.sv --top fv_cmpl
prep -top fv_cmpl
async2sync

[files]
rtl.f
fv_cmpl.sv
