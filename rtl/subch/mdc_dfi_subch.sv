// DFI command and data path of one sub-channel

module mdc_dfi_subch
  import mdc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    /* verilator lint_off UNUSEDSIGNAL */
    // Only the read and write latencies matter here.
    input timing_cyc_t tcyc,
    /* verilator lint_on UNUSEDSIGNAL */

    mdc_issue_if.dst  issue,
    mdc_wdb_if.egress wdb,
    mdc_dpath_if.src  dpath,
    mdc_rdret_if.src  rdret,

    // Replay controls: hide commands, stop after a failed replay, drop discarded reads
    input logic cmd_gate,
    input logic failed,
    input logic rollback_valid,
    input logic [REPLAY_HISTORY_W-1:0] rollback_depth,

    // Retired device per rank
    input logic [NUM_RANKS-1:0] erase_valid,
    input logic [NUM_RANKS-1:0][DEVICE_IDX_W-1:0] erase_device,

    // Decoded line for the error manager
    output logic err_valid,
    output err_line_t err_line,

    output logic [NUM_PHASES-1:0][          3:0] dfi_cmd_kind,
    output logic [NUM_PHASES-1:0][   RANK_W-1:0] dfi_cmd_rank,
    output logic [NUM_PHASES-1:0][     BG_W-1:0] dfi_cmd_bg,
    output logic [NUM_PHASES-1:0][   BANK_W-1:0] dfi_cmd_bank,
    output logic [NUM_PHASES-1:0][    ROW_W-1:0] dfi_cmd_row,
    output logic [NUM_PHASES-1:0][DFI_COL_W-1:0] dfi_cmd_col,
    output logic [NUM_PHASES-1:0]                dfi_cmd_ap,
    output logic [NUM_PHASES-1:0]                dfi_cmd_mr_rcd,
    output logic [NUM_PHASES-1:0][          7:0] dfi_cmd_mr_addr,
    output logic [NUM_PHASES-1:0][          7:0] dfi_cmd_mr_data,

    output logic [NUM_PHASES-1:0]                   dfi_wrdata_en,
    output logic [NUM_PHASES-1:0][PHASE_DATA_W-1:0] dfi_wrdata,
    output logic [NUM_PHASES-1:0]                   dfi_rddata_en,
    input  logic [NUM_PHASES-1:0]                   dfi_rddata_valid,
    input  logic [NUM_PHASES-1:0][PHASE_DATA_W-1:0] dfi_rddata
);

  // Cycles from the buffer read to the first data phase, and the phases one burst can span
  localparam int WRITE_PIPE_CYCLES = WDB_READ_LATENCY + ENC_LATENCY + 1;
  localparam int WINDOW_CYCLES = BURST_CYCLES + 1;
  localparam int WINDOW_PHASES = WINDOW_CYCLES * NUM_PHASES;

  // Write tags wait up to this many cycles before the buffer read
  localparam int WRITE_TAG_SLOTS = 16;
  localparam int WRITE_DELAY_W = TCK_W;

  // Read enables are scheduled up to this many cycles ahead
  localparam int READ_EN_SLOTS = 32;

  // Read tags in flight between command and decoded line
  localparam int READ_TAG_DEPTH = 32;
  localparam int READ_TAG_PTR_W = $clog2(READ_TAG_DEPTH);

  // Place of a phase in its burst, with one bit for the next burst
  localparam int BURST_SLOT_W = $clog2(BURST_PHASES);
  localparam int CAPTURE_POS_W = BURST_SLOT_W + 1;

  typedef struct packed {
    logic valid;
    logic show;
    logic [QIDX_W-1:0] qidx;
    logic merge;
    logic [MERGE_IDX_W-1:0] merge_idx;
  } write_tag_t;

  // Latencies split into cycles and phase
  logic [PHASE_W-1:0] write_phase_q;
  logic [WRITE_DELAY_W-1:0] write_delay_q;
  logic [TCK_W-PHASE_W-1:0] read_cycles_q;
  logic [PHASE_W-1:0] read_phase_q;

  // Column commands
  logic write_cmd;
  logic read_cmd;
  write_tag_t live_tag;
  write_tag_t [WRITE_TAG_SLOTS-1:0] write_tag_q;
  write_tag_t egress_tag;

  // Write data
  logic enc_valid;
  logic [BURST_W-1:0] enc_burst;
  logic [WINDOW_PHASES-1:0] write_window_en;
  logic [WINDOW_PHASES-1:0][PHASE_DATA_W-1:0] write_window_data;
  logic [WINDOW_CYCLES-1:0][NUM_PHASES-1:0] write_en_q;
  logic [WINDOW_CYCLES-1:0][NUM_PHASES-1:0][PHASE_DATA_W-1:0] write_data_q;

  // Read enables
  logic [WINDOW_PHASES-1:0] read_window_en;
  logic [READ_EN_SLOTS-1:0][NUM_PHASES-1:0] read_en_q;

  // Read tags
  col_tag_t [READ_TAG_DEPTH-1:0] read_tag_q;
  logic [READ_TAG_PTR_W-1:0] read_tag_wptr_q;
  logic [READ_TAG_PTR_W-1:0] read_tag_rptr_q;
  logic [READ_TAG_PTR_W:0] read_tag_count_q;
  logic read_tag_pop;
  col_tag_t read_tag_head;
  logic [REPLAY_HISTORY-1:1][READ_TAG_PTR_W-1:0] wptr_history_q;
  logic [READ_TAG_PTR_W-1:0] rollback_wptr;
  logic [READ_TAG_PTR_W-1:0] rollback_removed;

  // Reads completed without data after a failed replay
  logic [NUM_PHASES-1:0] rddata_valid_q;
  logic [NUM_PHASES-1:0][PHASE_DATA_W-1:0] rddata_q;
  logic [NUM_PHASES-1:0] rddata_valid_taken;
  logic [DEC_LATENCY-2:0] decode_busy_q;
  logic force_pop;
  dec_status_e line_status;
  logic [READ_TAG_DEPTH-1:0][RANK_W-1:0] read_rank_q;
  logic [RANK_W-1:0] decode_rank;

  // Read capture
  logic [BURST_SLOT_W-1:0] capture_count_q;
  logic [BURST_PHASES-1:0][PHASE_DATA_W-1:0] capture_slot_q;
  logic [BURST_PHASES-1:0][PHASE_DATA_W-1:0] capture_slot_next;
  logic [BURST_PHASES-1:0][PHASE_DATA_W-1:0] captured_burst;
  logic capture_done;
  logic [BURST_SLOT_W-1:0] capture_count_next;

  // Decoder
  logic dec_valid;
  logic [LINE_W-1:0] dec_data;
  dec_status_e dec_status;
  /* verilator lint_off UNUSEDSIGNAL */
  // Per-codeword verdicts are only checked by assertions.
  logic [CODEWORDS-1:0] dec_cw_corrected;
  logic [CODEWORDS-1:0] dec_cw_uncorr;
  logic [CODEWORDS-1:0][DEVICE_IDX_W-1:0] dec_cw_device;
  /* verilator lint_on UNUSEDSIGNAL */
  logic dec_dev_valid;
  logic [DEVICE_IDX_W-1:0] dec_device;
  logic dec_erased;
  logic [CODEWORD_IDX_W-1:0] dec_codeword;
  logic [SYNDROME_W-1:0] dec_syndrome;
  logic [DEVICE_IDX_W-1:0] dec_located;

  // Action of the decoded line
  line_action_e line_action;
  dec_status_e line_verdict;
  logic line_return;
  logic line_error;
  logic line_merge;
  logic line_poison;
  logic line_write_back;
  logic line_report;

  // Result register
  logic result_valid_q;
  logic result_read_q;
  logic result_error_q;
  logic result_merge_q;
  logic result_poison_q;
  logic result_write_back_q;
  logic result_report_q;
  line_action_e result_action_q;
  col_tag_t result_tag_q;
  err_line_t result_err_q;
  logic [LINE_W-1:0] result_data_q;

  // Place commands on their phases
  // Commands and enables are gated by reset too, so the first cycle of a
  // reset already shows an idle interface. A column command carries only the
  // fields that RD and WR use.
  always_comb begin
    for (int p = 0; p < NUM_PHASES; p++) begin
      dfi_cmd_t cmd;
      if (rst_n && !cmd_gate && p == COL_PHASE && issue.col_valid) begin
        cmd = '0;
        cmd.kind = issue.col_cmd.kind;
        cmd.rank = issue.col_cmd.rank;
        cmd.bg = issue.col_cmd.bg;
        cmd.bank = issue.col_cmd.bank;
        cmd.col = issue.col_cmd.col;
        cmd.ap = issue.col_cmd.ap;
      end else if (rst_n && !cmd_gate && p == ROW_PHASE && issue.row_valid) begin
        cmd = issue.row_cmd;
      end else begin
        cmd = '0;
      end
      dfi_cmd_kind[p] = cmd.kind;
      dfi_cmd_rank[p] = cmd.rank;
      dfi_cmd_bg[p] = cmd.bg;
      dfi_cmd_bank[p] = cmd.bank;
      dfi_cmd_row[p] = cmd.row;
      dfi_cmd_col[p] = cmd.col;
      dfi_cmd_ap[p] = cmd.ap;
      dfi_cmd_mr_rcd[p] = cmd.mr_rcd;
      dfi_cmd_mr_addr[p] = cmd.mr_addr;
      dfi_cmd_mr_data[p] = cmd.mr_data;
    end
  end

  // Split latencies into cycles and phase
  // The latencies change only while the controller is disabled, so a
  // registered copy takes their arithmetic off the command path.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_phase_q <= '0;
      write_delay_q <= '0;
      read_cycles_q <= '0;
      read_phase_q  <= '0;
    end else begin
      write_phase_q <= tcyc.wl_tck[PHASE_W-1:0];
      write_delay_q <= WRITE_DELAY_W'(tcyc.wl_tck[TCK_W-1:PHASE_W]) -
          WRITE_DELAY_W'(WRITE_PIPE_CYCLES);
      read_cycles_q <= tcyc.rl_tck[TCK_W-1:PHASE_W];
      read_phase_q <= tcyc.rl_tck[PHASE_W-1:0];
    end
  end

  assign write_cmd = issue.col_valid && (issue.col_cmd.kind == CMD_WR);
  assign read_cmd  = issue.col_valid && (issue.col_cmd.kind == CMD_RD);

  // Delay write tags until the buffer read
  always_comb begin
    live_tag.valid = write_cmd;
    live_tag.show = !cmd_gate;
    live_tag.qidx = issue.col_tag.qidx;
    live_tag.merge = issue.col_tag.merge;
    live_tag.merge_idx = issue.col_tag.merge_idx;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_tag_q <= '0;
    end else begin
      for (int i = 0; i < WRITE_TAG_SLOTS; i++) begin
        if (write_cmd && write_delay_q == WRITE_DELAY_W'(i + 1)) begin
          write_tag_q[i] <= live_tag;
        end else if (i + 1 < WRITE_TAG_SLOTS) begin
          write_tag_q[i] <= write_tag_q[i+1];
        end else begin
          write_tag_q[i] <= '0;
        end
      end
    end
  end

  // Read the line just in time
  assign egress_tag = (write_delay_q == '0) ? live_tag : write_tag_q[0];

  // A hidden write is read out only for its queue entry, not for the DFI
  assign wdb.egr_valid = egress_tag.valid && egress_tag.show;
  assign wdb.egr_idx = egress_tag.qidx;
  assign wdb.egr_merge = egress_tag.merge;
  assign wdb.egr_merge_idx = egress_tag.merge_idx;

  // Free the buffer index once read
  assign dpath.wr_out_valid = egress_tag.valid;
  assign dpath.wr_out_qidx = egress_tag.qidx;

  mdc_ecc_enc u_enc (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wdb.egr_rvalid),
      .in_data  (wdb.egr_rdata),
      .in_poison(wdb.egr_poison),
      .out_valid(enc_valid),
      .out_burst(enc_burst)
  );

  // Lay the encoded burst over its phases
  always_comb begin
    for (int w = 0; w < WINDOW_PHASES; w++) begin
      int burst_phase;
      burst_phase = w - int'(write_phase_q);
      write_window_en[w] = (burst_phase >= 0) && (burst_phase < BURST_PHASES);
      write_window_data[w] = '0;
      for (int b = 0; b < BURST_PHASES; b++) begin
        if (burst_phase == b) begin
          write_window_data[w] = enc_burst[PHASE_DATA_W*b+:PHASE_DATA_W];
        end
      end
    end
  end

  // Shift write phases out, merging a new burst
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_en_q   <= '0;
      write_data_q <= '0;
    end else begin
      for (int i = 0; i < WINDOW_CYCLES; i++) begin
        for (int p = 0; p < NUM_PHASES; p++) begin
          if (enc_valid && write_window_en[NUM_PHASES*i+p]) begin
            write_en_q[i][p]   <= 1'b1;
            write_data_q[i][p] <= write_window_data[NUM_PHASES*i+p];
          end else if (i + 1 < WINDOW_CYCLES) begin
            write_en_q[i][p]   <= write_en_q[i+1][p];
            write_data_q[i][p] <= write_data_q[i+1][p];
          end else begin
            write_en_q[i][p]   <= 1'b0;
            write_data_q[i][p] <= '0;
          end
        end
      end
    end
  end

  assign dfi_wrdata_en = rst_n ? write_en_q[0] : '0;
  assign dfi_wrdata = write_data_q[0];

  // Schedule read enables
  always_comb begin
    for (int w = 0; w < WINDOW_PHASES; w++) begin
      read_window_en[w] = (w >= int'(read_phase_q)) && (w < int'(read_phase_q) + BURST_PHASES);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_en_q <= '0;
    end else begin
      for (int i = 0; i < READ_EN_SLOTS; i++) begin
        int window_cycle;
        logic [NUM_PHASES-1:0] shifted;
        logic [NUM_PHASES-1:0] added;
        window_cycle = i + 1 - int'(read_cycles_q);
        shifted = (i + 1 < READ_EN_SLOTS) ? read_en_q[i+1] : '0;
        added = '0;
        for (int j = 0; j < WINDOW_CYCLES; j++) begin
          if (read_cmd && !cmd_gate && window_cycle == j) begin
            added = read_window_en[NUM_PHASES*j+:NUM_PHASES];
          end
        end
        read_en_q[i] <= shifted | added;
      end
    end
  end

  assign dfi_rddata_en = rst_n ? read_en_q[0] : '0;

  // Queue read tags in command order
  assign read_tag_pop  = dec_valid || force_pop;
  assign read_tag_head = read_tag_q[read_tag_rptr_q];

  // Find the write pointer from before the first discarded read
  always_comb begin
    rollback_wptr = read_tag_wptr_q;
    for (int depth = 1; depth < REPLAY_HISTORY; depth++) begin
      if (rollback_depth == REPLAY_HISTORY_W'(depth)) begin
        rollback_wptr = wptr_history_q[depth];
      end
    end
    rollback_removed = read_tag_wptr_q - rollback_wptr;
  end

  // A rollback comes in the clear word's cycle, which carries no read.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_tag_wptr_q  <= '0;
      read_tag_rptr_q  <= '0;
      read_tag_count_q <= '0;
      wptr_history_q   <= '0;
    end else begin
      if (rollback_valid) begin
        read_tag_wptr_q <= rollback_wptr;
        wptr_history_q  <= {(REPLAY_HISTORY - 1) {rollback_wptr}};
      end else begin
        if (read_cmd) begin
          read_tag_wptr_q <= read_tag_wptr_q + 1'b1;
        end
        wptr_history_q <= {wptr_history_q[REPLAY_HISTORY-2:1], read_tag_wptr_q};
      end
      if (read_tag_pop) begin
        read_tag_rptr_q <= read_tag_rptr_q + 1'b1;
      end
      read_tag_count_q <= read_tag_count_q + (READ_TAG_PTR_W + 1)'(read_cmd && !rollback_valid)
          - (READ_TAG_PTR_W + 1)'(read_tag_pop)
          - (rollback_valid ? (READ_TAG_PTR_W + 1)'(rollback_removed) : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (read_cmd) begin
      read_tag_q[read_tag_wptr_q]  <= issue.col_tag;
      read_rank_q[read_tag_wptr_q] <= issue.col_cmd.rank;
    end
  end

  // Find the rank of the burst entering the decoder
  // Bursts enter at least two cycles apart, so the entering burst is the head
  // or, while the head leaves the decoder, the entry after it.
  assign decode_rank = dec_valid ? read_rank_q[read_tag_rptr_q+1'b1] : read_rank_q[read_tag_rptr_q];

  // Register the read data at the block boundary
  // The capture position and slot selects are too deep for a block input.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rddata_valid_q <= '0;
    end else begin
      rddata_valid_q <= dfi_rddata_valid;
    end
  end

  always_ff @(posedge clk) begin
    rddata_q <= dfi_rddata;
  end

  // Ignore read data after a failed replay
  assign rddata_valid_taken = failed ? '0 : rddata_valid_q;

  // Assign each valid phase its place in the burst stream
  // A cycle can end one burst and start the next, so slots past the eighth
  // belong to the following burst.
  always_comb begin
    logic [CAPTURE_POS_W-1:0] position;
    position = CAPTURE_POS_W'(capture_count_q);
    capture_slot_next = capture_slot_q;
    captured_burst = capture_slot_q;
    capture_done = 1'b0;
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (rddata_valid_taken[p]) begin
        if (position < CAPTURE_POS_W'(BURST_PHASES)) begin
          captured_burst[position[BURST_SLOT_W-1:0]] = rddata_q[p];
          if (position == CAPTURE_POS_W'(BURST_PHASES - 1)) begin
            capture_done = 1'b1;
          end
        end
        capture_slot_next[position[BURST_SLOT_W-1:0]] = rddata_q[p];
        position = position + 1'b1;
      end
    end
    capture_count_next = position[BURST_SLOT_W-1:0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      capture_count_q <= '0;
    end else begin
      capture_count_q <= capture_count_next;
    end
  end

  always_ff @(posedge clk) begin
    capture_slot_q <= capture_slot_next;
  end

  // Decode the burst
  // The completed burst enters the decoder in the cycle of its last phases. The
  // boundary register already keeps the capture off the block input, and the
  // capture muxes and syndrome trees fit one cycle together.
  mdc_ecc_dec u_dec (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_valid        (capture_done),
      .in_burst        (captured_burst),
      .erase_valid     (erase_valid[decode_rank]),
      .erase_device    (erase_device[decode_rank]),
      .out_valid       (dec_valid),
      .out_data        (dec_data),
      .out_status      (dec_status),
      .out_cw_corrected(dec_cw_corrected),
      .out_cw_uncorr   (dec_cw_uncorr),
      .out_cw_device   (dec_cw_device),
      .out_dev_valid   (dec_dev_valid),
      .out_device      (dec_device),
      .out_erased      (dec_erased),
      .out_codeword    (dec_codeword),
      .out_syndrome    (dec_syndrome),
      .out_located     (dec_located)
  );

  // Abort reads once the decoder has nothing left in flight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decode_busy_q <= '0;
    end else begin
      for (int stage = DEC_LATENCY - 2; stage > 0; stage--) begin
        decode_busy_q[stage] <= decode_busy_q[stage-1];
      end
      decode_busy_q[0] <= capture_done;
    end
  end

  // The failing ALERT rolls the queue back in the first failed cycle, so no read tag
  // is popped in that cycle, or a discarded read could be both taken and dropped.
  // A port takes a returned line at most every other cycle, as decoded bursts
  // come, so no read tag is popped in the cycle after another.
  assign force_pop = failed && !rollback_valid && !dec_valid && !capture_done
      && decode_busy_q == '0 && read_tag_count_q != '0 && !result_valid_q;
  assign line_status = force_pop ? DEC_ABORTED : dec_status;

  // Choose the action of the line
  mdc_err_mgr_action u_action (
      .kind        (read_tag_head.kind),
      .retry       (read_tag_head.retry),
      .status      (line_status),
      .erased      (dec_erased && !force_pop),
      .action      (line_action),
      .verdict     (line_verdict),
      .return_line (line_return),
      .return_error(line_error),
      .merge_valid (line_merge),
      .merge_poison(line_poison),
      .write_back  (line_write_back),
      .report      (line_report)
  );

  // Register the line for its consumer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_valid_q <= 1'b0;
      result_read_q <= 1'b0;
      result_error_q <= 1'b0;
      result_merge_q <= 1'b0;
      result_poison_q <= 1'b0;
      result_write_back_q <= 1'b0;
      result_report_q <= 1'b0;
      result_action_q <= ACTION_FREE;
      result_tag_q <= '0;
      result_err_q <= '0;
    end else begin
      result_valid_q <= read_tag_pop;
      result_read_q <= read_tag_pop && line_return;
      result_merge_q <= read_tag_pop && line_merge;
      result_write_back_q <= read_tag_pop && line_write_back;
      result_report_q <= read_tag_pop && line_report;
      if (read_tag_pop) begin
        result_error_q <= line_error;
        result_poison_q <= line_poison;
        result_action_q <= line_action;
        result_tag_q <= read_tag_head;
        result_err_q.kind <= read_tag_head.kind;
        result_err_q.retry <= read_tag_head.retry;
        result_err_q.status <= line_verdict;
        result_err_q.localized <= dec_dev_valid;
        result_err_q.device <= dec_dev_valid ? dec_device : dec_located;
        result_err_q.codeword <= dec_codeword;
        result_err_q.syndrome <= dec_syndrome;
        result_err_q.qidx <= read_tag_head.qidx;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_tag_pop) begin
      result_data_q <= dec_data;
    end
  end

  // Return reads to their port
  assign rdret.valid = result_read_q;
  assign rdret.port = result_tag_q.port;
  assign rdret.slot = result_tag_q.slot;
  assign rdret.data = result_error_q ? '0 : result_data_q;
  assign rdret.error = result_error_q;

  // Send old data of a read-modify-write to the merge buffer
  assign wdb.mrg_valid = result_merge_q;
  assign wdb.mrg_idx = result_tag_q.merge_idx;
  assign wdb.mrg_data = result_data_q;
  assign wdb.mrg_poison = result_poison_q;

  // Write a corrected line back at its entry
  // The announce comes from decoder registers alone, so the admission path does
  // not wait for the tag lookup. A corrected RMW read holds admission off for a
  // cycle that it did not need.
  assign wdb.wb_announce = dec_valid && dec_status == DEC_CORR && !dec_erased;
  assign wdb.wb_valid = result_write_back_q;
  assign wdb.wb_idx = result_tag_q.qidx;
  assign wdb.wb_data = result_data_q;

  // Report every decoded line
  assign dpath.dec_valid = result_valid_q;
  assign dpath.dec_tag = result_tag_q;
  assign dpath.dec_action = result_action_q;

  // Report the line to the error manager
  assign err_valid = result_report_q;
  assign err_line = result_err_q;

endmodule
