// Replay control proof top

module mdc_replay_formal
  import mdc_pkg::*;
#(
    parameter int RING_CYCLES = 8,
    parameter int TAU_W = 5,
    parameter int MAX_LATENCY = 8,
    parameter int LATENCY = 3,
    parameter int LIMIT = 3,
    parameter int MAX_FAULTS = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_SUBCH-1:0] issue_col,
    input logic [NUM_SUBCH-1:0] issue_write,
    input logic [NUM_SUBCH-1:0] issue_row,
    input logic [1:0] bad_pick
);

  localparam int SEQ_W = 5;
  localparam logic [6:0] Latency = 7'(LATENCY);
  localparam logic [3:0] Limit = 4'(LIMIT);
  localparam int RING_W = $clog2(RING_CYCLES);
  localparam int TCK_W_LOCAL = 5;

  // Scheduler side
  logic [NUM_SUBCH-1:0] sched_col_valid;
  dfi_cmd_t [NUM_SUBCH-1:0] sched_col_cmd;
  col_tag_t [NUM_SUBCH-1:0] sched_col_tag;
  logic [NUM_SUBCH-1:0] sched_row_valid;
  dfi_cmd_t [NUM_SUBCH-1:0] sched_row_cmd;
  logic [NUM_SUBCH-1:0][SEQ_W-1:0] sched_seq_q;

  // Unit outputs
  logic [NUM_SUBCH-1:0] out_col_valid;
  dfi_cmd_t [NUM_SUBCH-1:0] out_col_cmd;
  col_tag_t [NUM_SUBCH-1:0] out_col_tag;
  logic [NUM_SUBCH-1:0] out_row_valid;
  dfi_cmd_t [NUM_SUBCH-1:0] out_row_cmd;
  logic cmd_gate;
  logic freeze;
  logic failed;
  logic fail_set;
  logic rollback_valid;
  logic [REPLAY_HISTORY_W-1:0] rollback_depth;
  logic [TAU_W-1:0] stream_tau;
  logic [TAU_W-1:0] ack_age;
  logic ack_hold;
  logic wr_push_allowed;
  logic active;
  logic [3:0] consecutive;
  logic alert_seen;
  logic [2:0] replayed_now;
  logic [NUM_PHASES-1:0] alert_n;

  // RCD and device side
  logic discarding_q;
  logic alert_pending_q;
  logic [TCK_W_LOCAL-1:0] alert_left_q;
  logic [NUM_SUBCH-1:0][SEQ_W-1:0] dram_next_q;
  logic [NUM_SUBCH-1:0] shown_col;
  logic [NUM_SUBCH-1:0] shown_row;
  logic [NUM_SUBCH-1:0] shown_clear;
  logic bad_col;
  logic bad_row;
  logic clear_now;
  logic [TCK_W_LOCAL-1:0] alert_at;
  logic alert_now;
  logic [PHASE_W-1:0] alert_phase_now;

  // Write acknowledgement of sub-channel A
  logic ack_valid;
  logic [QIDX_W-1:0] ack_qidx;
  logic ack_full;

  // Issue numbered commands unless frozen
  always_comb begin
    for (int subch = 0; subch < NUM_SUBCH; subch++) begin
      logic [SEQ_W-1:0] col_seq;
      logic [SEQ_W-1:0] row_seq;
      col_seq = sched_seq_q[subch];
      row_seq = sched_seq_q[subch] + SEQ_W'(issue_col[subch]);
      sched_col_valid[subch] = issue_col[subch] && !freeze;
      sched_col_cmd[subch] = '0;
      sched_col_cmd[subch].kind = issue_write[subch] ? CMD_WR : CMD_RD;
      sched_col_tag[subch] = '0;
      sched_col_tag[subch].kind = issue_write[subch] ? TAG_WRITE : TAG_READ;
      sched_col_tag[subch].qidx = QIDX_W'(col_seq);
      sched_col_tag[subch].slot = ROB_IDX_W'(col_seq);
      sched_row_valid[subch] = issue_row[subch] && !freeze;
      sched_row_cmd[subch] = '0;
      sched_row_cmd[subch].kind = CMD_ACT;
      sched_row_cmd[subch].row = ROW_W'(row_seq);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sched_seq_q <= '0;
    end else begin
      for (int subch = 0; subch < NUM_SUBCH; subch++) begin
        sched_seq_q[subch] <= sched_seq_q[subch] + SEQ_W'(sched_col_valid[subch])
            + SEQ_W'(sched_row_valid[subch]);
      end
    end
  end

  mdc_replay_ctrl #(
      .RING_CYCLES(RING_CYCLES),
      .TAU_W(TAU_W),
      .MAX_LATENCY(MAX_LATENCY)
  ) u_ctrl (
      .clk            (clk),
      .rst_n          (rst_n),
      .latency        (Latency),
      .limit          (Limit),
      .clear_addr     (8'h01),
      .clear_data     (8'h01),
      .rl_tck         (TCK_W'(16)),
      .wl_tck         (TCK_W'(16)),
      .alert_n        (alert_n),
      .sched_col_valid(sched_col_valid),
      .sched_col_cmd  (sched_col_cmd),
      .sched_col_tag  (sched_col_tag),
      .sched_row_valid(sched_row_valid),
      .sched_row_cmd  (sched_row_cmd),
      .out_col_valid  (out_col_valid),
      .out_col_cmd    (out_col_cmd),
      .out_col_tag    (out_col_tag),
      .out_row_valid  (out_row_valid),
      .out_row_cmd    (out_row_cmd),
      .cmd_gate       (cmd_gate),
      .freeze         (freeze),
      .failed         (failed),
      .fail_set       (fail_set),
      .rollback_valid (rollback_valid),
      .rollback_depth (rollback_depth),
      .stream_tau     (stream_tau),
      .ack_age        (ack_age),
      .ack_hold       (ack_hold),
      .wr_push_allowed(wr_push_allowed),
      .active         (active),
      .consecutive    (consecutive),
      .alert_seen     (alert_seen),
      .replayed_now   (replayed_now)
  );

  mdc_replay_ack #(
      .DEPTH(8),
      .TAU_W(TAU_W)
  ) u_ack (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(wr_push_allowed && sched_col_valid[0] && issue_write[0]),
      .push_qidx (sched_col_tag[0].qidx),
      .push_tau  (stream_tau),
      .stream_tau(stream_tau),
      .ack_age   (ack_age),
      .hold      (ack_hold),
      .ack_valid (ack_valid),
      .ack_qidx  (ack_qidx),
      .full      (ack_full)
  );

  // Decide this cycle's parity errors: the RCD checks phase 0, then phase 2
  always_comb begin
    for (int subch = 0; subch < NUM_SUBCH; subch++) begin
      shown_col[subch] = out_col_valid[subch] && !cmd_gate;
      shown_clear[subch] = out_row_valid[subch] && !cmd_gate && out_row_cmd[subch].kind == CMD_MRW
          && out_row_cmd[subch].mr_rcd;
      shown_row[subch] = out_row_valid[subch] && !cmd_gate && !shown_clear[subch];
    end
    clear_now = shown_clear != '0;
    bad_col = !discarding_q && shown_col != '0 && bad_pick[0];
    bad_row = !discarding_q && !bad_col && !clear_now && shown_row != '0 && bad_pick[1];
    alert_at = TCK_W_LOCAL'(bad_col ? COL_PHASE : ROW_PHASE) + TCK_W_LOCAL'(Latency);
    alert_now = 1'b0;
    alert_phase_now = '0;
    if (alert_pending_q && alert_left_q < TCK_W_LOCAL'(NUM_PHASES)) begin
      alert_now = 1'b1;
      alert_phase_now = alert_left_q[PHASE_W-1:0];
    end else if ((bad_col || bad_row) && alert_at < TCK_W_LOCAL'(NUM_PHASES)) begin
      alert_now = 1'b1;
      alert_phase_now = alert_at[PHASE_W-1:0];
    end
    alert_n = '1;
    if (alert_now) begin
      alert_n[alert_phase_now] = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      discarding_q <= 1'b0;
      alert_pending_q <= 1'b0;
      alert_left_q <= '0;
      dram_next_q <= '0;
    end else begin
      if (alert_pending_q) begin
        if (alert_left_q < TCK_W_LOCAL'(NUM_PHASES)) begin
          alert_pending_q <= 1'b0;
        end else begin
          alert_left_q <= alert_left_q - TCK_W_LOCAL'(NUM_PHASES);
        end
      end
      if ((bad_col || bad_row) && alert_at >= TCK_W_LOCAL'(NUM_PHASES)) begin
        alert_pending_q <= 1'b1;
        alert_left_q <= alert_at - TCK_W_LOCAL'(NUM_PHASES);
      end
      if (bad_col || bad_row) begin
        discarding_q <= 1'b1;
      end else if (clear_now) begin
        discarding_q <= 1'b0;
      end

      // Deliver phase 0, then phase 2
      for (int subch = 0; subch < NUM_SUBCH; subch++) begin
        logic [SEQ_W-1:0] next;
        next = dram_next_q[subch];
        if (shown_col[subch] && !discarding_q && !bad_col) begin
          next = next + SEQ_W'(1);
        end
        if (shown_row[subch] && !discarding_q && !bad_col && !bad_row) begin
          next = next + SEQ_W'(1);
        end
        dram_next_q[subch] <= next;
      end
    end
  end

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  // Count the cycles since reset, the parity errors and keep the last column issue
  logic [1:0] warm_q;
  logic [1:0] faults_q;
  logic [NUM_SUBCH-1:0] col_before_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      warm_q <= '0;
      faults_q <= '0;
      col_before_q <= '0;
    end else begin
      if (warm_q != '1) begin
        warm_q <= warm_q + 2'd1;
      end
      if (bad_col || bad_row) begin
        faults_q <= faults_q + 2'd1;
      end
      col_before_q <= sched_col_valid;
    end
  end

  // Start in reset, keep the static registers and their range
  // Nothing issues in the first cycles after reset, because software enables
  // the controller only after it has programmed the registers.
  always_comb begin
    if (warm_q != '1) begin
      assume (issue_col == '0 && issue_row == '0);
    end
    assume ((col_before_q & issue_col) == '0);
    assume (!issue_write[1]);
    if (faults_q == 2'(MAX_FAULTS)) begin
      assume (bad_pick == '0);
    end
    if (!started_q) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
  end

  // The shadow of the buffer
  logic [RING_CYCLES-1:0][TAU_W-1:0] stamp_q;
  logic [RING_CYCLES-1:0] stamped_q;
  logic [TAU_W-1:0] next_copy_q;
  logic [RING_W-1:0] read_slot;

  assign read_slot = u_ctrl.read_q[RING_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stamped_q <= '0;
      next_copy_q <= '0;
    end else begin
      if (u_ctrl.record) begin
        stamp_q[u_ctrl.stream_q[RING_W-1:0]] <= u_ctrl.stream_q;
        stamped_q[u_ctrl.stream_q[RING_W-1:0]] <= 1'b1;
      end
      if (u_ctrl.start_now || u_ctrl.fail_now) begin
        next_copy_q <= u_ctrl.window_tau;
      end else if (u_ctrl.take_copy) begin
        next_copy_q <= next_copy_q + TAU_W'(1);
      end
    end
  end

  // Check order and identity at the device, the buffer, and acknowledgement after delivery
  always_comb begin
    if (started_q && rst_n) begin
      for (int subch = 0; subch < NUM_SUBCH; subch++) begin
        if (shown_col[subch] && !discarding_q && !bad_col) begin
          assert (out_col_tag[subch].slot == ROB_IDX_W'(dram_next_q[subch]));
        end
        if (shown_row[subch] && !discarding_q && !bad_col && !bad_row) begin
          logic [SEQ_W-1:0] row_expected;
          row_expected = dram_next_q[subch] + SEQ_W'(shown_col[subch]);
          assert (out_row_cmd[subch].row == ROW_W'(row_expected));
        end
      end
      if (clear_now) begin
        assert (discarding_q || bad_col || bad_row);
      end
      if (u_ctrl.take_copy) begin
        assert (u_ctrl.read_q == next_copy_q);
        assert (stamped_q[read_slot] && stamp_q[read_slot] == u_ctrl.read_q);
      end
      if (ack_valid && !failed) begin
        logic [SEQ_W-1:0] delivered_ahead;
        delivered_ahead = dram_next_q[0] - SEQ_W'(ack_qidx);
        assert (delivered_ahead != '0 && !delivered_ahead[SEQ_W-1]);
      end
      assert (!(ack_full && wr_push_allowed && sched_col_valid[0] && issue_write[0]));
    end
  end

  // Reach a replay inside a replay and a completed one
  always_comb begin
    if (started_q && rst_n) begin
      cover (u_ctrl.start_now && u_ctrl.replay_q && !u_ctrl.below_floor);
      cover (consecutive == 4'd2);
      cover (failed);
    end
  end
`endif

endmodule
