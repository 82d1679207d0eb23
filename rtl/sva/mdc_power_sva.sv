// Rank power state checker

module mdc_power_sva
  import mdc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic freeze,
    input logic [NUM_RANKS-1:0] hold,
    input logic inject_valid,
    input dfi_cmd_t inject_cmd,
    input logic inject_held,
    input logic issue_row_valid,
    input dfi_cmd_t issue_row_cmd,
    input logic issue_col_valid,
    input logic [RANK_W-1:0] issue_col_rank,
    input power_state_e [NUM_RANKS-1:0] rank_state,
    input logic [NUM_BANKS_TOTAL-1:0] bank_is_open,
    input logic mrw_valid,
    input logic mrw_done,
    input logic stopped,
    input logic two_ranks,
    input power_state_e [NUM_RANKS-1:0] state
);

  localparam int SPACING = 3;
  localparam int SECOND_RANK = 1;

  // Ranks held in each of the last cycles outside a replay freeze
  // The frozen cycles are left out, so the command held through a freeze is judged as if it
  // issued in the first frozen cycle.
  logic [NUM_RANKS-1:0][SPACING-1:0] held_q;
  logic [NUM_RANKS-1:0] held_long;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q <= '0;
    end else if (!freeze) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        held_q[r] <= {held_q[r][SPACING-2:0], hold[r]};
      end
    end
  end

  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      held_long[r] = hold[r] && held_q[r] == '1;
    end
  end

  // Injected command of the last cycle, which a replay freeze may still be holding
  logic injected_q;
  dfi_cmd_t injected_cmd_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      injected_q <= 1'b0;
      injected_cmd_q <= '0;
    end else begin
      injected_q <= inject_valid || inject_held;
      injected_cmd_q <= inject_cmd;
    end
  end

  // Ranks present since the block stopped
  // A rank that a GEOMETRY write adds while stopped was never parked, so it stays active.
  logic [NUM_RANKS-1:0] present;
  logic [NUM_RANKS-1:0] parked_q;
  logic two_ranks_q;

  always_comb begin
    present = '1;
    present[SECOND_RANK] = two_ranks;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      two_ranks_q <= 1'b0;
      parked_q <= '0;
    end else begin
      two_ranks_q <= two_ranks;
      if (!stopped) begin
        parked_q <= present;
      end else begin
        parked_q <= parked_q & present;
      end
    end
  end

  // Injected command reaches the command register in the next cycle
  // Around a replay freeze the scheduler keeps it instead and issues it after the thaw.
  a_inject_taken :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      inject_valid |=> inject_held || (issue_row_valid && issue_row_cmd == $past(
      inject_cmd
  )))
  else $error("injected %s was not issued in the next cycle", $past(inject_cmd.kind));

  // Inject a mode-register write only while the sequencer offers it
  a_inject_mrw_offered :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      inject_valid && inject_cmd.kind == CMD_MRW |-> $past(
      mrw_valid
  ))
  else $error("MRW injected to rank %0d without a request", inject_cmd.rank);

  // Only held ranks receive injected commands
  a_inject_held :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      inject_valid |-> hold[inject_cmd.rank])
  else $error("%s injected to rank %0d, which is not held", inject_cmd.kind, inject_cmd.rank);

  // Injected commands are spaced for the timing bits to follow
  a_inject_spacing :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      inject_valid |=> !inject_valid [* SPACING])
  else $error("injected commands closer than %0d cycles", SPACING + 1);

  // Only power, precharge-all and mode-register commands are injected
  a_inject_kind :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      inject_valid
      |-> inject_cmd.kind inside {CMD_PREAB, CMD_MRW, CMD_PDE, CMD_PDX, CMD_SRE, CMD_SRX})
  else $error("injected command kind %s", inject_cmd.kind);

  // Entries, mode-register writes and refreshes find every bank closed
  a_closed_entry :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      issue_row_valid && issue_row_cmd.kind inside {CMD_PDE, CMD_SRE, CMD_MRW}
      |-> bank_is_open[issue_row_cmd.rank*BANKS_PER_RANK+:BANKS_PER_RANK] == '0)
  else $error("%s to rank %0d with a bank open", issue_row_cmd.kind, issue_row_cmd.rank);

  // Keep ranks in power-down and self-refresh free of other commands
  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank
    a_power_down_quiet :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        rank_state[r] == POWER_DOWN && issue_row_valid && int'(issue_row_cmd.rank) == r
        |-> issue_row_cmd.kind == CMD_PDX)
    else $error("%s to rank %0d in power-down", issue_row_cmd.kind, r);

    a_self_refresh_quiet :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        rank_state[r] == POWER_SELF_REFRESH && issue_row_valid && int'(issue_row_cmd.rank) == r
        |-> issue_row_cmd.kind == CMD_SRX)
    else $error("%s to rank %0d in self-refresh", issue_row_cmd.kind, r);

    a_column_awake :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        issue_col_valid && int'(issue_col_rank) == r |-> rank_state[r] == POWER_ACTIVE)
    else $error("column command to rank %0d while it sleeps", r);

    a_exit_from_state :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        issue_row_valid && int'(issue_row_cmd.rank) == r && issue_row_cmd.kind == CMD_PDX
        |-> rank_state[r] == POWER_DOWN)
    else $error("PDX to rank %0d outside power-down", r);

    a_entry_from_active :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        issue_row_valid && int'(issue_row_cmd.rank) == r
        && issue_row_cmd.kind inside {CMD_PDE, CMD_SRE} |-> rank_state[r] == POWER_ACTIVE)
    else $error("%s to rank %0d outside the active state", issue_row_cmd.kind, r);

    // Scheduler commands stay off a rank held for the drain time
    a_hold_column :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        held_long[r] && issue_col_valid |-> int'(issue_col_rank) != r)
    else $error("column command to held rank %0d", r);

    a_hold_row :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        held_long[r] && issue_row_valid && int'(issue_row_cmd.rank) == r
        |-> injected_q && issue_row_cmd == injected_cmd_q)
    else $error("scheduler %s to held rank %0d", issue_row_cmd.kind, r);

    // A stopped block keeps every rank that it parked in self-refresh
    a_stopped_asleep :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        stopped && parked_q[r] |-> state[r] == POWER_SELF_REFRESH)
    else $error("stopped with rank %0d outside self-refresh", r);
  end

  // Send nothing to rank 1 while the geometry has one rank
  a_absent_rank_row :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      !two_ranks && !two_ranks_q && issue_row_valid |-> int'(issue_row_cmd.rank) != SECOND_RANK)
  else $error("%s to rank 1, which is not populated", issue_row_cmd.kind.name());

  a_absent_rank_column :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      !two_ranks && !two_ranks_q && issue_col_valid |-> int'(issue_col_rank) != SECOND_RANK)
  else $error("column command to rank 1, which is not populated");

  // Only an SRE held by a replay freeze may still issue once the block has stopped
  a_stopped_quiet :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      stopped |-> !issue_col_valid && !(issue_row_valid && issue_row_cmd.kind != CMD_SRE))
  else $error("%s issued while the block is stopped", issue_row_cmd.kind);

  // A done answers a waiting write
  a_mrw_done :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) mrw_done |-> $past(mrw_valid))
  else $error("mode-register write done without a request");

endmodule

bind mdc_power mdc_power_sva u_power_sva (
    .clk(clk),
    .rst_n(rst_n),
    .freeze(freeze),
    .hold(hold_q),
    .inject_valid(inject_valid_q),
    .inject_cmd(inject_cmd_q),
    .inject_held(power.inject_held),
    .issue_row_valid(issue.row_valid),
    .issue_row_cmd(issue.row_cmd),
    .issue_col_valid(issue.col_valid),
    .issue_col_rank(issue.col_cmd.rank),
    .rank_state(rank_state),
    .bank_is_open(bank_is_open),
    .mrw_valid(mrw.valid),
    .mrw_done(mrw.done),
    .stopped(stopped_q),
    .two_ranks(two_ranks),
    .state(state_q)
);
