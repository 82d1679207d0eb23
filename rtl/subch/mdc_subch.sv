// Sub-channel engine

module mdc_subch
  import mdc_pkg::*;
#(
    parameter int SUBCH_INDEX = 0
) (
    input logic clk,
    input logic rst_n,
    input sched_cfg_t sched_cfg,
    input timing_cyc_t tcyc,

    // Staged lines from the four ports
    mdc_admit_if.dst port0,
    mdc_admit_if.dst port1,
    mdc_admit_if.dst port2,
    mdc_admit_if.dst port3,

    // Decoded read lines to the ports
    mdc_rdret_if.src rdret,

    // Scheduler issue to the replay unit and the command stream back from it
    mdc_issue_if.src sched_issue,
    mdc_issue_if.dst dfi_issue,
    mdc_replay_if.subch replay,

    // Error manager
    mdc_err_if.subch err,

    // DFI of this sub-channel
    output logic [NUM_PHASES-1:0][3:0] dfi_cmd_kind,
    output logic [NUM_PHASES-1:0][RANK_W-1:0] dfi_cmd_rank,
    output logic [NUM_PHASES-1:0][BG_W-1:0] dfi_cmd_bg,
    output logic [NUM_PHASES-1:0][BANK_W-1:0] dfi_cmd_bank,
    output logic [NUM_PHASES-1:0][ROW_W-1:0] dfi_cmd_row,
    output logic [NUM_PHASES-1:0][DFI_COL_W-1:0] dfi_cmd_col,
    output logic [NUM_PHASES-1:0] dfi_cmd_ap,
    output logic [NUM_PHASES-1:0] dfi_cmd_mr_rcd,
    output logic [NUM_PHASES-1:0][7:0] dfi_cmd_mr_addr,
    output logic [NUM_PHASES-1:0][7:0] dfi_cmd_mr_data,
    output logic [NUM_PHASES-1:0] dfi_wrdata_en,
    output logic [NUM_PHASES-1:0][PHASE_DATA_W-1:0] dfi_wrdata,
    output logic [NUM_PHASES-1:0] dfi_rddata_en,
    input logic [NUM_PHASES-1:0] dfi_rddata_valid,
    input logic [NUM_PHASES-1:0][PHASE_DATA_W-1:0] dfi_rddata,

    output logic idle,

    // Power management and mode-register writes
    input logic [PD_IDLE_W-1:0] pd_idle,
    input logic [IDLE_COUNT_W-1:0] sr_idle,
    mdc_mrw_if.dst mrw,
    output power_state_e [NUM_RANKS-1:0] rank_state,
    output logic stopped,

    // Events for the performance counters
    output subch_events_t events
);

  mdc_admit_if scrub_if ();
  mdc_wdb_if wdb_if ();
  mdc_issue_if issue_if ();
  mdc_dpath_if dpath_if ();
  mdc_timing_if timing_if ();
  mdc_refresh_if refresh_if ();
  mdc_qadmit_if qadmit_if ();
  mdc_qsched_if qsched_if ();
  mdc_power_if power_if ();
  mdc_timing_if power_timing_if ();
  logic [1:0] freeze_after_q;
  logic held_after_q;
  logic replay_alert;
  logic power_gate;
  logic started_q;
  logic started;
  logic power_stopped;

  logic [NUM_RANKS-1:0] rank_idle;
  // Patrol scrubber
  mdc_scrub #(
      .SUBCH_INDEX(SUBCH_INDEX)
  ) u_scrub (
      .clk      (clk),
      .rst_n    (rst_n),
      .run      (sched_cfg.enable),
      .two_ranks(sched_cfg.two_ranks),
      .interval (err.scrub_interval),
      .promote  (err.scrub_promote),
      .row_last (err.scrub_row_last),
      .scrub    (scrub_if),
      .walk_done(err.walk_done)
  );

  // Keep the line address of each admitted line for the error log
  assign err.adm_valid = qadmit_if.valid;
  assign err.adm_qidx = qadmit_if.qidx;
  assign err.adm_line_addr = qadmit_if.line.line_addr;

  // Keep power commands out of a replay freeze
  // A power command that the scheduler takes while frozen is held until the
  // freeze ends, so the power engine sees no readiness until the held command
  // shows in the timing bits.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      freeze_after_q <= '0;
      held_after_q   <= 1'b0;
    end else begin
      freeze_after_q <= {freeze_after_q[0], replay.freeze};
      held_after_q   <= power_if.inject_held;
    end
  end

  // Stop the power unit in the ALERT cycle before the freeze too, so that no power command
  // reaches the scheduler in a frozen cycle and waits there while the unit moves on. A command
  // that the scheduler held issues in the second cycle after the thaw, so the unit also waits
  // for that cycle.
  assign replay_alert = replay.cmd_gate && !replay.failed;
  assign power_gate   = replay.freeze || replay_alert || freeze_after_q != '0 || held_after_q;

  // Note that scheduling has begun since reset, from its first cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started_q <= 1'b0;
    end else if (sched_cfg.enable) begin
      started_q <= 1'b1;
    end
  end

  assign started = started_q || sched_cfg.enable;

  // Report the stop only outside a replay freeze
  assign stopped = power_stopped && !power_gate;

  assign power_timing_if.bank_act_ok = power_gate ? '0 : timing_if.bank_act_ok;
  assign power_timing_if.bank_pre_ok = power_gate ? '0 : timing_if.bank_pre_ok;
  assign power_timing_if.bank_rd_ok = power_gate ? '0 : timing_if.bank_rd_ok;
  assign power_timing_if.bank_wr_ok = power_gate ? '0 : timing_if.bank_wr_ok;
  assign power_timing_if.bg_act_ok = power_gate ? '0 : timing_if.bg_act_ok;
  assign power_timing_if.bg_rd_ok = power_gate ? '0 : timing_if.bg_rd_ok;
  assign power_timing_if.bg_wr_ok = power_gate ? '0 : timing_if.bg_wr_ok;
  assign power_timing_if.rank_act_ok = power_gate ? '0 : timing_if.rank_act_ok;
  assign power_timing_if.rank_rd_ok = power_gate ? '0 : timing_if.rank_rd_ok;
  assign power_timing_if.rank_wr_ok = power_gate ? '0 : timing_if.rank_wr_ok;
  assign power_timing_if.rank_ref_ok = power_gate ? '0 : timing_if.rank_ref_ok;
  assign power_timing_if.rank_mrw_ok = power_gate ? '0 : timing_if.rank_mrw_ok;
  assign power_timing_if.rank_pd_ok = power_gate ? '0 : timing_if.rank_pd_ok;
  assign power_timing_if.rank_refsb_ok = power_gate ? '0 : timing_if.rank_refsb_ok;
  assign power_timing_if.rank_act_spaced_ok = power_gate ? '0 : timing_if.rank_act_spaced_ok;

  // Export the scheduler's issue to the replay unit
  assign sched_issue.col_valid = issue_if.col_valid;
  assign sched_issue.col_cmd = issue_if.col_cmd;
  assign sched_issue.col_tag = issue_if.col_tag;
  assign sched_issue.row_valid = issue_if.row_valid;
  assign sched_issue.row_cmd = issue_if.row_cmd;

  // Admission arbiter
  mdc_admit u_admit (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (sched_cfg),
      .port0(port0),
      .port1(port1),
      .port2(port2),
      .port3(port3),
      .scrub(scrub_if),
      .queue(qadmit_if)
  );

  // Transaction queue
  mdc_txq u_txq (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (sched_cfg),
      .wdb         (wdb_if),
      .issue       (issue_if),
      .dpath       (dpath_if),
      .wr_ack_valid(replay.wr_ack_valid),
      .wr_ack_qidx (replay.wr_ack_qidx),
      .idle        (idle),
      .rank_idle   (rank_idle),
      .verdict_loc (err.line_loc),
      .admit       (qadmit_if),
      .sched       (qsched_if)
  );

  // Scheduler
  mdc_sched u_sched (
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg    (sched_cfg),
      .tcyc   (tcyc),
      .timing (timing_if),
      .refresh(refresh_if),
      .issue  (issue_if),
      .queue  (qsched_if),
      .power  (power_if),
      .freeze_next(replay.freeze_next),
      .alert_next (replay.alert_next)
  );

  // Rank power states and mode-register writes
  mdc_power u_power (
      .clk         (clk),
      .rst_n       (rst_n),
      .scheduling  (sched_cfg.enable),
      .started     (started),
      .freeze      (replay.freeze),
      .two_ranks   (sched_cfg.two_ranks),
      .pd_idle     (pd_idle),
      .sr_idle     (sr_idle),
      .rank_idle   (rank_idle),
      .bank_is_open(qsched_if.bank_is_open),
      .timing      (power_timing_if),
      .refresh     (refresh_if),
      .issue       (issue_if),
      .mrw         (mrw),
      .power       (power_if),
      .rank_state  (rank_state),
      .stopped     (power_stopped)
  );

  // Performance events
  mdc_perf_probe u_perf_probe (
      .clk         (clk),
      .rst_n       (rst_n),
      .issue       (issue_if),
      .refresh     (refresh_if),
      .wrdata_en   (dfi_wrdata_en),
      .rddata_en   (dfi_rddata_en),
      .rank_state  (rank_state),
      .replay_start(replay.started),
      .events      (events)
  );

  // Timing engine
  mdc_timing u_timing (
      .clk   (clk),
      .rst_n (rst_n),
      .tcyc  (tcyc),
      .freeze(replay.freeze),
      .issue (issue_if),
      .ok    (timing_if)
  );

  // Refresh and row-hammer manager
  mdc_refresh u_refresh (
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg    (sched_cfg),
      .tcyc   (tcyc),
      .started(started),
      .freeze (replay.freeze),
      .issue  (issue_if),
      .req    (refresh_if)
  );

  // Write data buffer
  mdc_wdb u_wdb (
      .clk  (clk),
      .rst_n(rst_n),
      .wdb  (wdb_if)
  );

  // DFI data path
  mdc_dfi_subch u_dfi (
      .clk             (clk),
      .rst_n           (rst_n),
      .tcyc            (tcyc),
      .issue           (dfi_issue),
      .wdb             (wdb_if),
      .dpath           (dpath_if),
      .rdret           (rdret),
      .cmd_gate        (replay.cmd_gate),
      .failed          (replay.failed),
      .rollback_valid  (replay.rollback_valid),
      .rollback_depth  (replay.rollback_depth),
      .erase_valid     (err.erase_valid),
      .erase_device    (err.erase_device),
      .err_valid       (err.line_valid),
      .err_line        (err.line),
      .dfi_cmd_kind    (dfi_cmd_kind),
      .dfi_cmd_rank    (dfi_cmd_rank),
      .dfi_cmd_bg      (dfi_cmd_bg),
      .dfi_cmd_bank    (dfi_cmd_bank),
      .dfi_cmd_row     (dfi_cmd_row),
      .dfi_cmd_col     (dfi_cmd_col),
      .dfi_cmd_ap      (dfi_cmd_ap),
      .dfi_cmd_mr_rcd  (dfi_cmd_mr_rcd),
      .dfi_cmd_mr_addr (dfi_cmd_mr_addr),
      .dfi_cmd_mr_data (dfi_cmd_mr_data),
      .dfi_wrdata_en   (dfi_wrdata_en),
      .dfi_wrdata      (dfi_wrdata),
      .dfi_rddata_en   (dfi_rddata_en),
      .dfi_rddata_valid(dfi_rddata_valid),
      .dfi_rddata      (dfi_rddata)
  );

endmodule
