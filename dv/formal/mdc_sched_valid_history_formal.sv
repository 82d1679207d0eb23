// Scheduler registered valids equivalence top

module mdc_sched_valid_history_formal
  import mdc_pkg::*;
#(
    parameter int EXPECT_QDEPTH = 4
) (
    input logic clk,
    input logic rst_n,
    input sched_cfg_t cfg,
    input timing_cyc_t tcyc,
    input logic freeze_next,
    input logic alert_next,

    // Queue state
    input logic [QDEPTH-1:0] queued,
    input logic [QDEPTH-1:0] col_read,
    input logic [QDEPTH-1:0] col_write,
    input logic [QDEPTH-1:0] rmw_read,
    input logic [QDEPTH-1:0] hazard_clear,
    input logic [QDEPTH-1:0] row_hit,
    input logic [QDEPTH-1:0] bank_open,
    input logic [QDEPTH-1:0] starved,
    input logic [QDEPTH-1:0] urgent,
    input logic [QDEPTH-1:0][QDEPTH-1:0] older,
    input logic [QDEPTH-1:0][RANK_W-1:0] rank,
    input logic [QDEPTH-1:0][BG_W-1:0] bg,
    input logic [QDEPTH-1:0][BANK_W-1:0] bank,
    input logic [QDEPTH-1:0][ROW_W-1:0] row,
    input logic [QDEPTH-1:0][COL_W-1:0] col,
    input logic [QDEPTH-1:0][PORT_W-1:0] port,
    input logic [QDEPTH-1:0][ROB_IDX_W-1:0] slot,
    input tag_kind_e [QDEPTH-1:0] tag_kind,
    input logic [QDEPTH-1:0] merge,
    input logic [QDEPTH-1:0][MERGE_IDX_W-1:0] merge_idx,
    input logic [QDEPTH-1:0] retry,
    input logic [NUM_BANKS_TOTAL-1:0] bank_is_open,
    input logic [NUM_BANKS_TOTAL-1:0] bank_read_hits,
    input logic [NUM_BANKS_TOTAL-1:0] bank_write_hits,
    input logic [NUM_BANKS_TOTAL-1:0] bank_hit_shared,
    input logic [NUM_BANKS_TOTAL-1:0] bank_force_read,
    input logic [NUM_BANKS_TOTAL-1:0] bank_force_write,
    input logic [QIDX_W:0] write_ready_count,
    input logic read_waiting,
    input logic read_pressing,
    input logic write_pressing,
    input logic merge_pressing,
    input logic merge_free_next,
    input logic [MERGE_IDX_W-1:0] merge_free_idx,
    input logic new_valid,
    input logic [RANK_W-1:0] new_rank,
    input logic [BG_W-1:0] new_bg,
    input logic [BANK_W-1:0] new_bank,
    input logic [ROW_W-1:0] new_row,
    input logic [NUM_RANKS-1:0] rank_idle,

    // Timing readiness
    input logic [NUM_RANKS-1:0][BANKS_PER_RANK-1:0] bank_act_ok,
    input logic [NUM_RANKS-1:0][BANKS_PER_RANK-1:0] bank_pre_ok,
    input logic [NUM_RANKS-1:0][BANKS_PER_RANK-1:0] bank_rd_ok,
    input logic [NUM_RANKS-1:0][BANKS_PER_RANK-1:0] bank_wr_ok,
    input logic [NUM_RANKS-1:0][NUM_BG-1:0] bg_act_ok,
    input logic [NUM_RANKS-1:0][NUM_BG-1:0] bg_rd_ok,
    input logic [NUM_RANKS-1:0][NUM_BG-1:0] bg_wr_ok,
    input logic [NUM_RANKS-1:0] rank_act_ok,
    input logic [NUM_RANKS-1:0] rank_rd_ok,
    input logic [NUM_RANKS-1:0] rank_wr_ok,
    input logic [NUM_RANKS-1:0] rank_ref_ok,
    input logic [NUM_RANKS-1:0] rank_mrw_ok,
    input logic [NUM_RANKS-1:0] rank_pd_ok,
    input logic [NUM_RANKS-1:0] rank_refsb_ok,
    input logic [NUM_RANKS-1:0] rank_act_spaced_ok,

    // Refresh and row-hammer requests
    input logic [NUM_RANKS-1:0] ref_due,
    input logic [NUM_RANKS-1:0] ref_pullin,
    input logic [NUM_RANKS-1:0] ref_force,
    input logic [NUM_RANKS-1:0][NUM_BANK-1:0] sb_pullin,
    input logic [NUM_RANKS-1:0][NUM_BANK-1:0] sb_force,
    input logic [NUM_RANKS-1:0][BANKS_PER_RANK-1:0] rfm_req,
    input logic [NUM_RANKS-1:0][BANKS_PER_RANK-1:0] bank_act_block,
    input logic [NUM_RANKS-1:0][NUM_BG-1:0] bg_act_block,
    input logic [NUM_RANKS-1:0] rank_act_block,
    input logic [NUM_RANKS-1:0][NUM_BANK-1:0] index_act_block,

    // Power unit
    input logic [NUM_RANKS-1:0] rank_hold,
    input logic inject_valid,
    input dfi_cmd_t inject_cmd,
    input logic parking
);

  mdc_qsched_if queue ();
  mdc_timing_if timing ();
  mdc_refresh_if refresh ();
  mdc_power_if power ();
  mdc_power_if power_old ();
  mdc_issue_if issue ();
  mdc_issue_if issue_old ();

  if (QDEPTH != EXPECT_QDEPTH) begin : g_size
    $error("queue depth is %0d, expected %0d", QDEPTH, EXPECT_QDEPTH);
  end

  // Drive the queue interface, which both schedulers share
  assign queue.queued = queued;
  assign queue.col_read = col_read;
  assign queue.col_write = col_write;
  assign queue.rmw_read = rmw_read;
  assign queue.hazard_clear = hazard_clear;
  assign queue.row_hit = row_hit;
  assign queue.bank_open = bank_open;
  assign queue.starved = starved;
  assign queue.urgent = urgent;
  assign queue.older = older;
  assign queue.rank = rank;
  assign queue.bg = bg;
  assign queue.bank = bank;
  assign queue.row = row;
  assign queue.col = col;
  assign queue.port = port;
  assign queue.slot = slot;
  assign queue.tag_kind = tag_kind;
  assign queue.merge = merge;
  assign queue.merge_idx = merge_idx;
  assign queue.retry = retry;
  assign queue.bank_is_open = bank_is_open;
  assign queue.bank_read_hits = bank_read_hits;
  assign queue.bank_write_hits = bank_write_hits;
  assign queue.bank_hit_shared = bank_hit_shared;
  assign queue.bank_force_read = bank_force_read;
  assign queue.bank_force_write = bank_force_write;
  assign queue.write_ready_count = write_ready_count;
  assign queue.read_waiting = read_waiting;
  assign queue.read_pressing = read_pressing;
  assign queue.write_pressing = write_pressing;
  assign queue.merge_pressing = merge_pressing;
  assign queue.merge_free_next = merge_free_next;
  assign queue.merge_free_idx = merge_free_idx;
  assign queue.new_valid = new_valid;
  assign queue.new_rank = new_rank;
  assign queue.new_bg = new_bg;
  assign queue.new_bank = new_bank;
  assign queue.new_row = new_row;
  assign queue.rank_idle = rank_idle;

  // Decode each entry's masks from its fields, as the queue writes them together
  for (genvar entry = 0; entry < QDEPTH; entry++) begin : g_decode
    assign queue.bank_hot[entry]  = NUM_BANKS_TOTAL'(1) << {rank[entry], bg[entry], bank[entry]};
    assign queue.group_hot[entry] = (NUM_RANKS * NUM_BG)'(1) << {rank[entry], bg[entry]};
    assign queue.rank_hot[entry]  = NUM_RANKS'(1) << rank[entry];
  end

  // Drive timing, refresh and power alike for both
  assign timing.bank_act_ok = bank_act_ok;
  assign timing.bank_pre_ok = bank_pre_ok;
  assign timing.bank_rd_ok = bank_rd_ok;
  assign timing.bank_wr_ok = bank_wr_ok;
  assign timing.bg_act_ok = bg_act_ok;
  assign timing.bg_rd_ok = bg_rd_ok;
  assign timing.bg_wr_ok = bg_wr_ok;
  assign timing.rank_act_ok = rank_act_ok;
  assign timing.rank_rd_ok = rank_rd_ok;
  assign timing.rank_wr_ok = rank_wr_ok;
  assign timing.rank_ref_ok = rank_ref_ok;
  assign timing.rank_mrw_ok = rank_mrw_ok;
  assign timing.rank_pd_ok = rank_pd_ok;
  assign timing.rank_refsb_ok = rank_refsb_ok;
  assign timing.rank_act_spaced_ok = rank_act_spaced_ok;

  assign refresh.ref_due = ref_due;
  assign refresh.ref_pullin = ref_pullin;
  assign refresh.ref_force = ref_force;
  assign refresh.sb_pullin = sb_pullin;
  assign refresh.sb_force = sb_force;
  assign refresh.rfm_req = rfm_req;
  assign refresh.bank_act_block = bank_act_block;
  assign refresh.bg_act_block = bg_act_block;
  assign refresh.rank_act_block = rank_act_block;
  assign refresh.index_act_block = index_act_block;

  assign power.rank_hold = rank_hold;
  assign power.inject_valid = inject_valid;
  assign power.inject_cmd = inject_cmd;
  assign power.parking = parking;
  assign power_old.rank_hold = rank_hold;
  assign power_old.inject_valid = inject_valid;
  assign power_old.inject_cmd = inject_cmd;
  assign power_old.parking = parking;

  // Register the next freeze and ALERT gate for the earlier scheduler, as the replay unit did
  logic freeze;
  logic alert;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      freeze <= 1'b0;
      alert  <= 1'b0;
    end else begin
      freeze <= freeze_next;
      alert  <= alert_next;
    end
  end

  mdc_sched u_release (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .tcyc(tcyc),
      .timing(timing),
      .refresh(refresh),
      .issue(issue),
      .queue(queue),
      .power(power),
      .freeze_next(freeze_next),
      .alert_next(alert_next)
  );

  mdc_sched_old u_earlier (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .tcyc(tcyc),
      .timing(timing),
      .refresh(refresh),
      .issue(issue_old),
      .queue(queue),
      .power(power_old),
      .freeze(freeze),
      .alert(alert)
  );

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  // Start in reset and keep the age matrix a strict total order over every index
  // The pickers order class bits registered a cycle earlier, some of entries freed since, so an
  // order of the queued entries alone would let two of them win together. The queue's own order
  // covers every index, because it keeps one flop per pair and makes each admission the youngest.
  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
    for (int first = 0; first < QDEPTH; first++) begin
      assume (!older[first][first]);
      for (int second = 0; second < QDEPTH; second++) begin
        if (first != second) begin
          assume (older[first][second] != older[second][first]);
        end
        for (int third = 0; third < QDEPTH; third++) begin
          if (older[first][second] && older[second][third]) begin
            assume (older[first][third]);
          end
        end
      end
    end
  end

  // Note the freeze and the power hold of the cycle before
  logic freeze_prev_q;
  logic held_prev_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      freeze_prev_q <= 1'b0;
      held_prev_q   <= 1'b0;
    end else begin
      freeze_prev_q <= freeze;
      held_prev_q   <= power.inject_held;
    end
  end

  // Show both copies issuing, a column command in the thaw cycle and a withdrawn power command
  always_comb begin
    if (started_q && rst_n) begin
      cover (issue.col_valid && issue_old.col_valid);
      cover (issue.row_valid && issue_old.row_valid);
      cover (freeze_prev_q && !freeze && issue.col_valid && issue_old.col_valid);
      cover (alert && !freeze && !freeze_prev_q && !held_prev_q && power.inject_held
             && power_old.inject_held);
    end
  end

  // Compare every output in every cycle
  always_comb begin
    if (started_q) begin
      assert (issue.col_valid == issue_old.col_valid);
      assert (issue.col_cmd == issue_old.col_cmd);
      assert (issue.col_tag == issue_old.col_tag);
      assert (issue.row_valid == issue_old.row_valid);
      assert (issue.row_cmd == issue_old.row_cmd);
      assert (power.inject_held == power_old.inject_held);
    end
  end
`endif

endmodule
