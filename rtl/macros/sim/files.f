rtl/macros/sim/fakeram7_128x64.v
