rtl/macros/sim/fakeregfile_64x64.v
