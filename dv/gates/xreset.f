rtl/mdc_pkg.sv
rtl/models/fakeram7_64x256.sv
rtl/models/fakeregfile_64x64.sv
+incdir+dv/gates
dv/gates/tb_xreset.sv
