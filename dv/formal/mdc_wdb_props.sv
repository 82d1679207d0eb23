// Write data buffer properties

module mdc_wdb_props
  import mdc_pkg::*;
#(
    parameter logic [LINE_MASK_W-1:0] CHECKED_LANES = '1
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   adm_valid,
    input logic                   adm_ready,
    input logic [     QIDX_W-1:0] adm_idx,
    input logic [     LINE_W-1:0] adm_data,
    input logic [LINE_MASK_W-1:0] adm_mask,
    input logic                   egr_valid,
    input logic [     QIDX_W-1:0] egr_idx,
    input logic                   egr_merge,
    input logic [MERGE_IDX_W-1:0] egr_merge_idx,
    input logic                   egr_rvalid,
    input logic [     LINE_W-1:0] egr_rdata,
    input logic                   egr_poison,
    input logic                   mrg_valid,
    input logic [MERGE_IDX_W-1:0] mrg_idx,
    input logic [     LINE_W-1:0] mrg_data,
    input logic                   mrg_poison,
    input logic                   wb_announce,
    input logic                   wb_valid,
    input logic [     QIDX_W-1:0] wb_idx,
    input logic [     LINE_W-1:0] wb_data,
    input logic                   ram_ce,
    input logic                   ram_we,
    input logic [     QIDX_W-1:0] ram_addr
);

  localparam int BYTE_W = 8;
  localparam int HOLD_W = 3;

  // Choose the watched lines
  // The solver watches one symbolic entry and one symbolic merge line, while
  // the simulator keeps a copy of every line.
`ifdef FORMAL
  localparam int LINE_SLOTS = 1;
  localparam int MERGE_SLOTS = 1;

  // Hold the watched indices in flops that are never reset or loaded, so
  // the solver picks them at the start. The frontend drops anyconst.
  logic [QIDX_W-1:0] watch_idx;
  logic [MERGE_IDX_W-1:0] watch_merge_idx;

  always_ff @(posedge clk) begin
    watch_idx <= watch_idx;
    watch_merge_idx <= watch_merge_idx;
  end

  logic adm_watched;
  logic egr_watched;
  logic egr_merge_watched;
  logic mrg_watched;
  logic wb_watched;

  assign adm_watched = (adm_idx == watch_idx);
  assign wb_watched = (wb_idx == watch_idx);
  assign egr_watched = (egr_idx == watch_idx);
  assign egr_merge_watched = (egr_merge_idx == watch_merge_idx);
  assign mrg_watched = (mrg_idx == watch_merge_idx);

  logic [QIDX_W-1:0] adm_slot;
  logic [QIDX_W-1:0] egr_slot;
  logic [MERGE_IDX_W-1:0] egr_merge_slot;
  logic [MERGE_IDX_W-1:0] mrg_slot;
  logic [QIDX_W-1:0] wb_slot;

  assign adm_slot = '0;
  assign wb_slot = '0;
  assign egr_slot = '0;
  assign egr_merge_slot = '0;
  assign mrg_slot = '0;

  logic [QIDX_W-1:0] slot_idx[LINE_SLOTS];

  assign slot_idx[0] = watch_idx;
`else
  localparam int LINE_SLOTS = QDEPTH;
  localparam int MERGE_SLOTS = MERGE_DEPTH;

  logic adm_watched;
  logic egr_watched;
  logic egr_merge_watched;
  logic mrg_watched;
  logic wb_watched;

  assign adm_watched = 1'b1;
  assign wb_watched = 1'b1;
  assign egr_watched = 1'b1;
  assign egr_merge_watched = 1'b1;
  assign mrg_watched = 1'b1;

  logic [QIDX_W-1:0] adm_slot;
  logic [QIDX_W-1:0] egr_slot;
  logic [MERGE_IDX_W-1:0] egr_merge_slot;
  logic [MERGE_IDX_W-1:0] mrg_slot;
  logic [QIDX_W-1:0] wb_slot;

  assign adm_slot = adm_idx;
  assign wb_slot = wb_idx;
  assign egr_slot = egr_idx;
  assign egr_merge_slot = egr_merge_idx;
  assign mrg_slot = mrg_idx;

  logic [QIDX_W-1:0] slot_idx[LINE_SLOTS];

  for (genvar slot = 0; slot < LINE_SLOTS; slot++) begin : g_slot_idx
    assign slot_idx[slot] = QIDX_W'(slot);
  end
