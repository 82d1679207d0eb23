// ALERT replay cover points

module mdc_replay_cover
  import mdc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic replay_q,
    input logic alert_q,
    input logic clear_q,
    input logic start_now,
    input logic fail_set,
    input logic [NUM_SUBCH-1:0] col_valid,
    input dfi_cmd_t [NUM_SUBCH-1:0] col_cmd,
    input logic [NUM_SUBCH-1:0] row_valid,
    input dfi_cmd_t [NUM_SUBCH-1:0] row_cmd
);

  logic copy_shown;
  // NOP is never shown.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [15:0] kind_copied;
  /* verilator lint_on UNUSEDSIGNAL */

  // Collect the kinds of the copies shown this cycle
  // The clear-word MRW opens every replay and is no copy, so its cycle is left out.
  assign copy_shown = replay_q && !alert_q && !clear_q;

  always_comb begin
    kind_copied = '0;
    for (int subch = 0; subch < NUM_SUBCH; subch++) begin
      if (col_valid[subch]) begin
        kind_copied[col_cmd[subch].kind] = 1'b1;
      end
      if (row_valid[subch]) begin
        kind_copied[row_cmd[subch].kind] = 1'b1;
      end
    end
    if (!copy_shown) begin
      kind_copied = '0;
    end
  end

  // Every command kind in a replayed window
  c_replay_act :
  cover property (@(posedge clk) disable iff (!rst_n) kind_copied[CMD_ACT]);

  c_replay_rd :
  cover property (@(posedge clk) disable iff (!rst_n) kind_copied[CMD_RD]);

  c_replay_wr :
  cover property (@(posedge clk) disable iff (!rst_n) kind_copied[CMD_WR]);

  c_replay_pre :
  cover property (@(posedge clk) disable iff (!rst_n) kind_copied[CMD_PRE]);

  c_replay_presb :
  cover property (@(posedge clk) disable iff (!rst_n) kind_copied[CMD_PRESB]);

  c_replay_preab :
  cover property (@(posedge clk) disable iff (!rst_n) kind_copied[CMD_PREAB]);

  c_replay_refab :
  cover property (@(posedge clk) disable iff (!rst_n) kind_copied[CMD_REFAB]);

  c_replay_refsb :
  cover property (@(posedge clk) disable iff (!rst_n) kind_copied[CMD_REFSB]);

  c_replay_rfmab :
  cover property (@(posedge clk) disable iff (!rst_n) kind_copied[CMD_RFMAB]);

  c_replay_rfmsb :
  cover property (@(posedge clk) disable iff (!rst_n) kind_copied[CMD_RFMSB]);

  c_replay_mrw :
  cover property (@(posedge clk) disable iff (!rst_n) kind_copied[CMD_MRW]);

  c_replay_pde :
  cover property (@(posedge clk) disable iff (!rst_n) kind_copied[CMD_PDE]);

  c_replay_pdx :
  cover property (@(posedge clk) disable iff (!rst_n) kind_copied[CMD_PDX]);

  c_replay_sre :
  cover property (@(posedge clk) disable iff (!rst_n) kind_copied[CMD_SRE]);

  c_replay_srx :
  cover property (@(posedge clk) disable iff (!rst_n) kind_copied[CMD_SRX]);

  // A second ALERT inside a replay, and a failed replay
  c_alert_in_replay :
  cover property (@(posedge clk) disable iff (!rst_n) start_now && replay_q);

  c_replay_failed :
  cover property (@(posedge clk) disable iff (!rst_n) fail_set);

endmodule

bind mdc_replay mdc_replay_cover u_replay_cover (
    .clk      (clk),
    .rst_n    (rst_n),
    .replay_q (u_ctrl.replay_q),
    .alert_q  (u_ctrl.alert_q),
    .clear_q  (u_ctrl.out_clear_q),
    .start_now(u_ctrl.start_now),
    .fail_set (fail_set),
    .col_valid(out_col_valid),
    .col_cmd  (out_col_cmd),
    .row_valid(out_row_valid),
    .row_cmd  (out_row_cmd)
);
