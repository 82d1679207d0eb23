rtl/mdc_pkg.sv
rtl/regs/mdc_reg_pkg.sv
rtl/if/mdc_issue_if.sv
rtl/if/mdc_csr_if.sv
rtl/if/mdc_replay_if.sv
rtl/subch/mdc_replay_ack.sv
rtl/subch/mdc_replay_ctrl.sv
rtl/subch/mdc_replay.sv
rtl/sva/mdc_replay_sva.sv
dv/unit/replay/tb_replay.sv
