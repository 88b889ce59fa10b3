rtl/macros/fakeram7_64x256.v
rtl/macros/fakeram7_256x32.v
rtl/macros/fakeram7_128x64.v
