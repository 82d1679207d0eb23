// Refresh and row-hammer manager

module mdc_refresh
  import mdc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input sched_cfg_t cfg,
    // Only the refresh interval and the refresh timings are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input timing_cyc_t tcyc,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic started,
    input logic freeze,
    mdc_issue_if.dst issue,
    mdc_refresh_if.manager req
);

  // Debt spans -PULLIN_MAX to POSTPONE_MAX + 1 with room to saturate
  localparam int DEBT_W = 6;
  localparam logic signed [DEBT_W-1:0] DEBT_HIGH = {1'b0, {(DEBT_W - 1) {1'b1}}};
  localparam logic signed [DEBT_W-1:0] DEBT_LOW = {1'b1, {(DEBT_W - 1) {1'b0}}};

  logic run;
  logic [NUM_RANKS-1:0] populated;
  logic [NUM_RANKS-1:0] added_q;
  logic [NUM_RANKS-1:0] counting;
  logic [NUM_RANKS-1:0] parked_away;
  logic [NUM_RANKS-1:0] cleared;
  logic all_bank_run;
  logic same_bank_run;
  logic [NUM_RANKS-1:0][REFI_W-1:0] interval_q;
  logic [NUM_RANKS-1:0] tick;
  logic row_refab;
  logic row_refsb;
  logic row_act;
  logic row_rfmab;
  logic row_rfmsb;
  logic row_sre;
  logic row_srx;
  logic [NUM_RANKS-1:0] row_rank_hit;
  logic [NUM_RANKS-1:0][NUM_BG-1:0] bg_act;
  logic [NUM_RANKS-1:0][BANKS_PER_RANK-1:0] bank_act;
  logic [NUM_RANKS-1:0][BANKS_PER_RANK-1:0] bank_manage;
  logic [NUM_RANKS-1:0] self_refresh_q;
  logic signed [DEBT_W-1:0] postpone_limit;
  logic signed [DEBT_W-1:0] pullin_limit;
  logic [NUM_BANK-1:0] row_index_hit;
  logic signed [DEBT_W-1:0] debt_q[NUM_RANKS][NUM_BANK];
  logic signed [DEBT_W-1:0] debt_d[NUM_RANKS][NUM_BANK];
  logic [NUM_RANKS-1:0][NUM_BANK-1:0] visited_q;
  logic [NUM_RANKS-1:0][NUM_BANK-1:0] visited_d;

  // Keep counting while disabled, because the ranks hold data until they reach self-refresh
  assign run = started && cfg.refresh_enable;
  assign all_bank_run = run && !cfg.refresh_same_bank;
  assign same_bank_run = run && cfg.refresh_same_bank;
  assign postpone_limit = DEBT_W'(cfg.ref_postpone_max);
  assign pullin_limit = -DEBT_W'(cfg.ref_pullin_max);

  // Find the populated ranks
  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      populated[r] = (r == 0) || cfg.two_ranks;
    end
  end

  // Note a rank added while disabled
  // Nothing refreshes an active rank while the block is stopped, so its first interval starts
  // when scheduling resumes instead of at the GEOMETRY write.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      added_q <= '0;
    end else begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (!populated[r]) begin
          added_q[r] <= 1'b1;
        end else if (cfg.enable) begin
          added_q[r] <= 1'b0;
        end
      end
    end
  end

  // Keep the state of a parked rank that the geometry removed, and clear an absent active one
  // A rank in self-refresh carries its debt and interval count to its SRX, removed or not,
  // because the postponement limit must hold across self-refresh.
  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      counting[r] = run && populated[r] && !(added_q[r] && !cfg.enable);
      parked_away[r] = self_refresh_q[r] && (!populated[r] || added_q[r]);
      cleared[r] = !populated[r] && !self_refresh_q[r];
    end
  end

  // Count one refresh interval per populated rank, paused while the rank is in self-refresh
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      interval_q <= '0;
    end else begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (!counting[r] && !parked_away[r]) begin
          interval_q[r] <= tcyc.refi;
        end else if (!self_refresh_q[r]) begin
          interval_q[r] <= (interval_q[r] <= REFI_W'(1)) ? tcyc.refi : interval_q[r] - 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      tick[r] = counting[r] && !self_refresh_q[r] && (interval_q[r] == REFI_W'(1));
    end
  end

  // Decode refresh, refresh management and self-refresh commands
  always_comb begin
    row_refab = issue.row_valid && (issue.row_cmd.kind == CMD_REFAB);
    row_refsb = issue.row_valid && (issue.row_cmd.kind == CMD_REFSB);
    row_act   = issue.row_valid && (issue.row_cmd.kind == CMD_ACT);
    row_rfmab = issue.row_valid && (issue.row_cmd.kind == CMD_RFMAB);
    row_rfmsb = issue.row_valid && (issue.row_cmd.kind == CMD_RFMSB);
    row_sre   = issue.row_valid && (issue.row_cmd.kind == CMD_SRE);
    row_srx   = issue.row_valid && (issue.row_cmd.kind == CMD_SRX);
    for (int r = 0; r < NUM_RANKS; r++) begin
      row_rank_hit[r] = (issue.row_cmd.rank == RANK_W'(r));
    end
    for (int i = 0; i < NUM_BANK; i++) begin
      row_index_hit[i] = (issue.row_cmd.bank == BANK_W'(i));
    end
  end

  // Track ranks in self-refresh, which owe nothing while there
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      self_refresh_q <= '0;
    end else begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (row_sre && row_rank_hit[r]) begin
          self_refresh_q[r] <= 1'b1;
        end else if (row_srx && row_rank_hit[r]) begin
          self_refresh_q[r] <= 1'b0;
        end
      end
    end
  end

  // Add owed intervals and take off issued refreshes, per rank and bank index
  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      for (int i = 0; i < NUM_BANK; i++) begin
        logic grow;
        logic shrink;
        grow = tick[r];
        shrink = row_rank_hit[r] && (row_refab || (row_refsb && row_index_hit[i]));
        debt_d[r][i] = debt_q[r][i];
        if (grow && !shrink && (debt_q[r][i] != DEBT_HIGH)) begin
          debt_d[r][i] = debt_q[r][i] + 1'b1;
        end else if (shrink && !grow && (debt_q[r][i] != DEBT_LOW)) begin
          debt_d[r][i] = debt_q[r][i] - 1'b1;
        end
        if (cleared[r]) begin
          debt_d[r][i] = '0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        for (int i = 0; i < NUM_BANK; i++) begin
          debt_q[r][i] <= '0;
        end
      end
    end else begin
      debt_q <= debt_d;
    end
  end

  // Mark bank indexes refreshed in this round and start a new round after the last
  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      visited_d[r] = visited_q[r];
      if (row_refsb && row_rank_hit[r]) begin
        visited_d[r] = visited_q[r] | row_index_hit;
      end
      if (visited_d[r] == '1 || cleared[r]) begin
        visited_d[r] = '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      visited_q <= '0;
    end else begin
      visited_q <= visited_d;
    end
  end

  // Register the all-bank requests from the largest and smallest new debt
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req.ref_due <= '0;
      req.ref_pullin <= '0;
      req.ref_force <= '0;
    end else begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        logic any_due;
        logic all_above_pullin;
        logic any_forced;
        any_due = 1'b0;
        all_above_pullin = 1'b1;
        any_forced = 1'b0;
        for (int i = 0; i < NUM_BANK; i++) begin
          any_due = any_due || (debt_d[r][i] >= DEBT_W'(1));
          all_above_pullin = all_above_pullin && (debt_d[r][i] > pullin_limit);
          any_forced = any_forced || (debt_d[r][i] >= postpone_limit);
        end
        req.ref_due[r] <= all_bank_run && populated[r] && any_due;
        req.ref_pullin[r] <= all_bank_run && populated[r] && (any_due || all_above_pullin);
        req.ref_force[r] <= all_bank_run && populated[r] && any_forced;
      end
    end
  end

  // Register the same-bank requests of the indexes the round has not reached
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req.sb_pullin <= '0;
      req.sb_force  <= '0;
    end else begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        for (int i = 0; i < NUM_BANK; i++) begin
          req.sb_pullin[r][i] <= same_bank_run && populated[r] && !visited_d[r][i]
              && (debt_d[r][i] > pullin_limit);
          req.sb_force[r][i] <= same_bank_run && populated[r] && !visited_d[r][i]
              && (debt_d[r][i] >= postpone_limit);
        end
      end
    end
  end

  // Decode activates and refresh management per bank
  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      for (int g = 0; g < NUM_BG; g++) begin
        bg_act[r][g] = row_act && row_rank_hit[r] && (issue.row_cmd.bg == BG_W'(g));
        for (int b = 0; b < NUM_BANK; b++) begin
          bank_act[r][g*NUM_BANK+b] = bg_act[r][g] && (issue.row_cmd.bank == BANK_W'(b));
          bank_manage[r][g*NUM_BANK+b] = row_rank_hit[r]
              && (row_rfmab || (row_rfmsb && (issue.row_cmd.bank == BANK_W'(b))));
        end
      end
    end
  end

  // Count activates per bank
  mdc_refresh_raa u_raa (
      .clk(clk),
      .rst_n(rst_n),
      .manage_threshold(cfg.raa_manage),
      .block_threshold(cfg.raa_block),
      .decrement(cfg.raa_decrement),
      .populated(populated),
      .act(bank_act),
      .manage(bank_manage),
      .rfm_req(req.rfm_req),
      .act_block(req.bank_act_block),
      .rank_block(req.rank_act_block),
      .index_block(req.index_act_block)
  );

  // Limit the activate rate per bank group
  mdc_refresh_limiter u_limiter (
      .clk(clk),
      .rst_n(rst_n),
      .run(cfg.enable),
      .freeze(freeze),
      .sub_cycles(cfg.hammer_sub_cycles),
      .limit(cfg.hammer_limit),
      .act(bg_act),
      .act_block(req.bg_act_block)
  );

endmodule
