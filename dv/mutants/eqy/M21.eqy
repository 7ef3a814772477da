# tsh_resp against its copy with mutant M21, read from gold/ and gate/ copies of rtl/

[options]
splitnets on

# The RAM macros are black boxes with fixed pins, so their inputs are compared.
# The small FIFO arrays are mapped to flops, which the sat strategy can take.
# The held-immediate store and the bitmap store are the same module on both sides and
# hold no faulted line, so they are black boxes too.
[gold]
read_slang --ignore-assertions --dir-prefix gold/ gold/rtl/tsh_pkg.sv -f gold/rtl/common.f -f gold/rtl/macros.f -f gold/rtl/resp/resp.f --top tsh_resp --blackboxed-module fakeram7_128x64 --blackboxed-module fakeram7_2048x39 --blackboxed-module fakeram7_256x256 --blackboxed-module fakeram7_256x32 --blackboxed-module fakeram7_256x34 --blackboxed-module fakeram7_64x21 --blackboxed-module fakeram7_64x25 --blackboxed-module fakeram7_64x256 --blackboxed-module fakeram7_64x28 --blackboxed-module fakeram_256x128 --blackboxed-module fakeram_256x64 --blackboxed-module fakeram_32x46 --blackboxed-module fakeram_512x8 --blackboxed-module fakeram_64x20 --blackboxed-module fakeram_64x22 --blackboxed-module fakeregfile_128x64 --blackboxed-module fakeregfile_32x46 --blackboxed-module fakeregfile_64x64 --blackboxed-module tsh_resp_held --blackboxed-module tsh_resp_bitmaps
prep -top tsh_resp
memory_map

[gate]
read_slang --ignore-assertions --dir-prefix gate/ gate/rtl/tsh_pkg.sv -f gate/rtl/common.f -f gate/rtl/macros.f -f gate/rtl/resp/resp.f --top tsh_resp --blackboxed-module fakeram7_128x64 --blackboxed-module fakeram7_2048x39 --blackboxed-module fakeram7_256x256 --blackboxed-module fakeram7_256x32 --blackboxed-module fakeram7_256x34 --blackboxed-module fakeram7_64x21 --blackboxed-module fakeram7_64x25 --blackboxed-module fakeram7_64x256 --blackboxed-module fakeram7_64x28 --blackboxed-module fakeram_256x128 --blackboxed-module fakeram_256x64 --blackboxed-module fakeram_32x46 --blackboxed-module fakeram_512x8 --blackboxed-module fakeram_64x20 --blackboxed-module fakeram_64x22 --blackboxed-module fakeregfile_128x64 --blackboxed-module fakeregfile_32x46 --blackboxed-module fakeregfile_64x64 --blackboxed-module tsh_resp_held --blackboxed-module tsh_resp_bitmaps
prep -top tsh_resp
memory_map

[strategy sat]
use sat
depth 10
