// Refresh debt checker

module mdc_refresh_sva
  import mdc_pkg::*;
#(
    parameter int DEBT_W = 6,
    parameter int SUM_W = HAMMER_W + 4,
    parameter int SUB_WINDOWS = 9
) (
    input logic clk,
    input logic rst_n,
    // Only the limits, the thresholds and the kind and address of a row command are checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input sched_cfg_t cfg,
    input dfi_cmd_t issue_row_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic two_ranks,
    input logic issue_row_valid,
    input logic signed [DEBT_W-1:0] debt[NUM_RANKS][NUM_BANK],
    input logic [NUM_RANKS-1:0] ref_due,
    input logic [NUM_RANKS-1:0] ref_pullin,
    input logic [NUM_RANKS-1:0] ref_force,
    input logic [NUM_RANKS-1:0][NUM_BANK-1:0] sb_pullin,
    input logic [NUM_RANKS-1:0][NUM_BANK-1:0] sb_force,
    input logic [NUM_RANKS-1:0][BANKS_PER_RANK-1:0][RAA_W-1:0] raa_count,
    input logic [NUM_RANKS-1:0][BANKS_PER_RANK-1:0] rfm_req,
    input logic [NUM_RANKS-1:0][BANKS_PER_RANK-1:0] bank_act_block,
    input logic [NUM_RANKS-1:0][NUM_BG-1:0] bg_act,
    input logic [NUM_RANKS-1:0][NUM_BG-1:0] bg_act_block,
    input logic limiter_active,
    input logic [NUM_RANKS-1:0][NUM_BG-1:0][SUM_W-1:0] limiter_sum,
    input logic [NUM_RANKS-1:0][NUM_BG-1:0][SUM_W-1:0] limiter_kept,
    input logic [NUM_RANKS-1:0][NUM_BG-1:0][SUB_WINDOWS-1:0][HAMMER_W-1:0] limiter_counts
);

  localparam int SHADOW_W = 16;
  localparam int SECOND_RANK = 1;

  // Thresholds and limiter state of the previous cycle
  logic [RAA_W-1:0] raa_manage_q;
  logic [RAA_W-1:0] raa_block_q;
  logic limiter_active_q;
  logic [HAMMER_W-1:0] hammer_limit_q;
  logic raa_held;
  logic limiter_held;

  always_ff @(posedge clk) begin
    raa_manage_q <= cfg.raa_manage;
    raa_block_q <= cfg.raa_block;
    limiter_active_q <= limiter_active;
    hammer_limit_q <= cfg.hammer_limit;
  end

  // Note the ranks absent in the last cycle
  // The requests of a cycle are registered from the geometry of the cycle before.
  logic [NUM_RANKS-1:0] absent_q;

  always_ff @(posedge clk) begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      absent_q[r] <= r == SECOND_RANK && !two_ranks;
    end
  end

  // Follow self-refresh from the issued SRE and SRX, with the debt of the cycle before
  logic [NUM_RANKS-1:0] asleep_q;
  logic [NUM_RANKS-1:0] asleep_last_q;
  logic signed [DEBT_W-1:0] debt_last_q[NUM_RANKS][NUM_BANK];

  always_ff @(posedge clk) begin
    asleep_last_q <= asleep_q;
    debt_last_q   <= debt;
  end

  always_ff @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      asleep_q <= '0;
    end else begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (issue_row_valid && int'(issue_row_cmd.rank) == r) begin
          if (issue_row_cmd.kind == CMD_SRE) begin
            asleep_q[r] <= 1'b1;
          end else if (issue_row_cmd.kind == CMD_SRX) begin
            asleep_q[r] <= 1'b0;
          end
        end
      end
    end
  end

  assign raa_held = cfg.raa_manage == raa_manage_q && cfg.raa_block == raa_block_q;
  assign limiter_held = limiter_active == limiter_active_q && cfg.hammer_limit == hammer_limit_q;

  // Decode activates and refresh management from the issued row command
  logic [NUM_RANKS-1:0][BANKS_PER_RANK-1:0] bank_act;
  logic [NUM_RANKS-1:0][BANKS_PER_RANK-1:0] bank_manage;

  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      for (int i = 0; i < BANKS_PER_RANK; i++) begin
        logic to_rank;
        to_rank = issue_row_valid && int'(issue_row_cmd.rank) == r;
        bank_act[r][i] = to_rank && issue_row_cmd.kind == CMD_ACT
            && int'(issue_row_cmd.bg) == i / NUM_BANK && int'(issue_row_cmd.bank) == i % NUM_BANK;
        bank_manage[r][i] = to_rank && (issue_row_cmd.kind == CMD_RFMAB
            || (issue_row_cmd.kind == CMD_RFMSB && int'(issue_row_cmd.bank) == i % NUM_BANK));
      end
    end
  end

  // Activates of each bank since its last refresh management
  logic [NUM_RANKS-1:0][BANKS_PER_RANK-1:0][SHADOW_W-1:0] since_manage_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_manage_q <= '0;
    end else begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        for (int i = 0; i < BANKS_PER_RANK; i++) begin
          if (bank_manage[r][i]) begin
            since_manage_q[r][i] <= '0;
          end else if (bank_act[r][i] && (since_manage_q[r][i] != '1)) begin
            since_manage_q[r][i] <= since_manage_q[r][i] + 1'b1;
          end
        end
      end
    end
  end

  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank_hammer
    for (genvar i = 0; i < BANKS_PER_RANK; i++) begin : g_bank
      a_hammer_bound :
      assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
          (cfg.raa_block != '0) |-> since_manage_q[r][i] <= SHADOW_W'(cfg.raa_block))
      else
        $error(
            "rank %0d bank %0d took %0d activates since refresh management",
            r,
            i,
            $sampled(
                since_manage_q[r][i]
            )
        );

      // Check that no activate raises a rolling counter past the blocking threshold
      a_hammer_counter :
      assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
          (cfg.raa_block != '0) && bank_act[r][i] |-> raa_count[r][i] < cfg.raa_block)
      else
        $error(
            "rank %0d bank %0d activated with its counter at %0d", r, i, $sampled(raa_count[r][i])
        );

      // Check that the flops loaded a cycle ahead hold the levels of the stored count
      a_block_level :
      assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
          raa_held |-> bank_act_block[r][i] == (!absent_q[r] && cfg.raa_block != '0
          && raa_count[r][i] >= cfg.raa_block))
      else
        $error(
            "rank %0d bank %0d block %0d with its counter at %0d",
            r,
            i,
            $sampled(
                bank_act_block[r][i]
            ),
            $sampled(
                raa_count[r][i]
            )
        );

      a_request_level :
      assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
          raa_held |-> rfm_req[r][i] == (!absent_q[r] && cfg.raa_manage != '0
          && raa_count[r][i] >= cfg.raa_manage))
      else
        $error(
            "rank %0d bank %0d request %0d with its counter at %0d",
            r,
            i,
            $sampled(
                rfm_req[r][i]
            ),
            $sampled(
                raa_count[r][i]
            )
        );
    end

    for (genvar g = 0; g < NUM_BG; g++) begin : g_bg
      a_rate_limit :
      assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
          limiter_active && bg_act[r][g] |-> limiter_sum[r][g] < SUM_W'(cfg.hammer_limit))
      else
        $error(
            "rank %0d bank group %0d activated after %0d activates in the window",
            r,
            g,
            $sampled(
                limiter_sum[r][g]
            )
        );

      // Check the sum that a rollover keeps and the block against the sum
      a_kept_sum :
      assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
          limiter_kept[r][g] == limiter_sum[r][g] - SUM_W'(limiter_counts[r][g][SUB_WINDOWS-1]))
      else $error("rank %0d bank group %0d keeps a wrong sum", r, g);

      a_group_level :
      assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
          limiter_held |-> bg_act_block[r][g]
          == (limiter_active && limiter_sum[r][g] >= SUM_W'(cfg.hammer_limit)))
      else
        $error(
            "rank %0d bank group %0d block %0d after %0d activates in the window",
            r,
            g,
            $sampled(
                bg_act_block[r][g]
            ),
            $sampled(
                limiter_sum[r][g]
            )
        );
    end
  end

  localparam int BOUND_W = DEBT_W + 1;
  localparam logic signed [BOUND_W-1:0] ONE = BOUND_W'(1);

  logic pullin_changed;
  logic [3:0] pullin_max_q;
  logic signed [BOUND_W-1:0] postpone_limit;
  logic signed [BOUND_W-1:0] pullin_limit;
  logic signed [BOUND_W-1:0] ceiling_q[NUM_RANKS][NUM_BANK];
  logic signed [BOUND_W-1:0] ceiling[NUM_RANKS][NUM_BANK];
  logic signed [BOUND_W-1:0] floor_q[NUM_RANKS][NUM_BANK];
  logic signed [BOUND_W-1:0] floor[NUM_RANKS][NUM_BANK];

  // Notice a new pull-in limit
  always_ff @(posedge clk) begin
    pullin_max_q <= cfg.ref_pullin_max;
  end

  assign pullin_changed = rst_n !== 1'b1 || cfg.ref_pullin_max != pullin_max_q;
  assign postpone_limit = BOUND_W'(cfg.ref_postpone_max);
  assign pullin_limit   = -BOUND_W'(cfg.ref_pullin_max);

  // Allow each debt its limit, or a larger limit that a stop lowered
  // A stop keeps the debt through self-refresh, so a limit written then can leave the debt at or
  // above it. The allowance keeps the larger limit for as long as the new one forces refreshes,
  // which in all-bank mode goes by the largest debt of the rank.
  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      logic signed [BOUND_W-1:0] rank_largest;
      rank_largest = BOUND_W'(debt[r][0]);
      for (int i = 1; i < NUM_BANK; i++) begin
        if (BOUND_W'(debt[r][i]) > rank_largest) begin
          rank_largest = BOUND_W'(debt[r][i]);
        end
      end

      for (int i = 0; i < NUM_BANK; i++) begin
        logic signed [BOUND_W-1:0] debt_now;
        logic forcing;
        logic signed [BOUND_W-1:0] kept_floor;
        debt_now = BOUND_W'(debt[r][i]);
        forcing  = (cfg.refresh_same_bank ? debt_now : rank_largest) >= postpone_limit;
        if (rst_n === 1'b1 && forcing && ceiling_q[r][i] > postpone_limit) begin
          ceiling[r][i] = ceiling_q[r][i];
        end else begin
          ceiling[r][i] = postpone_limit;
        end
        kept_floor  = (pullin_changed || debt_now > floor_q[r][i]) ? debt_now : floor_q[r][i];
        floor[r][i] = kept_floor < pullin_limit ? kept_floor : pullin_limit;
      end
    end
  end

  always_ff @(posedge clk) begin
    ceiling_q <= ceiling;
    floor_q   <= floor;
  end

  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank
    for (genvar i = 0; i < NUM_BANK; i++) begin : g_index
      // Allow one interval beyond the allowance, which a forced refresh may still be waiting out
      a_debt_postponed :
      assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
          BOUND_W'(debt[r][i]) <= ceiling[r][i] + ONE)
      else
        $error(
            "rank %0d bank index %0d owes %0d refreshes, more than %0d",
            r,
            i,
            $sampled(
                debt[r][i]
            ),
            $sampled(
                ceiling[r][i]
            ) + 1
        );

      // A REFAB after a mode switch can take an index one below the pull-in limit
      a_debt_pulled_in :
      assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
          BOUND_W'(debt[r][i]) >= floor[r][i] - ONE)
      else
        $error(
            "rank %0d bank index %0d is %0d refreshes ahead, more than %0d",
            r,
            i,
            -int'($sampled(
                debt[r][i]
            )),
            1 - int'($sampled(
                floor[r][i]
            ))
        );
    end

    // Check that an absent rank owes and asks for nothing
    a_absent_rank_quiet :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        absent_q[r] |-> !ref_pullin[r] && !ref_force[r] && sb_pullin[r] == '0
        && sb_force[r] == '0 && rfm_req[r] == '0 && bank_act_block[r] == '0)
    else $error("absent rank %0d asks for refresh or refresh management", r);

    // Check that an absent rank owes nothing, or keeps what it owed at its SRE
    for (genvar i = 0; i < NUM_BANK; i++) begin : g_absent_index
      a_absent_rank_debt :
      assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
          absent_q[r] && !asleep_q[r] |-> debt[r][i] == '0)
      else $error("absent rank %0d bank index %0d owes %0d refreshes", r, i, $sampled(debt[r][i]));

      a_absent_rank_carried :
      assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
          absent_q[r] && asleep_q[r] && asleep_last_q[r] |-> debt[r][i] == debt_last_q[r][i])
      else $error("absent rank %0d bank index %0d changed its debt in self-refresh", r, i);
    end

    a_force_is_due :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        ref_force[r] && (cfg.ref_postpone_max != '0) |-> ref_due[r])
    else $error("rank %0d forces a refresh it does not owe", r);
  end

endmodule

bind mdc_refresh mdc_refresh_sva #(
    .DEBT_W(DEBT_W)
) u_refresh_sva (
    .clk(clk),
    .rst_n(rst_n),
    .cfg(cfg),
    .issue_row_cmd(issue.row_cmd),
    .two_ranks(cfg.two_ranks),
    .issue_row_valid(issue.row_valid),
    .debt(debt_q),
    .ref_due(req.ref_due),
    .ref_pullin(req.ref_pullin),
    .ref_force(req.ref_force),
    .sb_pullin(req.sb_pullin),
    .sb_force(req.sb_force),
    .raa_count(u_raa.count_q),
    .rfm_req(req.rfm_req),
    .bank_act_block(req.bank_act_block),
    .bg_act(bg_act),
    .bg_act_block(req.bg_act_block),
    .limiter_active(u_limiter.active),
    .limiter_sum(u_limiter.sum_q),
    .limiter_kept(u_limiter.kept_q),
    .limiter_counts(u_limiter.count_q)
);