`endif

  // Count the lines each entry holds
  // A line is taken at admission or write-back and given up when the buffer
  // writes it into the RAM. An admission takes the place of a line that its
  // entry still holds, and so does a write-back when the held line is not
  // written in that cycle. The RAM must never sit idle while a line is held.
  logic [HOLD_W-1:0] held_q[LINE_SLOTS];
  logic [HOLD_W-1:0] taken[LINE_SLOTS];
  logic [HOLD_W-1:0] given[LINE_SLOTS];
  logic line_freed_twice;
  logic line_taken_twice;
  logic line_not_freed;

  always_comb begin
    line_freed_twice = 1'b0;
    line_taken_twice = 1'b0;
    line_not_freed   = 1'b0;
    for (int slot = 0; slot < LINE_SLOTS; slot++) begin
      taken[slot] = HOLD_W'(adm_valid && adm_idx == slot_idx[slot])
          + HOLD_W'(wb_valid && wb_idx == slot_idx[slot]);
      given[slot] = HOLD_W'(ram_ce && ram_we && ram_addr == slot_idx[slot]);
      if (held_q[slot] != '0 && ((adm_valid && adm_idx == slot_idx[slot])
          || (wb_valid && wb_idx == slot_idx[slot] && given[slot] == '0))) begin
        given[slot] = given[slot] + 1'b1;
      end
      if (given[slot] > held_q[slot] + taken[slot]) begin
        line_freed_twice = 1'b1;
      end
      if (given[slot] + 1 < held_q[slot] + taken[slot]) begin
        line_taken_twice = 1'b1;
      end
      if (held_q[slot] != '0 && given[slot] == '0 && !egr_valid && !(ram_ce && ram_we)) begin
        line_not_freed = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int slot = 0; slot < LINE_SLOTS; slot++) begin
        held_q[slot] <= '0;
      end
    end else begin
      for (int slot = 0; slot < LINE_SLOTS; slot++) begin
        held_q[slot] <= held_q[slot] + taken[slot] - given[slot];
      end
    end
  end

  // Shadow lines
  logic line_valid_q[LINE_SLOTS];
  logic [LINE_W-1:0] line_data_q[LINE_SLOTS];
  logic [LINE_MASK_W-1:0] line_mask_q[LINE_SLOTS];
  logic merge_valid_q[MERGE_SLOTS];
  logic [LINE_W-1:0] merge_data_q[MERGE_SLOTS];
  logic merge_poison_q[MERGE_SLOTS];

  // Expected egress results
  logic adm_ready_q;
  logic egr_valid_q;
  logic wb_announce_q;
  logic wb_valid_q;
  logic [WDB_READ_LATENCY-1:0] egr_history_q;
  logic line_known;
  logic merge_known;
  logic merge_same_cycle;
  logic [LINE_W-1:0] merge_now;
  logic merge_poison_now;
  logic [LINE_MASK_W-1:0] expect_care;
  logic [LINE_W-1:0] expect_data;
  logic expect_poison_known;
  logic expect_poison;
  logic [LINE_MASK_W-1:0] care_q[WDB_READ_LATENCY];
  logic [LINE_W-1:0] data_q[WDB_READ_LATENCY];
  logic poison_known_q[WDB_READ_LATENCY];
  logic poison_q[WDB_READ_LATENCY];
  logic [LINE_W-1:0] care_bits;
  logic data_match;
  logic poison_match;

  // Record the last cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      adm_ready_q <= 1'b0;
      egr_valid_q <= 1'b0;
      wb_announce_q <= 1'b0;
      wb_valid_q <= 1'b0;
    end else begin
      adm_ready_q <= adm_ready;
      egr_valid_q <= egr_valid;
      wb_announce_q <= wb_announce;
      wb_valid_q <= wb_valid;
    end
  end

  // Remember an admission parked by egress
  // It must be written into the RAM in the next cycle, whatever egress and
  // write-backs do then.
  logic parked_q;
  logic [QIDX_W-1:0] parked_idx_q;
  logic parked_written;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      parked_q <= 1'b0;
      parked_idx_q <= '0;
    end else begin
      parked_q <= adm_valid && egr_valid;
      parked_idx_q <= adm_idx;
    end
  end

  assign parked_written = !parked_q || (ram_ce && ram_we && ram_addr == parked_idx_q);

  // Mark every entry admitted or written back since reset
  // Egress may read only such an entry. Until then the entry's stored mask
  // is undefined and its full-mask flag holds its reset value, so no read may
  // depend on them.
  logic [QDEPTH-1:0] entry_written_q;
  logic egress_entry_written;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_written_q <= '0;
    end else begin
      if (adm_valid) begin
        entry_written_q[adm_idx] <= 1'b1;
      end
      if (wb_valid) begin
        entry_written_q[wb_idx] <= 1'b1;
      end
    end
  end

  assign egress_entry_written = !egr_valid || entry_written_q[egr_idx];

  // Copy every admission and merge line
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int slot = 0; slot < LINE_SLOTS; slot++) begin
        line_valid_q[slot] <= 1'b0;
      end
      for (int slot = 0; slot < MERGE_SLOTS; slot++) begin
        merge_valid_q[slot] <= 1'b0;
      end
    end else begin
      if (adm_valid && adm_watched) begin
        line_valid_q[adm_slot] <= 1'b1;
      end
      if (wb_valid && wb_watched) begin
        line_valid_q[wb_slot] <= 1'b1;
      end
      if (mrg_valid && mrg_watched) begin
        merge_valid_q[mrg_slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (adm_valid && adm_watched) begin
      line_data_q[adm_slot] <= adm_data;
      line_mask_q[adm_slot] <= adm_mask;
    end
    if (wb_valid && wb_watched) begin
      line_data_q[wb_slot] <= wb_data;
      line_mask_q[wb_slot] <= '1;
    end
    if (mrg_valid && mrg_watched) begin
      merge_data_q[mrg_slot]   <= mrg_data;
      merge_poison_q[mrg_slot] <= mrg_poison;
    end
  end

  // Build the expected line at the egress request
  // An admission in the egress cycle itself is not yet visible, but a merge
  // line written in that cycle is, because the merge line is read one cycle
  // later than the entry.
  assign line_known = egr_watched && line_valid_q[egr_slot];
  assign merge_same_cycle = mrg_valid && (mrg_idx == egr_merge_idx);
  assign merge_known = egr_merge && egr_merge_watched
      && (merge_same_cycle || merge_valid_q[egr_merge_slot]);
  assign merge_now = merge_same_cycle ? mrg_data : merge_data_q[egr_merge_slot];
  assign merge_poison_now = merge_same_cycle ? mrg_poison : merge_poison_q[egr_merge_slot];

  always_comb begin
    for (int byte_index = 0; byte_index < LINE_MASK_W; byte_index++) begin
      if (!egr_merge || line_mask_q[egr_slot][byte_index]) begin
        expect_care[byte_index] = line_known;
        expect_data[BYTE_W*byte_index+:BYTE_W] = line_data_q[egr_slot][BYTE_W*byte_index+:BYTE_W];
      end else begin
        expect_care[byte_index] = line_known && merge_known;
        expect_data[BYTE_W*byte_index+:BYTE_W] = merge_now[BYTE_W*byte_index+:BYTE_W];
      end
    end
  end

  assign expect_poison_known = !egr_merge || merge_known;
  assign expect_poison = egr_merge && merge_poison_now;

  // Carry the expectation to the result
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      egr_history_q <= '0;
      for (int stage = 0; stage < WDB_READ_LATENCY; stage++) begin
        care_q[stage] <= '0;
        poison_known_q[stage] <= 1'b0;
      end
    end else begin
      egr_history_q <= {egr_history_q[WDB_READ_LATENCY-2:0], egr_valid};
      care_q[0] <= egr_valid ? expect_care : '0;
      poison_known_q[0] <= egr_valid && expect_poison_known;
      for (int stage = 1; stage < WDB_READ_LATENCY; stage++) begin
        care_q[stage] <= care_q[stage-1];
        poison_known_q[stage] <= poison_known_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    data_q[0]   <= expect_data;
    poison_q[0] <= expect_poison;
    for (int stage = 1; stage < WDB_READ_LATENCY; stage++) begin
      data_q[stage]   <= data_q[stage-1];
      poison_q[stage] <= poison_q[stage-1];
    end
  end

  // Compare the returned line
  always_comb begin
    for (int byte_index = 0; byte_index < LINE_MASK_W; byte_index++) begin
      care_bits[BYTE_W*byte_index+:BYTE_W] = {BYTE_W{care_q[WDB_READ_LATENCY-1][byte_index]
          && CHECKED_LANES[byte_index]}};
    end
  end

  assign data_match = (((egr_rdata ^ data_q[WDB_READ_LATENCY-1]) & care_bits) == '0);
  assign poison_match = !poison_known_q[WDB_READ_LATENCY-1]
      || (egr_poison == poison_q[WDB_READ_LATENCY-1]);

  // Count the cycles that admission has been closed
  localparam int RUN_W = $clog2(WDB_ADMIT_BOUND + 1);
  localparam int LOAD_W = $clog2(WDB_LOAD_MAX + 4);

  logic [RUN_W-1:0] closed_run_q;
  logic admission_reopened;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      closed_run_q <= '0;
    end else if (adm_ready) begin
      closed_run_q <= '0;
    end else if (closed_run_q != RUN_W'(WDB_ADMIT_BOUND)) begin
      closed_run_q <= closed_run_q + 1'b1;
    end
  end

  assign admission_reopened = adm_ready || closed_run_q < RUN_W'(WDB_ADMIT_BOUND);

  // Track the data-bus load of egress reads and decoded lines
  // Each stands for one burst of two cycles on the sub-channel's data bus, and
  // every decoded line that may be written back is announced.
  logic [LOAD_W-1:0] load_q;
  logic [LOAD_W-1:0] load_next;
  logic load_in_limit;

  always_comb begin
    load_next = load_q + LOAD_W'(2 * egr_valid) + LOAD_W'(2 * wb_announce);
    if (load_next != '0) begin
      load_next = load_next - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_q <= '0;
    end else begin
      load_q <= load_next;
    end
  end

  assign load_in_limit = load_next <= LOAD_W'(WDB_LOAD_MAX);

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  // Start in reset and hold the inputs idle through any reset
  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
    if (!rst_n) begin
      assume (!adm_valid);
      assume (!egr_valid);
      assume (!mrg_valid);
      assume (!wb_announce);
      assume (!wb_valid);
    end
  end

  // Keep to the users' rules
  always_comb begin
    if (started_q && rst_n) begin
      assume (!adm_valid || adm_ready_q);
      assume (!egr_valid || !egr_valid_q);

      // A write-back is announced, comes at most every other cycle like
      // decoded lines, and never meets the egress read of its own entry
      assume (!wb_valid || wb_announce_q);
      assume (!wb_valid || !wb_valid_q);
      assume (!wb_announce || !wb_announce_q);
      assume (!(wb_valid && egr_valid && wb_idx == egr_idx));
      assume (egress_entry_written);

      // An entry is admitted only after its last egress read, never with it,
      // and a write-back comes for a queued read, never for an entry being admitted
      assume (!(adm_valid && egr_valid && adm_idx == egr_idx));
      assume (!(adm_valid && wb_valid && adm_idx == wb_idx));
    end
  end

  // Check that every line is taken once and given up once
  always_comb begin
    if (started_q && rst_n) begin
      assert (!line_freed_twice);
      assert (!line_taken_twice);
      assert (!line_not_freed);
      assert (parked_written);
    end
  end

  // Reach a write-back to the entry of a parked admission
  always_comb begin
    if (started_q && rst_n) begin
      cover (parked_q && wb_valid && wb_idx == parked_idx_q && parked_idx_q == slot_idx[0]);
    end
  end

`ifdef ADMISSION_BOUND
  // Keep egress and write-backs within the data bus, and check the bound
  always_comb begin
    if (started_q && rst_n) begin
      assume (load_in_limit);
      assert (admission_reopened);
    end
  end

  // Reach the longest closed run
  always_comb begin
    if (started_q && rst_n) begin
      cover (!adm_ready && closed_run_q == RUN_W'(WDB_ADMIT_BOUND - 1));
    end
  end
`endif

`ifndef OWNERSHIP_ONLY
  // Check latency, data and poison
  always_comb begin
    if (started_q && rst_n) begin
      assert (egr_rvalid == egr_history_q[WDB_READ_LATENCY-1]);
      assert (data_match);
      assert (poison_match);
    end
  end

  // Reach a fully checked merged read
  always_comb begin
    if (started_q && rst_n) begin
      cover (egr_rvalid && egr_poison && (care_q[WDB_READ_LATENCY-1] == '1));
    end
  end
`endif
`else
  // Keep to the users' rules
  a_admission_follows_ready :
  assert property (@(posedge clk) disable iff (!rst_n) !adm_valid || adm_ready_q)
  else $fatal(1, "%m failed");

  a_announce_not_back_to_back :
  assert property (@(posedge clk) disable iff (!rst_n) !wb_announce || !wb_announce_q)
  else $fatal(1, "%m failed");

  a_egress_not_back_to_back :
  assert property (@(posedge clk) disable iff (!rst_n) !egr_valid || !egr_valid_q)
  else $fatal(1, "%m failed");

  a_egress_reads_written_entry :
  assert property (@(posedge clk) disable iff (!rst_n) egress_entry_written)
  else $fatal(1, "%m failed");

  a_admission_misses_egress_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(adm_valid && egr_valid && adm_idx == egr_idx))
  else $fatal(1, "%m failed");

  a_admission_misses_write_back_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(adm_valid && wb_valid && adm_idx == wb_idx))
  else $fatal(1, "%m failed");

  // Check latency, data and poison
  a_egress_latency_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      egr_rvalid == egr_history_q[WDB_READ_LATENCY-1])
  else $fatal(1, "%m failed");

  a_egress_newest_data :
  assert property (@(posedge clk) disable iff (!rst_n) data_match)
  else $fatal(1, "%m failed");

  a_egress_poison :
  assert property (@(posedge clk) disable iff (!rst_n) poison_match)
  else $fatal(1, "%m failed");

  // Check that every line is taken once and given up once
  a_line_never_freed_twice :
  assert property (@(posedge clk) disable iff (!rst_n) !line_freed_twice)
  else $fatal(1, "%m failed");

  a_line_never_taken_twice :
  assert property (@(posedge clk) disable iff (!rst_n) !line_taken_twice)
  else $fatal(1, "%m failed");

  a_line_freed_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) !line_not_freed)
  else $fatal(1, "%m failed");

  a_parked_admission_written_next_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) parked_written)
  else $fatal(1, "%m failed");

  // Check the data-bus load and the admission bound
  a_bus_load_in_limit :
  assert property (@(posedge clk) disable iff (!rst_n) load_in_limit)
  else $fatal(1, "%m failed");

  a_admission_reopened :
  assert property (@(posedge clk) disable iff (!rst_n) admission_reopened)
  else $fatal(1, "%m failed");
`endif

endmodule
