// Scheduler mutant miter

module mdc_sched_mutant_formal
  import mdc_pkg::*;
#(
    parameter int EXPECT_QDEPTH = 4
) (
    input logic clk,
    input logic rst_n,
    input sched_cfg_t cfg,
    input timing_cyc_t tcyc,
    input logic freeze_next,
    input logic alert_next
);

  // Leave the queue, timing and refresh fields undriven
  // The script turns each one into a value that is free in every cycle and read by both
  // copies alike.
  mdc_qsched_if queue ();
  mdc_timing_if timing ();
  mdc_refresh_if refresh ();
  mdc_power_if reference_power ();
  mdc_power_if mutant_power ();
  mdc_issue_if reference_issue ();
  mdc_issue_if mutant_issue ();

  if (QDEPTH != EXPECT_QDEPTH) begin : g_size
    $error("queue depth is %0d, expected %0d", QDEPTH, EXPECT_QDEPTH);
  end

  // Drive the mutant's power inputs from the reference's free ones
  assign mutant_power.rank_hold = reference_power.rank_hold;
  assign mutant_power.inject_valid = reference_power.inject_valid;
  assign mutant_power.inject_cmd = reference_power.inject_cmd;
  assign mutant_power.parking = reference_power.parking;

  mdc_sched u_reference (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .tcyc(tcyc),
      .timing(timing),
      .refresh(refresh),
      .issue(reference_issue),
      .queue(queue),
      .power(reference_power),
      .freeze_next(freeze_next),
      .alert_next(alert_next)
  );

  mdc_sched_mutant u_mutant (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .tcyc(tcyc),
      .timing(timing),
      .refresh(refresh),
      .issue(mutant_issue),
      .queue(queue),
      .power(mutant_power),
      .freeze_next(freeze_next),
      .alert_next(alert_next)
  );

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // Count the cycles since reset, up to two
  logic [1:0] since_reset_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_reset_q <= '0;
    end else if (since_reset_q < 2'd2) begin
      since_reset_q <= since_reset_q + 1'b1;
    end
  end

  // Keep the first cycle after reset quiet
  // The queue and its admission arbiter leave reset with the scheduler. The first AXI transfer
  // completes at the second edge after reset, so the first line is written into the queue no
  // earlier than the second cycle.
  always_comb begin
    if (since_reset_q == '0) begin
      assume ((queue.col_read | queue.col_write) == '0);
      assume (!queue.new_valid);
    end
  end

  // Compare every register from the second cycle after reset
  // Every register of the scheduler has a reset, so the copies can differ only in the row's
  // own register in the first cycle. Equal registers then stay equal under equal inputs.
  logic check;

  assign check = started_q && since_reset_q != '0;

  always_comb begin
    if (check) begin
      assert (u_mutant.freeze_q == u_reference.freeze_q);
      assert (u_mutant.alert_q == u_reference.alert_q);
      assert (u_mutant.col_shown_q == u_reference.col_shown_q);
      assert (u_mutant.row_shown_q == u_reference.row_shown_q);
      assert (u_mutant.thaw_q == u_reference.thaw_q);
      assert (u_mutant.thaw_row_q == u_reference.thaw_row_q);
      assert (u_mutant.inject_held_q == u_reference.inject_held_q);
      assert (u_mutant.inject_held_cmd_q == u_reference.inject_held_cmd_q);
      assert (u_mutant.col_valid_q == u_reference.col_valid_q);
      assert (u_mutant.col_cmd_q == u_reference.col_cmd_q);
      assert (u_mutant.col_tag_q == u_reference.col_tag_q);
      assert (u_mutant.col_bank_mask_q == u_reference.col_bank_mask_q);
      assert (u_mutant.col_ranks_q == u_reference.col_ranks_q);
      assert (u_mutant.col_rank_hot_q == u_reference.col_rank_hot_q);
      assert (u_mutant.last_group_q == u_reference.last_group_q);
      assert (u_mutant.row_valid_q == u_reference.row_valid_q);
      assert (u_mutant.row_inject_q == u_reference.row_inject_q);
      assert (u_mutant.row_cmd_q == u_reference.row_cmd_q);
      assert (u_mutant.row_bank_mask_q == u_reference.row_bank_mask_q);
      assert (u_mutant.row_act_q == u_reference.row_act_q);
      assert (u_mutant.row_pre_q == u_reference.row_pre_q);
      assert (u_mutant.row_presb_q == u_reference.row_presb_q);
      assert (u_mutant.row_all_bank_q == u_reference.row_all_bank_q);
      assert (u_mutant.row_close_all_q == u_reference.row_close_all_q);
      assert (u_mutant.row_picked_q == u_reference.row_picked_q);
      assert (u_mutant.row_pick_q == u_reference.row_pick_q);
      assert (u_mutant.row_act_ranks_q == u_reference.row_act_ranks_q);
      assert (u_mutant.row_all_bank_ranks_q == u_reference.row_all_bank_ranks_q);
      assert (u_mutant.row_ranks_q == u_reference.row_ranks_q);
      assert (u_mutant.row_sb_ranks_q == u_reference.row_sb_ranks_q);
      assert (u_mutant.new_act_q == u_reference.new_act_q);
      assert (u_mutant.new_bank_hot_q == u_reference.new_bank_hot_q);
      assert (u_mutant.new_rank_q == u_reference.new_rank_q);
      assert (u_mutant.new_bg_q == u_reference.new_bg_q);
      assert (u_mutant.new_bank_q == u_reference.new_bank_q);
      assert (u_mutant.new_row_q == u_reference.new_row_q);
      assert (u_mutant.idle_valid_q == u_reference.idle_valid_q);
      assert (u_mutant.idle_bank_hot_q == u_reference.idle_bank_hot_q);
      assert (u_mutant.idle_rank_q == u_reference.idle_rank_q);
      assert (u_mutant.idle_bg_q == u_reference.idle_bg_q);
      assert (u_mutant.idle_bank_q == u_reference.idle_bank_q);
    end
  end

  // Head
  always_comb begin
    if (check) begin
      assert (u_mutant.u_head.head_q == u_reference.u_head.head_q);
      assert (u_mutant.u_head.head_any_q == u_reference.u_head.head_any_q);
      assert (u_mutant.u_head.head_rmw_q == u_reference.u_head.head_rmw_q);
      assert (u_mutant.u_head.head_bank_q == u_reference.u_head.head_bank_q);
      assert (u_mutant.u_head.head_claim_q == u_reference.u_head.head_claim_q);
      assert (u_mutant.u_head.head_reserve_q == u_reference.u_head.head_reserve_q);
      assert (u_mutant.u_head.merge_free_q == u_reference.u_head.merge_free_q);
    end
  end

  // Bank rules
  always_comb begin
    if (check) begin
      assert (u_mutant.u_bank.bank_open_q == u_reference.u_bank.bank_open_q);
      assert (u_mutant.u_bank.rule_free_q == u_reference.u_bank.rule_free_q);
      assert (u_mutant.u_bank.rule_head_q == u_reference.u_bank.rule_head_q);
      assert (u_mutant.u_bank.rule_starved_q == u_reference.u_bank.rule_starved_q);
      assert (u_mutant.u_bank.rule_idle_q == u_reference.u_bank.rule_idle_q);
    end
  end

  // Maintenance
  always_comb begin
    if (check) begin
      assert (u_mutant.u_maint.refreshed_q == u_reference.u_maint.refreshed_q);
      assert (u_mutant.u_maint.blocked_hits_q == u_reference.u_maint.blocked_hits_q);
      assert (u_mutant.u_maint.index_blocked_hits_q == u_reference.u_maint.index_blocked_hits_q);
      assert (u_mutant.u_maint.index_idle_q == u_reference.u_maint.index_idle_q);
      assert (u_mutant.u_maint.maint_valid_q == u_reference.u_maint.maint_valid_q);
      assert (u_mutant.u_maint.maint_urgent_q == u_reference.u_maint.maint_urgent_q);
      assert (u_mutant.u_maint.maint_cmd_q == u_reference.u_maint.maint_cmd_q);
      assert (u_mutant.u_maint.maint_banks_q == u_reference.u_maint.maint_banks_q);
      assert (u_mutant.u_maint.maint_rank_hot_q == u_reference.u_maint.maint_rank_hot_q);
    end
  end

  // Column and row pickers, batch
  always_comb begin
    if (check) begin
      assert (u_mutant.u_col.class_q == u_reference.u_col.class_q);
      assert (u_mutant.u_col.auto_pre_q == u_reference.u_col.auto_pre_q);
      assert (u_mutant.u_col.merge_free_q == u_reference.u_col.merge_free_q);
      assert (u_mutant.u_col.bank_id_q == u_reference.u_col.bank_id_q);
      assert (u_mutant.u_row.class_q == u_reference.u_row.class_q);
      assert (u_mutant.u_row.act_q == u_reference.u_row.act_q);
      assert (u_mutant.u_row.rank_q == u_reference.u_row.rank_q);
      assert (u_mutant.u_row.bank_id_q == u_reference.u_row.bank_id_q);
      assert (u_mutant.u_batch.mode_q == u_reference.u_batch.mode_q);
      assert (u_mutant.u_batch.batch_cmds_q == u_reference.u_batch.batch_cmds_q);
      assert (u_mutant.u_batch.batch_cycles_q == u_reference.u_batch.batch_cycles_q);
    end
  end

  // Compare every output
  always_comb begin
    if (check) begin
      assert (mutant_issue.col_valid == reference_issue.col_valid);
      assert (mutant_issue.col_cmd == reference_issue.col_cmd);
      assert (mutant_issue.col_tag == reference_issue.col_tag);
      assert (mutant_issue.row_valid == reference_issue.row_valid);
      assert (mutant_issue.row_cmd == reference_issue.row_cmd);
      assert (mutant_power.inject_held == reference_power.inject_held);
    end
  end

endmodule
