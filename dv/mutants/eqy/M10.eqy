# tsh_inflight against its copy with mutant M10, read from gold/ and gate/ copies of rtl/

[options]
splitnets on

# The RAM macros are black boxes with fixed pins, so their inputs are compared.
# The small FIFO arrays are mapped to flops, which the sat strategy can take.
# Unused names are purged after flattening, because gold and gate may otherwise
# name a FIFO output by different aliases (o_send_cmpl or u_cmpl.o_pop_data).
[gold]
read_slang --ignore-assertions --dir-prefix gold/ gold/rtl/tsh_pkg.sv -f gold/rtl/common.f -f gold/rtl/macros.f -f gold/rtl/inflight/inflight.f --top tsh_inflight --blackboxed-module fakeram7_128x64 --blackboxed-module fakeram7_2048x39 --blackboxed-module fakeram7_256x256 --blackboxed-module fakeram7_256x32 --blackboxed-module fakeram7_256x34 --blackboxed-module fakeram7_64x21 --blackboxed-module fakeram7_64x25 --blackboxed-module fakeram7_64x256 --blackboxed-module fakeram7_64x28 --blackboxed-module fakeram_256x128 --blackboxed-module fakeram_256x64 --blackboxed-module fakeram_32x46 --blackboxed-module fakeram_512x8 --blackboxed-module fakeram_64x20 --blackboxed-module fakeram_64x22 --blackboxed-module fakeregfile_128x64 --blackboxed-module fakeregfile_32x46 --blackboxed-module fakeregfile_64x64
prep -top tsh_inflight
flatten
opt_clean -purge
memory_map

[gate]
read_slang --ignore-assertions --dir-prefix gate/ gate/rtl/tsh_pkg.sv -f gate/rtl/common.f -f gate/rtl/macros.f -f gate/rtl/inflight/inflight.f --top tsh_inflight --blackboxed-module fakeram7_128x64 --blackboxed-module fakeram7_2048x39 --blackboxed-module fakeram7_256x256 --blackboxed-module fakeram7_256x32 --blackboxed-module fakeram7_256x34 --blackboxed-module fakeram7_64x21 --blackboxed-module fakeram7_64x25 --blackboxed-module fakeram7_64x256 --blackboxed-module fakeram7_64x28 --blackboxed-module fakeram_256x128 --blackboxed-module fakeram_256x64 --blackboxed-module fakeram_32x46 --blackboxed-module fakeram_512x8 --blackboxed-module fakeram_64x20 --blackboxed-module fakeram_64x22 --blackboxed-module fakeregfile_128x64 --blackboxed-module fakeregfile_32x46 --blackboxed-module fakeregfile_64x64
prep -top tsh_inflight
flatten
opt_clean -purge
memory_map

[strategy sat]
use sat
depth 10
