// ALERT replay control and replay buffer

module mdc_replay_ctrl
  import mdc_pkg::*;
#(
    parameter int RING_CYCLES = 32,
    parameter int TAU_W = 8,
    parameter int MAX_LATENCY = REPLAY_MAX_LATENCY
) (
    input logic clk,
    input logic rst_n,

    // Configuration, static while the controller runs
    input logic [6:0] latency,
    input logic [3:0] limit,
    input logic [7:0] clear_addr,
    input logic [7:0] clear_data,
    input logic [TCK_W-1:0] rl_tck,
    input logic [TCK_W-1:0] wl_tck,

    input logic [NUM_PHASES-1:0] alert_n,

    // Scheduler issue of both sub-channels
    input logic [NUM_SUBCH-1:0] sched_col_valid,
    input dfi_cmd_t [NUM_SUBCH-1:0] sched_col_cmd,
    input col_tag_t [NUM_SUBCH-1:0] sched_col_tag,
    input logic [NUM_SUBCH-1:0] sched_row_valid,
    input dfi_cmd_t [NUM_SUBCH-1:0] sched_row_cmd,

    // Command stream to the data paths
    output logic [NUM_SUBCH-1:0] out_col_valid,
    output dfi_cmd_t [NUM_SUBCH-1:0] out_col_cmd,
    output col_tag_t [NUM_SUBCH-1:0] out_col_tag,
    output logic [NUM_SUBCH-1:0] out_row_valid,
    output dfi_cmd_t [NUM_SUBCH-1:0] out_row_cmd,
    output logic cmd_gate,

    // Engine controls, and the freeze and ALERT gate of the next cycle for local copies
    output logic freeze,
    output logic freeze_next,
    output logic alert_next,
    output logic failed,
    output logic fail_set,
    output logic rollback_valid,
    output logic [REPLAY_HISTORY_W-1:0] rollback_depth,

    // Acknowledgement timing
    output logic [TAU_W-1:0] stream_tau,
    output logic [TAU_W-1:0] ack_age,
    output logic ack_hold,
    output logic wr_push_allowed,

    // Status
    output logic active,
    output logic [3:0] consecutive,
    output logic alert_seen,
    output logic [2:0] replayed_now
);

  localparam int RING_W = $clog2(RING_CYCLES);
  localparam int TCK_STREAM_W = TAU_W + PHASE_W;
  localparam int LATENCY_W = 7;
  localparam int GAP_W = 5;

  // Ages stay within a quarter of the cycle numbers, so modular compares hold
  localparam int MAX_ACK_AGE = (1 << (TAU_W - 2)) - 1;

  // One recorded cycle of one sub-channel
  // The column kind follows from the tag kind, which keeps the buffer at 4,096 bits.
  typedef struct packed {
    logic col_valid;
    logic [RANK_W-1:0] col_rank;
    logic [BG_W-1:0] col_bg;
    logic [BANK_W-1:0] col_bank;
    logic [COL_W-1:0] col_col;
    logic col_ap;
    col_tag_t col_tag;
    cmd_kind_e row_kind;
    logic [RANK_W-1:0] row_rank;
    logic [BG_W-1:0] row_bg;
    logic [BANK_W-1:0] row_bank;
    logic [ROW_W-1:0] row_payload;
  } slot_t;

  typedef slot_t [NUM_SUBCH-1:0] ring_entry_t;

  // Derived configuration
  logic [LATENCY_W-1:0] latency_q;
  logic [TAU_W-1:0] ack_age_q;
  logic [GAP_W-1:0] gap_q;
  logic [3:0] limit_less_one_q;
  logic [NUM_PHASES-1:0][REPLAY_HISTORY_W-1:0] depth_of_phase_q;

  // ALERT sampling
  logic [NUM_PHASES-1:0] alert_n_q;
  logic armed_q;
  logic alert_prev_q;
  logic [NUM_PHASES-1:0] alert_edge;
  logic alert_any;
  logic [PHASE_W-1:0] alert_phase;
  logic alert_q;
  logic [PHASE_W-1:0] alert_phase_q;
  logic [TCK_STREAM_W-1:0] lag_base_q;

  // Window of a new ALERT
  logic at_limit;
  logic fail_now;
  logic start_now;
  logic [TCK_STREAM_W-1:0] bad_tck;
  logic [TAU_W-1:0] bad_tau;
  logic below_floor;
  logic [TAU_W-1:0] window_tau;
  logic [PHASE_W-1:0] window_phase;
  logic [TAU_W-1:0] floor_lag;
  logic [REPLAY_HISTORY_W-1:0] window_depth;

  // Replay state
  logic replay_q;
  logic replay_next;
  logic failed_q;
  logic failed_next;
  logic pending_q;
  logic [TAU_W-1:0] stream_q;
  logic [TAU_W-1:0] read_q;
  logic [TAU_W-1:0] end_q;
  logic [TAU_W-1:0] floor_q;
  logic floor_valid_q;
  logic [TAU_W-1:0] done_at_q;
  logic [PHASE_W-1:0] start_phase_q;
  logic first_q;
  logic [GAP_W-1:0] gap_left_q;
  logic [3:0] consecutive_q;
  logic rollback_valid_q;
  logic [REPLAY_HISTORY_W-1:0] rollback_depth_q;

  // Replay buffer
  ring_entry_t ring_q[RING_CYCLES];
  ring_entry_t record_entry;
  ring_entry_t read_entry;
  logic record;

  // Output register of the replay
  logic out_clear_q;
  logic [NUM_SUBCH-1:0] out_col_valid_q;
  dfi_cmd_t [NUM_SUBCH-1:0] out_col_cmd_q;
  col_tag_t [NUM_SUBCH-1:0] out_col_tag_q;
  logic [NUM_SUBCH-1:0] out_row_valid_q;
  dfi_cmd_t [NUM_SUBCH-1:0] out_row_cmd_q;
  logic [NUM_SUBCH-1:0] next_col_valid;
  dfi_cmd_t [NUM_SUBCH-1:0] next_col_cmd;
  col_tag_t [NUM_SUBCH-1:0] next_col_tag;
  logic [NUM_SUBCH-1:0] next_row_valid;
  dfi_cmd_t [NUM_SUBCH-1:0] next_row_cmd;
  logic take_copy;

  // Derive the replay constants from the static registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      latency_q <= LATENCY_W'(1) + LATENCY_W'(NUM_PHASES);
      ack_age_q <= TAU_W'(MAX_ACK_AGE);
      gap_q <= '0;
      limit_less_one_q <= '0;
      depth_of_phase_q <= '0;
    end else begin
      logic [TCK_W-1:0] latency_gap;
      logic [TCK_W-1:0] gap_cycles;
      logic [TCK_W-1:0] write_cycles;
      logic [TAU_W-1:0] alert_cycles;
      // Count the ALERT input register as four more clocks of ALERT latency,
      // because every window below is placed from the cycle the edge is seen.
      if (latency == '0) begin
        latency_q <= LATENCY_W'(1) + LATENCY_W'(NUM_PHASES);
      end else if (latency > LATENCY_W'(MAX_LATENCY)) begin
        latency_q <= LATENCY_W'(MAX_LATENCY) + LATENCY_W'(NUM_PHASES);
      end else begin
        latency_q <= latency + LATENCY_W'(NUM_PHASES);
      end
      alert_cycles = TAU_W'((latency_q + LATENCY_W'(3)) >> 2) + TAU_W'(2);
      write_cycles = wl_tck >> 2;
      if (write_cycles > TCK_W'(alert_cycles)) begin
        ack_age_q <= (write_cycles > TCK_W'(MAX_ACK_AGE)) ? TAU_W'(MAX_ACK_AGE)
            : TAU_W'(write_cycles);
      end else begin
        ack_age_q <= alert_cycles;
      end
      latency_gap = (rl_tck > wl_tck) ? rl_tck - wl_tck : wl_tck - rl_tck;
      gap_cycles = (latency_gap + TCK_W'(3)) >> 2;
      if (gap_cycles <= TCK_W'(1)) begin
        gap_q <= '0;
      end else if (gap_cycles > TCK_W'(32)) begin
        gap_q <= '1;
      end else begin
        gap_q <= GAP_W'(gap_cycles - TCK_W'(1));
      end
      limit_less_one_q <= (limit == '0) ? '0 : limit - 4'd1;
      for (int phase = 0; phase < NUM_PHASES; phase++) begin
        logic [PHASE_W-1:0] bad_phase;
        bad_phase = PHASE_W'(phase) - latency_q[PHASE_W-1:0];
        depth_of_phase_q[phase] <= REPLAY_HISTORY_W'(
            (latency_q - LATENCY_W'(phase) + LATENCY_W'(3)) >> 2)
            + REPLAY_HISTORY_W'(2) - REPLAY_HISTORY_W'(bad_phase != '0);
      end
    end
  end

  // Find the first falling edge of ALERT
  always_comb begin
    alert_any   = 1'b0;
    alert_phase = '0;
    for (int phase = 0; phase < NUM_PHASES; phase++) begin
      logic high_before;
      high_before = (phase == 0) ? alert_prev_q : alert_n_q[phase-1];
      alert_edge[phase] = !alert_n_q[phase] && high_before;
    end
    for (int phase = NUM_PHASES - 1; phase >= 0; phase--) begin
      if (alert_edge[phase] && armed_q) begin
        alert_any   = 1'b1;
        alert_phase = PHASE_W'(phase);
      end
    end
  end

  // Register ALERT at the block boundary
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alert_n_q <= '1;
    end else begin
      alert_n_q <= alert_n;
    end
  end

  // Arm ALERT with the first command shown after reset
  // No command can be at fault before then, and a clear word would break the
  // rule that the DFI stays idle until the block runs.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
    end else if ((|out_col_valid) || (|out_row_valid)) begin
      armed_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alert_prev_q <= 1'b1;
      alert_q <= 1'b0;
      alert_phase_q <= '0;
      lag_base_q <= '0;
    end else begin
      alert_prev_q <= alert_n_q[NUM_PHASES-1];
      alert_q <= alert_any;
      alert_phase_q <= alert_phase;
      lag_base_q <= {stream_q, PHASE_W'(0)} - TCK_STREAM_W'(latency_q);
    end
  end

  // Place the bad phase in the stream
  // A bad phase before the current replay's first copy can only come from the
  // clear word, so the window is clamped to the replay start. Reset counts as
  // a replay start, because nothing older was recorded.
  assign at_limit = consecutive_q >= limit_less_one_q;
  assign fail_now = alert_q && !failed_q && at_limit;
  assign start_now = alert_q && !failed_q && !at_limit;
  assign bad_tck = lag_base_q + TCK_STREAM_W'(alert_phase_q);
  assign bad_tau = bad_tck[TCK_STREAM_W-1:PHASE_W];
  assign floor_lag = stream_q - floor_q;

  always_comb begin
    logic [TAU_W-1:0] from_floor;
    from_floor = bad_tau - floor_q;
    below_floor = floor_valid_q && from_floor[TAU_W-1];
    if (below_floor) begin
      window_tau = floor_q;
      window_phase = '0;
      if (floor_lag[TAU_W-1]) begin
        window_depth = '0;
      end else if (floor_lag >= TAU_W'(REPLAY_HISTORY - 1)) begin
        window_depth = REPLAY_HISTORY_W'(REPLAY_HISTORY - 1);
      end else begin
        window_depth = REPLAY_HISTORY_W'(floor_lag + TAU_W'(1));
      end
    end else begin
      window_tau = bad_tau;
      window_phase = bad_tck[PHASE_W-1:0];
      window_depth = depth_of_phase_q[alert_phase_q];
    end
  end

  // Record the scheduler's issue
  assign record = !replay_q && !failed_q;

  always_comb begin
    for (int subch = 0; subch < NUM_SUBCH; subch++) begin
      slot_t slot;
      slot = '0;
      slot.col_valid = sched_col_valid[subch];
      slot.col_rank = sched_col_cmd[subch].rank;
      slot.col_bg = sched_col_cmd[subch].bg;
      slot.col_bank = sched_col_cmd[subch].bank;
      slot.col_col = sched_col_cmd[subch].col[DFI_COL_W-1:COL_SHIFT];
      slot.col_ap = sched_col_cmd[subch].ap;
      slot.col_tag = sched_col_tag[subch];
      slot.row_kind = sched_row_valid[subch] ? sched_row_cmd[subch].kind : CMD_NOP;
      slot.row_rank = sched_row_cmd[subch].rank;
      slot.row_bg = sched_row_cmd[subch].bg;
      slot.row_bank = sched_row_cmd[subch].bank;
      if (sched_row_cmd[subch].kind == CMD_MRW) begin
        slot.row_payload = ROW_W'({
          sched_row_cmd[subch].mr_rcd, sched_row_cmd[subch].mr_addr, sched_row_cmd[subch].mr_data
        });
      end else begin
        slot.row_payload = sched_row_cmd[subch].row;
      end
      record_entry[subch] = slot;
    end
  end

  always_ff @(posedge clk) begin
    if (record) begin
      ring_q[stream_q[RING_W-1:0]] <= record_entry;
    end
  end

  // Read the next copy, keeping only the phases at or after the bad one
  assign read_entry = ring_q[read_q[RING_W-1:0]];

  always_comb begin
    for (int subch = 0; subch < NUM_SUBCH; subch++) begin
      slot_t slot;
      logic keep_col;
      logic keep_row;
      slot = read_entry[subch];
      keep_col = !first_q || start_phase_q == PHASE_W'(COL_PHASE);
      keep_row = !first_q || start_phase_q <= PHASE_W'(ROW_PHASE);
      next_col_valid[subch] = slot.col_valid && keep_col;
      next_col_cmd[subch] = '0;
      next_col_cmd[subch].kind = slot.col_tag.kind == TAG_WRITE ? CMD_WR : CMD_RD;
      next_col_cmd[subch].rank = slot.col_rank;
      next_col_cmd[subch].bg = slot.col_bg;
      next_col_cmd[subch].bank = slot.col_bank;
      next_col_cmd[subch].col = DFI_COL_W'(slot.col_col) << COL_SHIFT;
      next_col_cmd[subch].ap = slot.col_ap;
      next_col_tag[subch] = slot.col_tag;
      next_row_valid[subch] = slot.row_kind != CMD_NOP && keep_row;
      next_row_cmd[subch] = '0;
      next_row_cmd[subch].kind = slot.row_kind;
      next_row_cmd[subch].rank = slot.row_rank;
      next_row_cmd[subch].bg = slot.row_bg;
      next_row_cmd[subch].bank = slot.row_bank;
      if (slot.row_kind == CMD_MRW) begin
        {next_row_cmd[subch].mr_rcd, next_row_cmd[subch].mr_addr, next_row_cmd[subch].mr_data} =
            slot.row_payload[16:0];
      end else if (slot.row_kind == CMD_ACT) begin
        next_row_cmd[subch].row = slot.row_payload;
      end
    end
  end

  assign take_copy = replay_q && !alert_q && gap_left_q == '0 && read_q != end_q;

  // Find the freeze and the failed flag of the next cycle
  // The scheduler keeps its own copies of the freeze and the ALERT gate, loaded from these, so
  // that its command valids leave registers of its own.
  assign replay_next = fail_now || start_now || (replay_q && (gap_left_q != '0 || read_q != end_q));
  assign failed_next = fail_now || failed_q;

  // Step the replay
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      replay_q <= 1'b0;
      failed_q <= 1'b0;
      pending_q <= 1'b0;
      stream_q <= '0;
      read_q <= '0;
      end_q <= '0;
      floor_q <= '0;
      floor_valid_q <= 1'b1;
      done_at_q <= '0;
      start_phase_q <= '0;
      first_q <= 1'b0;
      gap_left_q <= '0;
      consecutive_q <= '0;
      rollback_valid_q <= 1'b0;
      rollback_depth_q <= '0;
    end else begin
      replay_q <= replay_next;
      failed_q <= failed_next;
      rollback_valid_q <= 1'b0;
      if (!floor_lag[TAU_W-1] && floor_lag >= TAU_W'(RING_CYCLES)) begin
        floor_valid_q <= 1'b0;
      end
      if (fail_now || start_now) begin
        // A failed replay still runs its window through the data paths, hidden
        // from the DFI, so that every discarded request completes.
        pending_q <= 1'b1;
        if (!replay_q) begin
          end_q <= stream_q + TAU_W'(1);
        end
        read_q <= window_tau;
        floor_q <= window_tau;
        floor_valid_q <= 1'b1;
        stream_q <= window_tau - TAU_W'(1);
        start_phase_q <= window_phase;
        first_q <= 1'b1;
        gap_left_q <= gap_q;
        if (consecutive_q != '1) begin
          consecutive_q <= consecutive_q + 4'd1;
        end
        rollback_valid_q <= 1'b1;
        rollback_depth_q <= window_depth;
      end else if (replay_q) begin
        if (gap_left_q != '0) begin
          gap_left_q <= gap_left_q - GAP_W'(1);
        end else if (read_q != end_q) begin
          read_q <= read_q + TAU_W'(1);
          stream_q <= read_q;
          first_q <= 1'b0;
        end else begin
          stream_q <= end_q;
          done_at_q <= end_q - TAU_W'(1) + ack_age_q;
        end
      end else begin
        stream_q <= stream_q + TAU_W'(1);
        if (pending_q && !failed_q && stream_q == done_at_q) begin
          pending_q <= 1'b0;
          consecutive_q <= '0;
        end
      end
    end
  end

  // Load the replay output register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_clear_q <= 1'b0;
      out_col_valid_q <= '0;
      out_col_cmd_q <= '0;
      out_col_tag_q <= '0;
      out_row_valid_q <= '0;
      out_row_cmd_q <= '0;
    end else begin
      out_clear_q <= 1'b0;
      out_col_valid_q <= '0;
      out_row_valid_q <= '0;
      if (fail_now || start_now) begin
        out_clear_q <= 1'b1;
        out_row_valid_q <= '1;
        for (int subch = 0; subch < NUM_SUBCH; subch++) begin
          out_row_cmd_q[subch] <= '0;
          out_row_cmd_q[subch].kind <= CMD_MRW;
          out_row_cmd_q[subch].mr_rcd <= 1'b1;
          out_row_cmd_q[subch].mr_addr <= clear_addr;
          out_row_cmd_q[subch].mr_data <= clear_data;
        end
      end else if (take_copy) begin
        out_col_valid_q <= next_col_valid;
        out_col_cmd_q <= next_col_cmd;
        out_col_tag_q <= next_col_tag;
        out_row_valid_q <= next_row_valid;
        out_row_cmd_q <= next_row_cmd;
      end
    end
  end

  // Drive the data paths from the replay or pass the scheduler through
  // The data path still takes the scheduler's commands after a failure, but
  // shows none of them, so that every request completes.
  always_comb begin
    logic pass;
    pass = !alert_q || failed_q;
    if (replay_q) begin
      out_col_valid = alert_q ? '0 : out_col_valid_q;
      out_col_cmd = out_col_cmd_q;
      out_col_tag = out_col_tag_q;
      out_row_valid = alert_q ? '0 : out_row_valid_q;
      out_row_cmd = out_row_cmd_q;
    end else begin
      out_col_valid = pass ? sched_col_valid : '0;
      out_col_cmd = sched_col_cmd;
      out_col_tag = sched_col_tag;
      out_row_valid = pass ? sched_row_valid : '0;
      out_row_cmd = sched_row_cmd;
    end
  end

  assign cmd_gate = alert_q || failed_q;
  assign freeze = replay_q;
  assign freeze_next = replay_next;
  assign alert_next = alert_any && !failed_next;
  assign failed = failed_q;
  assign fail_set = fail_now;
  assign rollback_valid = rollback_valid_q;
  assign rollback_depth = rollback_depth_q;

  assign stream_tau = stream_q;
  assign ack_age = ack_age_q;
  assign ack_hold = alert_q && !failed_q;
  assign wr_push_allowed = !replay_q;

  assign active = replay_q || pending_q || alert_q;
  assign consecutive = consecutive_q;
  assign alert_seen = alert_q && !failed_q;

  // Count the replayed commands now shown
  always_comb begin
    replayed_now = '0;
    if (replay_q && !alert_q && !out_clear_q) begin
      for (int subch = 0; subch < NUM_SUBCH; subch++) begin
        replayed_now = replayed_now + 3'(out_col_valid_q[subch]) + 3'(out_row_valid_q[subch]);
      end
    end
  end

endmodule
