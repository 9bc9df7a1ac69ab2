-f rtl/apd.f
rtl/mem/fakeram7_64x256.sv
rtl/mem/fakeram7_256x256.sv
