rtl/mdc_pkg.sv
rtl/models/fakeram7_64x256.sv
+incdir+dv/gates
dv/gates/tb_xreset.sv
