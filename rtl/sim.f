rtl/macros/sim/fakeram7_128x64.v
rtl/macros/sim/fakeregfile_64x64.v
