// Error manager

module mdc_err_mgr
  import mdc_pkg::*;
  import mdc_reg_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [4:0] row_bits,
    mdc_err_if.mgr err_a,
    mdc_err_if.mgr err_b,
    mdc_csr_if.unit csr,

    // Interrupt events
    output logic int_corr,
    output logic int_uncorr,
    output logic int_poison,
    output logic int_dev_marked,
    output logic int_dev_retired,
    output logic int_dev_candidate,
    output logic int_log_ovf
);

  localparam int NUM_COUNTERS = 4;
  localparam int COUNT_CORRECTED = 0;
  localparam int COUNT_UNCORR = 1;
  localparam int COUNT_RETRY_GOOD = 2;
  localparam int COUNT_SCRUB_CORRECTED = 3;
  localparam int ERRCNT_STRIDE = int'(ADDR_ERRCNT1_CORRECTED) - int'(ADDR_ERRCNT0_CORRECTED);
  localparam int COUNTER_STRIDE = int'(ADDR_ERRCNT0_UNCORR) - int'(ADDR_ERRCNT0_CORRECTED);
  localparam int DEVSTATE_STRIDE = int'(ADDR_DEVSTATE1) - int'(ADDR_DEVSTATE0);
  localparam int DEVCOUNT_STRIDE = int'(ADDR_DEVCOUNT1_D0) - int'(ADDR_DEVCOUNT0_D0);
  localparam int ADDR_LOW_W = 26;

  // Lines from both sub-channels
  logic [NUM_SUBCH-1:0] in_adm_valid;
  logic [NUM_SUBCH-1:0][QIDX_W-1:0] in_adm_qidx;
  logic [NUM_SUBCH-1:0][LINE_ADDR_W-1:0] in_adm_line_addr;
  logic [NUM_SUBCH-1:0] in_valid;
  err_line_t [NUM_SUBCH-1:0] in_line;
  dram_loc_t [NUM_SUBCH-1:0] in_loc;
  logic [NUM_SUBCH-1:0][LINE_ADDR_W-1:0] in_line_addr;
  logic [NUM_SUBCH-1:0] in_walk_done;

  // Registered lines
  logic [NUM_SUBCH-1:0] line_valid_q;
  err_line_t [NUM_SUBCH-1:0] line_q;
  dram_loc_t [NUM_SUBCH-1:0] loc_q;
  logic [NUM_SUBCH-1:0][LINE_ADDR_W-1:0] line_addr_q;

  // Line decisions
  logic [NUM_SUBCH-1:0] final_read;
  logic [NUM_SUBCH-1:0] log_push;
  err_log_entry_t [NUM_SUBCH-1:0] log_entry;
  logic [NUM_SUBCH-1:0][NUM_COUNTERS-1:0] count_up;
  logic [NUM_SUBCH-1:0] poison_returned;
  logic [NUM_SUBCH-1:0] fault_valid;
  logic [NUM_SUBCH-1:0][RANK_W-1:0] fault_rank;
  logic [NUM_SUBCH-1:0][DEVICE_IDX_W-1:0] fault_device;

  // Counters
  logic [NUM_SUBCH-1:0][NUM_COUNTERS-1:0][ERR_COUNT_W-1:0] counter_q;
  logic [NUM_SUBCH-1:0][WALK_COUNT_W-1:0] walks_q;

  // Settings
  logic [FAULT_COUNT_W-1:0] mark_count_q;
  logic auto_retire_q;
  logic [SCRUB_CREDIT_W-1:0] scrub_interval_q;
  logic [SCRUB_CREDIT_W-1:0] scrub_promote_q;
  logic [ROW_W-1:0] scrub_rows_q;
  logic [ROW_W-1:0] scrub_row_last_q;
  logic [DEVICE_IDX_W-1:0] retire_device_q;
  logic [RANK_W-1:0] retire_rank_q;
  logic [SUBCH_SEL_W-1:0] retire_subch_q;
  logic overflow_q;

  // Device slots
  logic [NUM_ERR_SLOTS-1:0] slot_marked;
  logic [NUM_ERR_SLOTS-1:0] slot_retired;
  logic [NUM_ERR_SLOTS-1:0][DEVICE_IDX_W-1:0] slot_device;
  logic [NUM_ERR_SLOTS-1:0] slot_candidate;
  logic [NUM_ERR_SLOTS-1:0][DEVICE_IDX_W-1:0] slot_candidate_device;
  logic [NUM_ERR_SLOTS-1:0][NUM_DEVICES-1:0][FAULT_COUNT_W-1:0] fault_count;
  logic event_marked;
  logic event_retired;
  logic event_candidate;

  // Log
  logic log_pop;
  logic log_head_valid;
  err_log_entry_t log_head;
  logic [LOG_PTR_W:0] log_count;
  logic log_dropped;

  // Register access
  logic write_commit;
  logic retire_write;
  logic [DEVICE_IDX_W-1:0] write_retire_device;
  logic [ERR_SLOT_W-1:0] write_retire_slot;
  logic retire_refused;
  logic retire_strobed;
  logic overflow_clear;
  logic read_hit;
  logic [31:0] read_word;

  // Written words seen through their layouts, reserved bits are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  err_ctrl_layout_t write_err_ctrl;
  scrub_ctrl_layout_t write_scrub_ctrl;
  scrub_rows_layout_t write_scrub_rows;
  retire_layout_t write_retire;
  log_status_layout_t log_status_ones;
  /* verilator lint_on UNUSEDSIGNAL */

  // Gather both sub-channels
  assign in_adm_valid = {err_b.adm_valid, err_a.adm_valid};
  assign in_adm_qidx = {err_b.adm_qidx, err_a.adm_qidx};
  assign in_adm_line_addr = {err_b.adm_line_addr, err_a.adm_line_addr};
  assign in_valid = {err_b.line_valid, err_a.line_valid};
  assign in_line = {err_b.line, err_a.line};
  assign in_loc = {err_b.line_loc, err_a.line_loc};
  assign in_walk_done = {err_b.walk_done, err_a.walk_done};

  // Keep the AXI line address of every entry
  for (genvar subch = 0; subch < NUM_SUBCH; subch++) begin : g_addr
    mdc_err_mgr_addr u_addr (
        .clk            (clk),
        .write_valid    (in_adm_valid[subch]),
        .write_qidx     (in_adm_qidx[subch]),
        .write_line_addr(in_adm_line_addr[subch]),
        .read_qidx      (in_line[subch].qidx),
        .read_line_addr (in_line_addr[subch])
    );
  end

  // Register the decoded lines
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_valid_q <= '0;
      line_q <= '0;
      loc_q <= '0;
      line_addr_q <= '0;
    end else begin
      line_valid_q <= in_valid;
      for (int subch = 0; subch < NUM_SUBCH; subch++) begin
        if (in_valid[subch]) begin
          line_q[subch] <= in_line[subch];
          loc_q[subch] <= in_loc[subch];
          line_addr_q[subch] <= in_line_addr[subch];
        end
      end
    end
  end

  // Decide what each line counts and logs
  // The first read of a line that is read again counts nothing but its
  // localized fault, because the re-read gives the final verdict.
  always_comb begin
    for (int subch = 0; subch < NUM_SUBCH; subch++) begin
      // The entry index was used to look up the address a cycle earlier.
      /* verilator lint_off UNUSEDSIGNAL */
      err_line_t line;
      /* verilator lint_on UNUSEDSIGNAL */
      logic corrected;
      logic uncorrectable;
      line = line_q[subch];
      corrected = line.status == DEC_CORR;
      uncorrectable = line.status == DEC_UNCORR;
      final_read[subch] = line_valid_q[subch] && !(uncorrectable && !line.retry);
      log_push[subch] = final_read[subch] && (line.status != DEC_CLEAN || line.retry);
      count_up[subch][COUNT_CORRECTED] = final_read[subch] && corrected;
      count_up[subch][COUNT_UNCORR] = final_read[subch] && uncorrectable;
      count_up[subch][COUNT_RETRY_GOOD] = final_read[subch] && line.retry && !uncorrectable;
      count_up[subch][COUNT_SCRUB_CORRECTED] = final_read[subch] && corrected
          && line.kind == TAG_SCRUB;
      poison_returned[subch] = final_read[subch] && uncorrectable && line.kind == TAG_READ;
      fault_valid[subch] = line_valid_q[subch] && line.localized;
      fault_rank[subch] = loc_q[subch].rank;
      fault_device[subch] = line.device;

      // Build the log entry
      log_entry[subch] = '0;
      case (line.kind)
        TAG_RMW_READ: log_entry[subch].source = LOG_SOURCE_RMW;
        TAG_SCRUB: log_entry[subch].source = LOG_SOURCE_SCRUB;
        default: log_entry[subch].source = LOG_SOURCE_READ;
      endcase
      log_entry[subch].verdict = line.status;
      log_entry[subch].retried = line.retry;
      log_entry[subch].localized = line.localized;
      log_entry[subch].addr_valid = line.kind == TAG_READ;
      log_entry[subch].device = line.device;
      log_entry[subch].codeword = line.codeword;
      log_entry[subch].syndrome = line.syndrome;
      log_entry[subch].loc = loc_q[subch];
      log_entry[subch].loc.subch = SUBCH_SEL_W'(subch);
      log_entry[subch].line_addr = line.kind == TAG_READ ? line_addr_q[subch] : '0;
    end
  end

  // Count errors and walks
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      counter_q <= '0;
      walks_q   <= '0;
    end else begin
      for (int subch = 0; subch < NUM_SUBCH; subch++) begin
        for (int counter = 0; counter < NUM_COUNTERS; counter++) begin
          if (count_up[subch][counter]) begin
            counter_q[subch][counter] <= counter_q[subch][counter] + 1'b1;
          end
        end
        if (in_walk_done[subch]) begin
          walks_q[subch] <= walks_q[subch] + 1'b1;
        end
      end
    end
  end

  // Device counts and retirement
  mdc_err_mgr_dev u_dev (
      .clk             (clk),
      .rst_n           (rst_n),
      .mark_count      (mark_count_q),
      .auto_retire     (auto_retire_q),
      .fault_valid     (fault_valid),
      .fault_rank      (fault_rank),
      .fault_device    (fault_device),
      .retire_valid    (retire_write),
      .retire_slot     (write_retire_slot),
      .retire_device   (write_retire_device),
      .marked          (slot_marked),
      .retired         (slot_retired),
      .device          (slot_device),
      .candidate       (slot_candidate),
      .candidate_device(slot_candidate_device),
      .fault_count     (fault_count),
      .event_marked    (event_marked),
      .event_retired   (event_retired),
      .event_candidate (event_candidate)
  );

  // Send the retired devices to the decoders
  always_comb begin
    for (int rank = 0; rank < NUM_RANKS; rank++) begin
      err_a.erase_valid[rank]  = slot_retired[rank];
      err_a.erase_device[rank] = slot_device[rank];
      err_b.erase_valid[rank]  = slot_retired[NUM_RANKS+rank];
      err_b.erase_device[rank] = slot_device[NUM_RANKS+rank];
    end
  end

  // Error log
  mdc_err_mgr_log u_log (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (log_push),
      .entry     (log_entry),
      .pop       (log_pop),
      .head_valid(log_head_valid),
      .head      (log_head),
      .count     (log_count),
      .dropped   (log_dropped)
  );

  // Raise interrupt events a cycle later
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      int_corr   <= 1'b0;
      int_uncorr <= 1'b0;
      int_poison <= 1'b0;
    end else begin
      int_corr   <= count_up[0][COUNT_CORRECTED] || count_up[1][COUNT_CORRECTED];
      int_uncorr <= count_up[0][COUNT_UNCORR] || count_up[1][COUNT_UNCORR];
      int_poison <= poison_returned != '0;
    end
  end

  assign int_dev_marked = event_marked;
  assign int_dev_retired = event_retired;
  assign int_dev_candidate = event_candidate;
  assign int_log_ovf = log_dropped;

  // Limit the walk to the populated rows
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scrub_row_last_q <= '0;
    end else begin
      logic [ROW_W:0] populated_last;
      populated_last = ((ROW_W + 1)'(1) << row_bits) - 1'b1;
      scrub_row_last_q <= (ROW_W + 1)'(scrub_rows_q) < populated_last ? scrub_rows_q
                                                                      : populated_last[ROW_W-1:0];
    end
  end

  assign err_a.scrub_interval = scrub_interval_q;
  assign err_a.scrub_promote = scrub_promote_q;
  assign err_a.scrub_row_last = scrub_row_last_q;
  assign err_b.scrub_interval = scrub_interval_q;
  assign err_b.scrub_promote = scrub_promote_q;
  assign err_b.scrub_row_last = scrub_row_last_q;

  // Decode register writes
  assign write_commit = csr.commit && csr.write;
  assign write_err_ctrl = csr.wdata;
  assign write_scrub_ctrl = csr.wdata;
  assign write_scrub_rows = csr.wdata;
  assign write_retire = csr.wdata;
  assign log_status_ones = csr.written_ones;

  // Retire only when a lane that holds a RETIRE field is strobed
  assign write_retire_device = write_retire.device;
  assign write_retire_slot = {write_retire.subch, write_retire.rank};
  assign retire_refused = write_retire_device >= DEVICE_IDX_W'(NUM_DEVICES)
      || slot_retired[write_retire_slot];
  assign retire_strobed = (csr.strobe & LANES_RETIRE) != '0;
  assign csr.refuse = csr.access && csr.write && csr.access_addr == ADDR_RETIRE && retire_strobed
      && retire_refused;
  assign retire_write = write_commit && csr.access_addr == ADDR_RETIRE && retire_strobed;
  assign log_pop = write_commit && csr.access_addr == ADDR_LOG_STATUS && log_status_ones.pop;
  assign overflow_clear = write_commit && csr.access_addr == ADDR_LOG_STATUS
      && log_status_ones.overflow;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mark_count_q <= RESET_ERR_CTRL_MARK_COUNT;
      auto_retire_q <= RESET_ERR_CTRL_AUTO_RETIRE;
      scrub_interval_q <= RESET_SCRUB_CTRL_INTERVAL;
      scrub_promote_q <= RESET_SCRUB_CTRL_PROMOTE;
      scrub_rows_q <= RESET_SCRUB_ROWS_LAST;
      retire_device_q <= RESET_RETIRE_DEVICE;
      retire_rank_q <= RESET_RETIRE_RANK;
      retire_subch_q <= RESET_RETIRE_SUBCH;
      overflow_q <= 1'b0;
    end else begin
      if (write_commit && csr.access_addr == ADDR_ERR_CTRL) begin
        mark_count_q  <= write_err_ctrl.mark_count;
        auto_retire_q <= write_err_ctrl.auto_retire;
      end
      if (write_commit && csr.access_addr == ADDR_SCRUB_CTRL) begin
        scrub_interval_q <= write_scrub_ctrl.interval;
        scrub_promote_q  <= write_scrub_ctrl.promote;
      end
      if (write_commit && csr.access_addr == ADDR_SCRUB_ROWS) begin
        scrub_rows_q <= write_scrub_rows.last;
      end
      if (retire_write) begin
        retire_device_q <= write_retire.device;
        retire_rank_q   <= write_retire.rank;
        retire_subch_q  <= write_retire.subch;
      end

      // Clear on write one, but let a new drop win
      if (overflow_clear) begin
        overflow_q <= 1'b0;
      end
      if (log_dropped) begin
        overflow_q <= 1'b1;
      end
    end
  end

  // Return the word at the setup address
  always_comb begin
    err_ctrl_layout_t err_ctrl_read;
    scrub_ctrl_layout_t scrub_ctrl_read;
    scrub_rows_layout_t scrub_rows_read;
    retire_layout_t retire_read;
    log_status_layout_t log_status_read;
    log_info_layout_t log_info_read;
    log_loc_layout_t log_loc_read;
    log_syndrome_layout_t log_syndrome_read;
    log_addr_lo_layout_t log_addr_lo_read;
    log_addr_hi_layout_t log_addr_hi_read;
    scrub_walks_layout_t scrub_walks_read;
    devstate0_layout_t devstate_read;
    devcount_d0_layout_t devcount_low_read;
    devcount_d4_layout_t devcount_mid_read;
    devcount_d8_layout_t devcount_high_read;

    // Settings
    err_ctrl_read = '0;
    err_ctrl_read.mark_count = mark_count_q;
    err_ctrl_read.auto_retire = auto_retire_q;
    scrub_ctrl_read = '0;
    scrub_ctrl_read.interval = scrub_interval_q;
    scrub_ctrl_read.promote = scrub_promote_q;
    scrub_rows_read = '0;
    scrub_rows_read.last = scrub_rows_q;
    retire_read = '0;
    retire_read.device = retire_device_q;
    retire_read.rank = retire_rank_q;
    retire_read.subch = retire_subch_q;

    // Head of the log
    log_status_read = '0;
    log_status_read.count = log_count;
    log_status_read.overflow = overflow_q;
    log_info_read = '0;
    log_info_read.valid = log_head_valid;
    log_info_read.source = log_head.source;
    log_info_read.verdict = log_head.verdict;
    log_info_read.retried = log_head.retried;
    log_info_read.localized = log_head.localized;
    log_info_read.addr_valid = log_head.addr_valid;
    log_info_read.subch = log_head.loc.subch;
    log_info_read.rank = log_head.loc.rank;
    log_info_read.device = log_head.device;
    log_info_read.codeword = log_head.codeword;
    log_loc_read = '0;
    log_loc_read.col = log_head.loc.col;
    log_loc_read.bank = log_head.loc.bank;
    log_loc_read.bg = log_head.loc.bg;
    log_loc_read.row = log_head.loc.row;
    log_syndrome_read = '0;
    log_syndrome_read.s1 = log_head.syndrome[SYMBOL_W-1:0];
    log_syndrome_read.s2 = log_head.syndrome[SYNDROME_W-1:SYMBOL_W];
    log_addr_lo_read = '0;
    log_addr_lo_read.addr = log_head.line_addr[ADDR_LOW_W-1:0];
    log_addr_hi_read = '0;
    log_addr_hi_read.addr = log_head.line_addr[LINE_ADDR_W-1:ADDR_LOW_W];
    scrub_walks_read.a = walks_q[0];
    scrub_walks_read.b = walks_q[1];

    read_hit = 1'b1;
    read_word = '0;
    case (csr.addr)
      ADDR_ERR_CTRL:     read_word = err_ctrl_read;
      ADDR_SCRUB_CTRL:   read_word = scrub_ctrl_read;
      ADDR_SCRUB_ROWS:   read_word = scrub_rows_read;
      ADDR_RETIRE:       read_word = retire_read;
      ADDR_LOG_STATUS:   read_word = log_status_read;
      ADDR_LOG_INFO:     read_word = log_info_read;
      ADDR_LOG_LOC:      read_word = log_loc_read;
      ADDR_LOG_SYNDROME: read_word = log_syndrome_read;
      ADDR_LOG_ADDR_LO:  read_word = log_addr_lo_read;
      ADDR_LOG_ADDR_HI:  read_word = log_addr_hi_read;
      ADDR_SCRUB_WALKS:  read_word = scrub_walks_read;
      default: begin
        read_hit = 1'b0;
        for (int subch = 0; subch < NUM_SUBCH; subch++) begin
          for (int counter = 0; counter < NUM_COUNTERS; counter++) begin
            if (csr.addr == ADDR_ERRCNT0_CORRECTED + 16'(ERRCNT_STRIDE * subch + COUNTER_STRIDE * counter)) begin
              read_hit  = 1'b1;
              read_word = counter_q[subch][counter];
            end
          end
        end

        // Device state and fault counts of each slot
        for (int slot = 0; slot < NUM_ERR_SLOTS; slot++) begin
          devstate_read = '0;
          devstate_read.marked = slot_marked[slot];
          devstate_read.retired = slot_retired[slot];
          devstate_read.device = slot_device[slot];
          devstate_read.candidate = slot_candidate[slot];
          devstate_read.candidate_device = slot_candidate_device[slot];
          devcount_low_read.dev0 = fault_count[slot][0];
          devcount_low_read.dev1 = fault_count[slot][1];
          devcount_low_read.dev2 = fault_count[slot][2];
          devcount_low_read.dev3 = fault_count[slot][3];
          devcount_mid_read.dev4 = fault_count[slot][4];
          devcount_mid_read.dev5 = fault_count[slot][5];
          devcount_mid_read.dev6 = fault_count[slot][6];
          devcount_mid_read.dev7 = fault_count[slot][7];
          devcount_high_read = '0;
          devcount_high_read.dev8 = fault_count[slot][8];
          devcount_high_read.dev9 = fault_count[slot][9];
          if (csr.addr == ADDR_DEVSTATE0 + 16'(DEVSTATE_STRIDE * slot)) begin
            read_hit  = 1'b1;
            read_word = devstate_read;
          end
          if (csr.addr == ADDR_DEVCOUNT0_D0 + 16'(DEVCOUNT_STRIDE * slot)) begin
            read_hit  = 1'b1;
            read_word = devcount_low_read;
          end
          if (csr.addr == ADDR_DEVCOUNT0_D4 + 16'(DEVCOUNT_STRIDE * slot)) begin
            read_hit  = 1'b1;
            read_word = devcount_mid_read;
          end
          if (csr.addr == ADDR_DEVCOUNT0_D8 + 16'(DEVCOUNT_STRIDE * slot)) begin
            read_hit  = 1'b1;
            read_word = devcount_high_read;
          end
        end
      end
    endcase
  end

  assign csr.hit = read_hit;
  assign csr.hit_static = 1'b0;
  assign csr.rdata = read_word;

endmodule
