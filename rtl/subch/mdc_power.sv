// Rank power states and mode-register writes of one sub-channel

module mdc_power
  import mdc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic scheduling,
    input logic started,
    input logic freeze,
    input logic two_ranks,
    input logic [PD_IDLE_W-1:0] pd_idle,
    input logic [IDLE_COUNT_W-1:0] sr_idle,
    input logic [NUM_RANKS-1:0] rank_idle,
    input logic [NUM_BANKS_TOTAL-1:0] bank_is_open,
    mdc_timing_if.sched timing,
    mdc_refresh_if.sched refresh,
    mdc_issue_if.dst issue,
    mdc_mrw_if.dst mrw,
    mdc_power_if.unit power,
    output power_state_e [NUM_RANKS-1:0] rank_state,
    output logic stopped
);

  // Cycles from the hold to the last scheduler command of the rank and its timing
  localparam int DRAIN_CYCLES = 3;
  // Cycles from an injected command until the timing bits reflect it
  localparam int SETTLE_CYCLES = 3;
  localparam int WAIT_W = 2;

  typedef enum logic [1:0] {
    ENGINE_IDLE,
    ENGINE_DRAIN,
    ENGINE_STEP,
    ENGINE_SETTLE
  } engine_e;

  typedef enum logic [1:0] {
    JOB_EXIT,
    JOB_ENTER_PD,
    JOB_ENTER_SR,
    JOB_MRW
  } job_e;

  // Idle counts and wishes per rank
  logic [NUM_RANKS-1:0][IDLE_COUNT_W-1:0] count_q;
  logic [NUM_RANKS-1:0] populated;
  logic [NUM_RANKS-1:0] mrw_wait;
  logic mrw_absent;
  logic [NUM_RANKS-1:0] requested;
  logic [NUM_RANKS-1:0] owes;
  logic [NUM_RANKS-1:0] urgent;
  logic [NUM_RANKS-1:0] target_pd_q;
  logic [NUM_RANKS-1:0] target_sr_q;
  logic [NUM_RANKS-1:0] want_pd_q;
  logic [NUM_RANKS-1:0] want_sr_q;
  logic [NUM_RANKS-1:0] exit_q;
  logic [NUM_RANKS-1:0] deepen_q;
  logic [NUM_RANKS-1:0] enter_q;

  // Rank state as the engine sees it
  power_state_e [NUM_RANKS-1:0] state_q;
  logic [NUM_RANKS-1:0] hold_q;

  // Stop into self-refresh while disabled
  logic park;
  logic parking;
  logic parked;
  logic stopped_q;

  // Engine
  engine_e engine_q;
  job_e job_q;
  logic [RANK_W-1:0] job_rank_q;
  logic [WAIT_W-1:0] wait_q;
  logic mrw_issued_q;
  logic inject_valid_q;
  dfi_cmd_t inject_cmd_q;
  logic mrw_done_q;
  logic pause_q;

  // Choice of the idle engine
  logic start;
  job_e start_job;
  logic [RANK_W-1:0] start_rank;

  // Step of the running job
  power_state_e job_state;
  power_state_e job_goal;
  logic job_open;
  logic other_exit;
  logic job_wanted;
  logic mrw_withdrawn;
  logic step_finish;
  logic step_release;
  logic step_issue;
  dfi_cmd_t step_cmd;

  assign populated = {two_ranks, 1'b1};
  assign park = started && !scheduling;
  assign parking = park && !stopped_q;

  // Find requests and owed work per rank
  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      mrw_wait[r] = mrw.valid && (int'(mrw.rank) == r);
      requested[r] = !rank_idle[r] || mrw_wait[r];
      urgent[r] = refresh.ref_force[r] || (refresh.sb_force[r] != '0)
          || (refresh.bank_act_block[r] != '0);
      // Same-bank mode wakes a rank only for a forced refresh, because it has no due flag
      owes[r] = urgent[r] || refresh.ref_due[r] || (refresh.rfm_req[r] != '0);
    end
  end

  // Count idle cycles per rank
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (!scheduling || !populated[r] || requested[r]) begin
          count_q[r] <= '0;
        end else if (count_q[r] != '1) begin
          count_q[r] <= count_q[r] + 1'b1;
        end
      end
    end
  end

  // Register the target state of each rank
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      target_pd_q <= '0;
      target_sr_q <= '0;
    end else begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        target_sr_q[r] <= (sr_idle != '0) && (count_q[r] >= sr_idle);
        target_pd_q[r] <= (pd_idle != '0) && (count_q[r] >= IDLE_COUNT_W'(pd_idle));
      end
    end
  end

  // Register what each rank wants next
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      want_pd_q <= '0;
      want_sr_q <= '0;
      exit_q <= '0;
      deepen_q <= '0;
      enter_q <= '0;
    end else begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        logic quiet;
        logic want_pd;
        logic want_sr;
        quiet = scheduling && populated[r] && !requested[r] && !owes[r];
        // A stopping block sends every rank to self-refresh once nothing is forced on it and its
        // run-time write has issued
        want_sr = (quiet && target_sr_q[r])
            || (parking && populated[r] && !urgent[r] && !mrw.owed[r]);
        want_pd = quiet && target_pd_q[r] && !target_sr_q[r];
        want_pd_q[r] <= want_pd;
        want_sr_q[r] <= want_sr;
        unique case (state_q[r])
          POWER_DOWN: begin
            exit_q[r]   <= populated[r] && !want_pd && !want_sr;
            deepen_q[r] <= want_sr;
            enter_q[r]  <= 1'b0;
          end
          // A rank that a stop parked and a GEOMETRY write then removed stays in self-refresh
          POWER_SELF_REFRESH: begin
            exit_q[r]   <= scheduling && populated[r] && (requested[r] || !target_sr_q[r]);
            deepen_q[r] <= 1'b0;
            enter_q[r]  <= 1'b0;
          end
          default: begin
            exit_q[r]   <= 1'b0;
            deepen_q[r] <= 1'b0;
            enter_q[r]  <= (want_pd || want_sr) && !hold_q[r];
          end
        endcase
      end
    end
  end

  // Answer a list write to an absent rank without a command
  assign mrw_absent = mrw.valid && !mrw_done_q && !populated[mrw.rank];

  // Pick the next job: exits, then mode-register writes, then entries
  always_comb begin
    start = 1'b0;
    start_job = JOB_EXIT;
    start_rank = '0;
    for (int r = NUM_RANKS - 1; r >= 0; r--) begin
      if ((scheduling || parking) && enter_q[r]) begin
        start = 1'b1;
        start_job = want_sr_q[r] ? JOB_ENTER_SR : JOB_ENTER_PD;
        start_rank = RANK_W'(r);
      end
    end
    for (int r = NUM_RANKS - 1; r >= 0; r--) begin
      if ((scheduling || parking) && deepen_q[r]) begin
        start = 1'b1;
        start_job = JOB_ENTER_SR;
        start_rank = RANK_W'(r);
      end
    end
    if (mrw.valid && !mrw_done_q && populated[mrw.rank]) begin
      start = 1'b1;
      start_job = JOB_MRW;
      start_rank = mrw.rank;
    end
    for (int r = NUM_RANKS - 1; r >= 0; r--) begin
      if ((scheduling || parking) && exit_q[r]) begin
        start = 1'b1;
        start_job = JOB_EXIT;
        start_rank = RANK_W'(r);
      end
    end
  end

  // Work out the next step of the running job
  always_comb begin
    job_state  = state_q[job_rank_q];
    job_open   = bank_is_open[job_rank_q*BANKS_PER_RANK+:BANKS_PER_RANK] != '0;
    other_exit = (exit_q & ~(NUM_RANKS'(1) << job_rank_q)) != '0;
    unique case (job_q)
      JOB_ENTER_PD: job_goal = POWER_DOWN;
      JOB_ENTER_SR: job_goal = POWER_SELF_REFRESH;
      default: job_goal = POWER_ACTIVE;
    endcase
    unique case (job_q)
      JOB_ENTER_PD: job_wanted = want_pd_q[job_rank_q];
      JOB_ENTER_SR: job_wanted = want_sr_q[job_rank_q];
      default: job_wanted = 1'b1;
    endcase

    step_finish = 1'b0;
    step_release = 1'b0;
    step_issue = 1'b0;
    step_cmd = '0;
    step_cmd.rank = job_rank_q;
    mrw_withdrawn = job_q == JOB_MRW && !mrw_issued_q && !mrw.valid;
    if (mrw_withdrawn) begin
      // Give up a list write that a disable took back
      step_finish  = 1'b1;
      step_release = 1'b1;
    end else if (job_state == job_goal && job_q != JOB_MRW) begin
      step_finish  = 1'b1;
      step_release = job_q == JOB_EXIT;
    end else if (job_state != POWER_ACTIVE) begin
      step_cmd.kind = job_state == POWER_DOWN ? CMD_PDX : CMD_SRX;
      step_issue = timing.rank_pd_ok[job_rank_q];
    end else if (!job_wanted) begin
      // Give up an entry that a request or a refresh overtook
      step_finish  = 1'b1;
      step_release = 1'b1;
    end else if (job_q == JOB_MRW && mrw_issued_q) begin
      step_finish  = 1'b1;
      step_release = 1'b1;
    end else if (job_open) begin
      step_cmd.kind = CMD_PREAB;
      step_issue = timing.bank_pre_ok[job_rank_q] == '1;
    end else if (job_q == JOB_MRW) begin
      step_cmd.kind = CMD_MRW;
      step_cmd.mr_rcd = mrw.rcd;
      step_cmd.mr_addr = mrw.addr;
      step_cmd.mr_data = mrw.data;
      step_issue = timing.rank_mrw_ok[job_rank_q] && timing.rank_ref_ok[job_rank_q];
    end else begin
      step_cmd.kind = job_q == JOB_ENTER_SR ? CMD_SRE : CMD_PDE;
      step_issue = timing.rank_ref_ok[job_rank_q] && timing.rank_pd_ok[job_rank_q];
    end

    // Step aside for an exit of the other rank while waiting on timing, because an entry
    // or a mode-register write can wait a whole refresh cycle and the exit must not.
    if (other_exit && job_q != JOB_EXIT && job_state == POWER_ACTIVE && !step_finish
        && !step_issue) begin
      step_finish  = 1'b1;
      step_release = 1'b1;
    end
  end

  // Pause the wait counts while a replay holds the scheduler
  // A command raised just before or during a freeze is kept by the scheduler and reaches the
  // DRAM only after the thaw, so its settle time must not run until then.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pause_q <= 1'b0;
    end else begin
      pause_q <= freeze || power.inject_held;
    end
  end

  // Run the engine
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      engine_q <= ENGINE_IDLE;
      job_q <= JOB_EXIT;
      job_rank_q <= '0;
      wait_q <= '0;
      mrw_issued_q <= 1'b0;
      hold_q <= '0;
      state_q <= {NUM_RANKS{POWER_ACTIVE}};
      inject_valid_q <= 1'b0;
      inject_cmd_q <= '0;
      mrw_done_q <= 1'b0;
    end else begin
      inject_valid_q <= 1'b0;
      mrw_done_q <= 1'b0;
      unique case (engine_q)
        ENGINE_IDLE: begin
          if (start) begin
            job_q <= start_job;
            job_rank_q <= start_rank;
            mrw_issued_q <= 1'b0;
            hold_q[start_rank] <= 1'b1;
            if (hold_q[start_rank]) begin
              engine_q <= ENGINE_STEP;
            end else begin
              engine_q <= ENGINE_DRAIN;
              wait_q   <= WAIT_W'(DRAIN_CYCLES - 1);
            end
          end else if (mrw_absent) begin
            mrw_done_q <= 1'b1;
          end
        end
        ENGINE_DRAIN, ENGINE_SETTLE: begin
          if (!pause_q) begin
            if (wait_q == '0) begin
              engine_q <= ENGINE_STEP;
            end else begin
              wait_q <= wait_q - 1'b1;
            end
          end
        end
        default: begin
          if (step_finish) begin
            engine_q <= ENGINE_IDLE;
            if (step_release) begin
              hold_q[job_rank_q] <= 1'b0;
            end
          end else if (step_issue) begin
            engine_q <= ENGINE_SETTLE;
            wait_q <= WAIT_W'(SETTLE_CYCLES - 1);
            inject_valid_q <= 1'b1;
            inject_cmd_q <= step_cmd;
            unique case (step_cmd.kind)
              CMD_PDE: state_q[job_rank_q] <= POWER_DOWN;
              CMD_SRE: state_q[job_rank_q] <= POWER_SELF_REFRESH;
              CMD_PDX, CMD_SRX: state_q[job_rank_q] <= POWER_ACTIVE;
              CMD_MRW: begin
                mrw_issued_q <= 1'b1;
                mrw_done_q   <= 1'b1;
              end
              default: ;
            endcase
          end
        end
      endcase
    end
  end

  // Note when every populated rank has reached self-refresh after a stop
  always_comb begin
    parked = park && engine_q == ENGINE_IDLE && !start && !mrw.valid;
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (populated[r] && state_q[r] != POWER_SELF_REFRESH) begin
        parked = 1'b0;
      end
    end
  end

  // Start no further job until scheduling resumes, because the registers may change
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stopped_q <= 1'b0;
    end else if (!park) begin
      stopped_q <= 1'b0;
    end else if (parked) begin
      stopped_q <= 1'b1;
    end
  end

  assign stopped = !started || parked || stopped_q;
  assign power.parking = parking;
  assign power.rank_hold = hold_q;
  assign power.inject_valid = inject_valid_q;
  assign power.inject_cmd = inject_cmd_q;
  assign mrw.done = mrw_done_q;

  // Follow the issued power commands for status and counters
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rank_state <= {NUM_RANKS{POWER_ACTIVE}};
    end else if (issue.row_valid) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (int'(issue.row_cmd.rank) == r) begin
          unique case (issue.row_cmd.kind)
            CMD_PDE: rank_state[r] <= POWER_DOWN;
            CMD_SRE: rank_state[r] <= POWER_SELF_REFRESH;
            CMD_PDX, CMD_SRX: rank_state[r] <= POWER_ACTIVE;
            default: ;
          endcase
        end
      end
    end
  end

endmodule
