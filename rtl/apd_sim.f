-f rtl/apd.f
rtl/mem/fakeram7_64x256.sv
