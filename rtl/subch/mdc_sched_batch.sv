// Read and write batch control

module mdc_sched_batch
  import mdc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // Only the batch limits and watermarks are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input sched_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    mdc_qsched_if.sched queue,

    // Oldest starved entry, ready if a merge line is free next cycle, and its kind
    input logic head_ready_line,
    input logic head_merge,
    input logic head_write,

    input logic drain_any,
    input logic issued_col,
    output logic write_mode
);

  localparam int BATCH_W = 8;
  localparam int CYCLE_W = $bits(cfg.batch_cycles_max);

  typedef enum logic {
    MODE_READ,
    MODE_WRITE
  } batch_mode_e;

  batch_mode_e mode_q;
  logic [BATCH_W-1:0] batch_cmds_q;
  logic [CYCLE_W-1:0] batch_cycles_q;
  logic switch_mode;
  logic [1:0] switch_by_merge;
  logic [QDEPTH-1:0] ready_hits;
  logic [QDEPTH-1:0] merge_hits;

  assign write_mode = mode_q == MODE_WRITE;

  // Find row hits of the batch direction that can issue
  // Read-modify-write reads are gathered apart, so that the late merge state joins after the
  // reduction and not ahead of it.
  always_comb begin
    for (int entry = 0; entry < QDEPTH; entry++) begin
      logic hit;
      hit = (write_mode ? queue.col_write[entry] : queue.col_read[entry])
          && queue.row_hit[entry] && queue.hazard_clear[entry];
      ready_hits[entry] = hit && !queue.rmw_read[entry];
      merge_hits[entry] = hit && queue.rmw_read[entry];
    end
  end

  // Switch between read and write batches
  // The turn is formed for both values of the next cycle's merge state, which arrives late,
  // and that state selects one. It is cycle-exact, as the registered one moves the turn when
  // a line is taken or freed.
  always_comb begin
    for (int merge = 0; merge < 2; merge++) begin
      logic hit_ready;
      logic head_ready;
      logic head_own;
      logic write_count_zero;
      logic batch_min_done;
      logic cycles_done;
      logic head_blocks;
      hit_ready = ready_hits != '0 || (merge_hits != '0 && merge == 1);
      // Without a free line a read-modify-write head yields
      head_ready = head_ready_line && (merge == 1 || !head_merge);
      head_own = head_ready && head_write == write_mode;
      write_count_zero = queue.write_ready_count == '0;
      batch_min_done = batch_cmds_q >= cfg.batch_min;
      cycles_done = batch_cycles_q >= cfg.batch_cycles_max;
      // A batch of the other direction without a row hit that can issue turns at once. Its
      // misses may need the bank that the head keeps or wants, and its hits may wait on the
      // head through a hazard, so it could otherwise sit idle until the cycle limit.
      head_blocks = head_ready && !head_own && !hit_ready;
      // A batch of the head's direction runs until the head has issued, unless a refresh
      // drains, its own requests run out or it reaches the cycle limit. A batch of the other
      // direction turns after its minimum length, because the head presses.
      if (mode_q == MODE_READ) begin
        // A read batch that has reads waiting runs its minimum length before the high
        // watermark ends it, or a steady write stream would end every read batch at once.
        // While either rank drains for a refresh, waiting reads keep the bus from writes
        switch_by_merge[merge] = !write_count_zero && !(drain_any && queue.read_waiting) && (
            !queue.read_waiting || cycles_done || head_blocks || (!head_own && (
            (queue.write_ready_count >= cfg.wr_high && batch_min_done) || queue.merge_pressing
            || (batch_min_done && queue.write_pressing)
            || batch_cmds_q >= cfg.rd_batch_max)));
      end else begin
        switch_by_merge[merge] = write_count_zero || (queue.read_waiting && (drain_any
            || cycles_done || head_blocks || (!head_own && (queue.write_ready_count <= cfg.wr_low
            || batch_cmds_q >= cfg.wr_batch_max
            || (batch_min_done && queue.read_pressing)))));
      end
    end
  end

  assign switch_mode = switch_by_merge[queue.merge_free_next];

  // Count the commands and cycles of the batch
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mode_q <= MODE_READ;
      batch_cmds_q <= '0;
      batch_cycles_q <= '0;
    end else if (switch_mode) begin
      mode_q <= mode_q == MODE_READ ? MODE_WRITE : MODE_READ;
      batch_cmds_q <= '0;
      batch_cycles_q <= '0;
    end else begin
      if (issued_col && batch_cmds_q != '1) begin
        batch_cmds_q <= batch_cmds_q + BATCH_W'(1);
      end
      if (batch_cycles_q != '1) begin
        batch_cycles_q <= batch_cycles_q + CYCLE_W'(1);
      end
    end
  end

endmodule
