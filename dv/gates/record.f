-f rtl/mdc_sim.f
+incdir+dv/gates
dv/gates/mdc_port_recorder.sv
