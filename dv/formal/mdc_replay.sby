[tasks]
bmc_l1
bmc_l3
bmc_l6
cover

[options]
bmc_l1: mode bmc
bmc_l3: mode bmc
bmc_l6: mode bmc
bmc_l1: depth 20
bmc_l3: depth 20
bmc_l6: depth 20
cover: mode cover
cover: depth 20

[engines]
bmc_l1: abc bmc3
bmc_l3: abc bmc3
bmc_l6: abc bmc3
cover: smtbmc yices

[script]
bmc_l1: read_slang -D FORMAL -G LATENCY=1 --top mdc_replay_formal mdc_pkg.sv mdc_replay_ack.sv mdc_replay_ctrl.sv mdc_replay_formal.sv
bmc_l3: read_slang -D FORMAL -G LATENCY=3 --top mdc_replay_formal mdc_pkg.sv mdc_replay_ack.sv mdc_replay_ctrl.sv mdc_replay_formal.sv
bmc_l6: read_slang -D FORMAL -G LATENCY=6 --top mdc_replay_formal mdc_pkg.sv mdc_replay_ack.sv mdc_replay_ctrl.sv mdc_replay_formal.sv
cover: read_slang -D FORMAL -G LATENCY=3 -G MAX_FAULTS=3 --top mdc_replay_formal mdc_pkg.sv mdc_replay_ack.sv mdc_replay_ctrl.sv mdc_replay_formal.sv
prep -top mdc_replay_formal

[files]
rtl/mdc_pkg.sv
rtl/subch/mdc_replay_ack.sv
rtl/subch/mdc_replay_ctrl.sv
dv/formal/mdc_replay_formal.sv
