// Issue bound of the oldest starved request

module mdc_sched_progress_sva
  import mdc_pkg::*;
  import mdc_sva_pkg::*;
#(
    parameter int DEBT_W = 6
) (
    input logic clk,
    input logic rst_n,
    // Only the age cap, rank, batching, refresh and row-hammer fields are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input sched_cfg_t cfg,
    input timing_cyc_t tcyc,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic freeze,
    input logic alert,
    input logic sched_freeze,
    input logic sched_alert,
    input logic [PD_IDLE_W-1:0] pd_idle,
    input logic [IDLE_COUNT_W-1:0] sr_idle,
    input logic adm_valid,
    input logic [QIDX_W-1:0] adm_idx,
    input logic col_valid,
    input logic [QIDX_W-1:0] col_idx,
    input logic row_valid,
    input logic dec_valid,
    input logic [QIDX_W-1:0] dec_idx,
    input line_action_e dec_action,
    input logic ack_valid,
    input logic [QIDX_W-1:0] ack_idx,
    input logic out_valid,
    input logic [QIDX_W-1:0] out_idx,
    input logic [QDEPTH-1:0] rmw_read,
    input logic merge_free,

    // Starved requests that wait for their column command
    input logic [QDEPTH-1:0] col_read,
    input logic [QDEPTH-1:0] col_write,
    input logic [QDEPTH-1:0] starved,

    // Refresh, row-hammer and power work that may hold the command bus
    input logic [NUM_RANKS-1:0] ref_force,
    input logic [NUM_RANKS-1:0][NUM_BANK-1:0] sb_force,
    input logic [NUM_RANKS-1:0][BANKS_PER_RANK-1:0] bank_act_block,
    input logic [NUM_RANKS-1:0][NUM_BG-1:0] bg_act_block,
    input logic [NUM_RANKS-1:0] rank_hold,

    // Refresh debts and self-refresh of the ranks
    input logic [NUM_RANKS-1:0] self_refresh,
    input logic signed [DEBT_W-1:0] debt[NUM_RANKS][NUM_BANK]
);

  localparam int WAIT_W = BOUND_W;
  localparam int AGE_W = 16;
  localparam logic [WAIT_W-1:0] WAIT_MAX = '1;

  logic [QDEPTH-1:0] held;
  logic [QDEPTH-1:0] issued_q;
  logic [QDEPTH-1:0][QDEPTH-1:0] ahead_q;
  logic [QDEPTH-1:0][AGE_W-1:0] age_q;
  logic [QDEPTH-1:0][WAIT_W-1:0] wait_q;
  logic [QDEPTH-1:0] free_now;
  logic [QDEPTH-1:0] past_cap;
  logic [QDEPTH-1:0] pressed;
  logic [QDEPTH-1:0] counted;
  logic [QDEPTH-1:0] starved_waiting;
  logic [WAIT_W-1:0] stall_q;
  logic [WAIT_W-1:0] stall_bound;
  logic busy;
  logic [WAIT_W-1:0] bound;
  logic hold;
  logic [3:0] postpone_max_q;
  logic signed [DEBT_W-1:0] postpone_limit;
  logic [NUM_RANKS-1:0] populated;
  logic [NUM_RANKS-1:0] owing;
  logic [NUM_RANKS-1:0] lowered_q;
  logic catching_up;
  logic [QDEPTH-1:0] excused_q;
  logic [QDEPTH-1:0] excused;

  // Check the scheduler's copies of the freeze and the ALERT gate
  // The scheduler loads them from the replay unit's next values, and the waits below count by
  // the replay unit's own freeze.
  a_replay_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_freeze == freeze && sched_alert == alert)
  else $error("scheduler's freeze or ALERT gate copy differs from the replay unit's");

  // Compute the bounds from the programmed registers
  assign bound = starved_issue_bound(cfg, tcyc);
  assign stall_bound = starved_stall_bound(cfg, tcyc);

  // Hold the count while the block is off, in power management or in a replay
  assign hold = !cfg.enable || pd_idle != '0 || sr_idle != '0 || freeze;

  mdc_sva_entry_track u_track (
      .clk(clk),
      .rst_n(rst_n),
      .adm_valid(adm_valid),
      .adm_idx(adm_idx),
      .dec_valid(dec_valid),
      .dec_idx(dec_idx),
      .dec_action(dec_action),
      .ack_valid(ack_valid),
      .ack_idx(ack_idx),
      .out_valid(out_valid),
      .out_idx(out_idx),
      .held(held),
      .free_now(free_now)
  );

  // Find the oldest held entry once it is past the age cap and waits for its column command
  always_comb begin
    for (int entry = 0; entry < QDEPTH; entry++) begin
      past_cap[entry] = held[entry] && !issued_q[entry] && age_q[entry] >= cfg.age_cap;
      pressed[entry]  = past_cap[entry] && (ahead_q[entry] & held) == '0;
    end
  end

  // Exclude cycles in which a read-modify-write read finds every merge line held
  assign counted = pressed & ~(merge_free ? '0 : rmw_read);

  // Age every entry and count the wait of the oldest
  // Cycles in which a read-modify-write read finds every merge line held are not counted,
  // because that wait depends on the data path and not on the scheduler.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued_q <= '0;
      ahead_q <= '0;
      age_q <= '0;
      wait_q <= '0;
    end else begin
      for (int entry = 0; entry < QDEPTH; entry++) begin
        if (age_q[entry] != '1) begin
          age_q[entry] <= age_q[entry] + 1'b1;
        end
        if (!hold && counted[entry] && wait_q[entry] != WAIT_MAX) begin
          wait_q[entry] <= wait_q[entry] + 1'b1;
        end
        if (col_valid && col_idx == QIDX_W'(entry)) begin
          issued_q[entry] <= 1'b1;
        end

        // Forget freed entries, so that a younger entry in their index is not taken as older
        ahead_q[entry] <= ahead_q[entry] & ~free_now;

        if (adm_valid && adm_idx == QIDX_W'(entry)) begin
          issued_q[entry] <= 1'b0;
          ahead_q[entry] <= held & ~free_now;
          age_q[entry] <= '0;
          wait_q[entry] <= '0;
        end
      end
    end
  end

  // Find refresh, row-hammer and power work that may hold the bus
  assign busy = ref_force != '0 || sb_force != '0 || bank_act_block != '0 || bg_act_block != '0
      || rank_hold != '0;
  assign starved_waiting = (col_read | col_write) & starved & ~(merge_free ? '0 : rmw_read);

  // Count cycles without any command while a starved request waits
  // A batch may keep the bus from such a request for up to CYCLES_MAX, but only while it
  // issues commands. A silent bus longer than the timing rules, one refresh and one
  // self-refresh exit after a stop explain is a stall of the scheduler.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stall_q <= '0;
    end else if (hold || busy || starved_waiting == '0 || col_valid || row_valid) begin
      stall_q <= '0;
    end else if (stall_q != WAIT_MAX) begin
      stall_q <= stall_q + 1'b1;
    end
  end

  // Find the ranks that owe a refresh at or above POSTPONE_MAX
  assign postpone_limit = DEBT_W'(cfg.ref_postpone_max);

  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      populated[r] = r == 0 || cfg.two_ranks;
      owing[r] = 1'b0;
      for (int i = 0; i < NUM_BANK; i++) begin
        owing[r] = owing[r] || debt[r][i] >= postpone_limit;
      end
    end
  end

  // Mark the ranks left owing forced refreshes by a stop that lowered POSTPONE_MAX
  // A rank is marked when POSTPONE_MAX falls while it is in self-refresh and one of its debts is
  // at or above the new value, and the mark stays until every debt of the rank is below it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      postpone_max_q <= '0;
      lowered_q <= '0;
    end else begin
      postpone_max_q <= cfg.ref_postpone_max;
      for (int r = 0; r < NUM_RANKS; r++) begin
        lowered_q[r] <= owing[r] && (lowered_q[r]
            || (self_refresh[r] && cfg.ref_postpone_max < postpone_max_q));
      end
    end
  end

  assign catching_up = cfg.refresh_enable && (lowered_q & populated) != '0;

  // Excuse from W every request past the age cap that waits while a marked rank catches up
  // Refresh does not hold such a wait to W, because the marked ranks can force many refreshes
  // back to back after their SRX.
  assign excused = excused_q | (catching_up ? past_cap : '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      excused_q <= '0;
    end else begin
      for (int entry = 0; entry < QDEPTH; entry++) begin
        if (adm_valid && adm_idx == QIDX_W'(entry)) begin
          excused_q[entry] <= 1'b0;
        end else if (excused[entry]) begin
          excused_q[entry] <= 1'b1;
        end
      end
    end
  end

  // Check the bounds
  a_starved_served :
  assert property (@(posedge clk) disable iff (!rst_n) stall_q <= stall_bound)
  else
    $error(
        "no command for %0d cycles while a starved request waits, bound %0d", stall_q, stall_bound
    );

  for (genvar entry = 0; entry < QDEPTH; entry++) begin : g_entry
    a_starved_issues :
    assert property (@(posedge clk) disable iff (!rst_n) excused[entry] || wait_q[entry] <= bound)
    else
      $error("oldest request waited %0d cycles past the age cap, bound %0d", wait_q[entry], bound);
  end

endmodule

bind mdc_subch mdc_sched_progress_sva u_sched_progress_sva (
    .clk(clk),
    .rst_n(rst_n),
    .cfg(sched_cfg),
    .tcyc(tcyc),
    .freeze(replay.freeze),
    .alert(replay_alert),
    .sched_freeze(u_sched.freeze_q),
    .sched_alert(u_sched.alert_q),
    .pd_idle(pd_idle),
    .sr_idle(sr_idle),
    .adm_valid(qadmit_if.valid),
    .adm_idx(qadmit_if.qidx),
    .col_valid(issue_if.col_valid),
    .col_idx(issue_if.col_tag.qidx),
    .row_valid(issue_if.row_valid),
    .dec_valid(dpath_if.dec_valid),
    .dec_idx(dpath_if.dec_tag.qidx),
    .dec_action(dpath_if.dec_action),
    .ack_valid(replay.wr_ack_valid),
    .ack_idx(replay.wr_ack_qidx),
    .out_valid(dpath_if.wr_out_valid),
    .out_idx(dpath_if.wr_out_qidx),
    .rmw_read(qsched_if.rmw_read),
    .merge_free(qsched_if.merge_free_next),
    .col_read(qsched_if.col_read),
    .col_write(qsched_if.col_write),
    .starved(qsched_if.starved),
    .ref_force(refresh_if.ref_force),
    .sb_force(refresh_if.sb_force),
    .bank_act_block(refresh_if.bank_act_block),
    .bg_act_block(refresh_if.bg_act_block),
    .rank_hold(power_if.rank_hold),
    .self_refresh(u_refresh.self_refresh_q),
    .debt(u_refresh.debt_q)
);
