-f rtl/mdc.f
rtl/models/fakeram7_64x256.sv
