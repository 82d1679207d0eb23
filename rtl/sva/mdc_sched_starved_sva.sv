// Starved request row and bank checker

module mdc_sched_starved_sva
  import mdc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [15:0] age_cap,
    input logic freeze,

    // Admission and issue
    input logic adm_valid,
    input logic [QIDX_W-1:0] adm_idx,
    // Only the location, kind and first-class flag of a line are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input line_req_t adm_line,
    input dfi_cmd_t col_cmd,
    input dfi_cmd_t row_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic col_valid,
    input logic [QIDX_W-1:0] col_idx,
    input logic row_valid,
    input logic merge_free_next,

    // Verdicts and write completion
    input logic dec_valid,
    input logic [QIDX_W-1:0] dec_idx,
    input line_action_e dec_action,
    input logic ack_valid,
    input logic [QIDX_W-1:0] ack_idx,
    input logic out_valid,
    input logic [QIDX_W-1:0] out_idx
);

  localparam int AGE_W = 17;
  localparam logic [AGE_W-1:0] AGE_MAX = '1;
  localparam int SEQ_W = 32;

  // Rules hold from the fourth cycle after an entry became starved
  localparam int GRACE = 4;
  localparam int GRACE_W = 3;
  localparam logic [GRACE_W-1:0] GRACE_MAX = GRACE_W'(GRACE);

  // The oldest's own rules hold from the fourth cycle after the oldest before it issued
  localparam logic [GRACE_W-1:0] HANDOVER_MAX = GRACE_W'(GRACE - 1);

  // A waiting entry keeps its rights for commands up to the third cycle after it stops being starved
  localparam int KEPT = GRACE;

  typedef enum logic [1:0] {
    FAULT_NONE,
    FAULT_PRE,
    FAULT_AUTO_PRE,
    FAULT_ACT
  } fault_e;

  typedef struct packed {
    logic [SUBCH_SEL_W-1:0] subch;
    logic [BANK_ID_W-1:0] bank;
    logic [ROW_W-1:0] row;
    logic [COL_W-1:0] col;
  } place_t;

  logic [QDEPTH-1:0] held;
  logic [QDEPTH-1:0] free_now;
  logic [QDEPTH-1:0] waiting_q;
  logic [QDEPTH-1:0] reread_q;
  logic [QDEPTH-1:0] waited_on_q;
  logic [QDEPTH-1:0] first_class_q;
  logic [QDEPTH-1:0][AGE_W-1:0] age_q;
  logic [QDEPTH-1:0][GRACE_W-1:0] starved_for_q;
  logic [QDEPTH-1:0][SEQ_W-1:0] seq_q;
  place_t [QDEPTH-1:0] places_q;
  logic [SEQ_W-1:0] next_seq_q;
  logic [GRACE_W-1:0] handover_q;
  logic [QDEPTH-1:0] waited_now;
  logic [QDEPTH-1:0] starved;
  logic adm_first_class;
  logic [QDEPTH-1:0] surely;
  logic [QDEPTH-1:0][KEPT-1:0] starved_history_q;
  logic [QDEPTH-1:0] kept;
  logic [15:0] age_cap_q;
  logic oldest_found;
  logic [QIDX_W-1:0] oldest;
  logic [SEQ_W-1:0] oldest_seq;
  logic oldest_valid_q;
  logic oldest_left;
  logic [QIDX_W-1:0] oldest_idx_q;
  logic [SEQ_W-1:0] oldest_seq_q;
  logic [NUM_BANKS_TOTAL-1:0] open_q;
  logic [NUM_BANKS_TOTAL-1:0][ROW_W-1:0] open_row_q;
  place_t adm_place;

  fault_e fault_q;
  logic [QIDX_W-1:0] fault_idx_q;
  logic [BANK_ID_W-1:0] fault_bank_q;
  logic [ROW_W-1:0] fault_row_q;
  logic [AGE_W-1:0] fault_age_q;
  logic [3:0] fault_cause_q;
  logic fault_oldest_q;
  logic [QDEPTH-1:0] rmw_read_q;
  logic [2:0] merge_free_history_q;
  logic merge_held;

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

  // Locate a line by its DRAM place, because every scrub line carries line address 0
  assign adm_place = '{
          subch: adm_line.loc.subch,
          bank: {adm_line.loc.rank, adm_line.loc.bg, adm_line.loc.bank},
          row: adm_line.loc.row,
          col: adm_line.loc.col
      };

  // Take a first-class line (a port line past the cap or a promoted scrub line) as starved
  assign adm_first_class = adm_line.starved;

  // Judge starvation as it stands in this cycle
  // Ages count the queue write of the admission as cycle 0. A younger line waits on its elder from
  // the cycle of its own queue write, and a first-class line is starved from that cycle, which the
  // count of starved cycles takes in at the queue write. A re-read or a returned write waits again
  // from the cycle after its verdict.
  // A new cap applies from the second cycle after the register takes it, so ages are judged
  // against the cap of the cycle before.
  always_comb begin
    for (int entry = 0; entry < QDEPTH; entry++) begin
      waited_now[entry] = adm_valid && held[entry] && !free_now[entry] && places_q[entry] == adm_place;
      starved[entry] = waiting_q[entry] && (age_q[entry] > AGE_W'(age_cap_q) || reread_q[entry]
          || waited_on_q[entry] || waited_now[entry] || first_class_q[entry]);
      surely[entry] = starved[entry] && starved_for_q[entry] == GRACE_MAX;
      kept[entry] = starved[entry] || (waiting_q[entry] && starved_history_q[entry] != '0);
    end
  end

  // Follow every entry from admission to free
  // Ages run through a replay freeze, as in the queue, but the grace, the handover count and the
  // merge history stand still, so the command held through the freeze is judged as in the first
  // frozen cycle. An entry that turns starved in a freeze takes its first step of grace there, as
  // a first-class entry admitted then does, so its rules start in cycle A + 5 + S.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting_q <= '0;
      reread_q <= '0;
      waited_on_q <= '0;
      first_class_q <= '0;
      age_q <= '0;
      starved_for_q <= '0;
      starved_history_q <= '0;
      age_cap_q <= '0;
      seq_q <= '0;
      places_q <= '0;
      next_seq_q <= '0;
      rmw_read_q <= '0;
    end else begin
      age_cap_q <= age_cap;
      if (adm_valid) begin
        next_seq_q <= next_seq_q + 1'b1;
      end

      for (int entry = 0; entry < QDEPTH; entry++) begin
        if (age_q[entry] != AGE_MAX) begin
          age_q[entry] <= age_q[entry] + 1'b1;
        end
        if (!freeze) begin
          starved_history_q[entry] <= {starved_history_q[entry][KEPT-2:0], starved[entry]};
        end
        if (!starved[entry]) begin
          starved_for_q[entry] <= '0;
        end else if (starved_for_q[entry] == '0) begin
          starved_for_q[entry] <= GRACE_W'(1);
        end else if (!freeze && starved_for_q[entry] != GRACE_MAX) begin
          starved_for_q[entry] <= starved_for_q[entry] + 1'b1;
        end

        if (waited_now[entry]) begin
          waited_on_q[entry] <= 1'b1;
        end

        if (col_valid && col_idx == QIDX_W'(entry)) begin
          waiting_q[entry] <= 1'b0;
          reread_q[entry] <= 1'b0;
          starved_history_q[entry] <= '0;
        end

        // Wait again for a re-read, a merged write or a write-back
        if (dec_valid && dec_idx == QIDX_W'(entry) && dec_action != ACTION_FREE) begin
          waiting_q[entry] <= 1'b1;
          reread_q[entry]  <= dec_action == ACTION_RETRY;
        end

        // Keep a read-modify-write a read until its merge
        if (dec_valid && dec_idx == QIDX_W'(entry) && dec_action != ACTION_RETRY) begin
          rmw_read_q[entry] <= 1'b0;
        end

        if (free_now[entry]) begin
          waiting_q[entry] <= 1'b0;
          reread_q[entry] <= 1'b0;
          waited_on_q[entry] <= 1'b0;
          first_class_q[entry] <= 1'b0;
        end

        if (adm_valid && adm_idx == QIDX_W'(entry)) begin
          waiting_q[entry] <= 1'b1;
          reread_q[entry] <= 1'b0;
          waited_on_q[entry] <= 1'b0;
          first_class_q[entry] <= adm_first_class;
          age_q[entry] <= AGE_W'(1);
          starved_for_q[entry] <= GRACE_W'(adm_first_class);
          starved_history_q[entry] <= '0;
          seq_q[entry] <= next_seq_q;
          places_q[entry] <= adm_place;
          rmw_read_q[entry] <= adm_line.kind == LINE_RMW;
        end
      end
    end
  end

  // Find the oldest starved entry
  always_comb begin
    oldest_found = 1'b0;
    oldest = '0;
    oldest_seq = '0;
    for (int entry = 0; entry < QDEPTH; entry++) begin
      if (starved[entry] && (!oldest_found || seq_q[entry] < oldest_seq)) begin
        oldest_found = 1'b1;
        oldest = QIDX_W'(entry);
        oldest_seq = seq_q[entry];
      end
    end
  end

  // Count the cycles since the oldest starved entry issued its column command
  // Hand over also when the oldest of the last cycle waits on but is no longer starved
  // The entry that becomes the oldest then has no rights of the oldest in this cycle either.
  assign oldest_left = oldest_valid_q && waiting_q[oldest_idx_q]
      && seq_q[oldest_idx_q] == oldest_seq_q && !starved[oldest_idx_q];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      handover_q <= HANDOVER_MAX;
      oldest_valid_q <= 1'b0;
      oldest_idx_q <= '0;
      oldest_seq_q <= '0;
    end else begin
      oldest_valid_q <= oldest_found;
      oldest_idx_q   <= oldest;
      oldest_seq_q   <= oldest_seq;
      if ((col_valid && oldest_found && oldest == col_idx) || oldest_left) begin
        handover_q <= '0;
      end else if (!freeze && handover_q != HANDOVER_MAX) begin
        handover_q <= handover_q + 1'b1;
      end
    end
  end

  // Follow the open row of every bank from the issued commands
  // Power management closes banks with a PREAB of its own, which this misses. The scheduler
  // activates such a bank before any precharge or column command to it, so no judgement is lost.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q <= '0;
      open_row_q <= '0;
    end else begin
      if (col_valid && col_cmd.ap) begin
        open_q[{col_cmd.rank, col_cmd.bg, col_cmd.bank}] <= 1'b0;
      end
      if (row_valid) begin
        for (int bg = 0; bg < NUM_BG; bg++) begin
          for (int bank = 0; bank < NUM_BANK; bank++) begin
            if (row_cmd.kind == CMD_PREAB
                || (row_cmd.kind == CMD_PRESB && row_cmd.bank == BANK_W'(bank))) begin
              open_q[{row_cmd.rank, BG_W'(bg), BANK_W'(bank)}] <= 1'b0;
            end
          end
        end
        if (row_cmd.kind == CMD_PRE) begin
          open_q[{row_cmd.rank, row_cmd.bg, row_cmd.bank}] <= 1'b0;
        end
        if (row_cmd.kind == CMD_ACT) begin
          open_q[{row_cmd.rank, row_cmd.bg, row_cmd.bank}] <= 1'b1;
          open_row_q[{row_cmd.rank, row_cmd.bg, row_cmd.bank}] <= row_cmd.row;
        end
      end
    end
  end

  // Keep the merge state of the last three cycles
  // merge_free_next in cycle x tells whether a merge line is free in x + 1, so every line was
  // held in c - 2 or c - 1 when it was low in c - 3 or c - 2.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      merge_free_history_q <= '1;
    end else if (!freeze) begin
      merge_free_history_q <= {merge_free_history_q[1:0], merge_free_next};
    end
  end

  assign merge_held = !merge_free_history_q[1] || !merge_free_history_q[2];

  // Judge every PRE, auto-precharge and ACT against the starved entries of its bank
  // A close or an activate is allowed when a starved entry of the row that gains asks for it, or
  // one that still waits and was starved in one of the last four cycles, except against the
  // oldest starved entry, which keeps its row and its bank. PRESB and PREAB are not judged,
  // because refresh and refresh management keep their precedence.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fault_q <= FAULT_NONE;
      fault_idx_q <= '0;
      fault_bank_q <= '0;
      fault_row_q <= '0;
      fault_age_q <= '0;
      fault_cause_q <= '0;
      fault_oldest_q <= 1'b0;
    end else begin
      logic closing;
      logic opening;
      logic [BANK_ID_W-1:0] bank;
      logic [ROW_W-1:0] row;
      logic found;
      logic gains;
      logic oldest_exempt;
      logic [QIDX_W-1:0] victim;

      closing = 1'b0;
      opening = 1'b0;
      bank = '0;
      row = '0;
      if (row_valid && row_cmd.kind == CMD_PRE && open_q[{row_cmd.rank, row_cmd.bg, row_cmd.bank}]) begin
        closing = 1'b1;
        bank = {row_cmd.rank, row_cmd.bg, row_cmd.bank};
        row = open_row_q[bank];
      end else if (row_valid && row_cmd.kind == CMD_ACT) begin
        opening = 1'b1;
        bank = {row_cmd.rank, row_cmd.bg, row_cmd.bank};
        row = row_cmd.row;
      end
      fault_q <= FAULT_NONE;

      // Find a starved entry that loses its row or its bank
      if (closing || opening) begin
        found  = 1'b0;
        gains  = 1'b0;
        victim = '0;
        for (int entry = 0; entry < QDEPTH; entry++) begin
          if (places_q[entry].bank == bank) begin
            if (surely[entry] && (places_q[entry].row == row) == closing && !found) begin
              found  = 1'b1;
              victim = QIDX_W'(entry);
            end
            if (kept[entry] && (places_q[entry].row == row) == opening) begin
              gains = 1'b1;
            end
          end
        end
        oldest_exempt = rmw_read_q[oldest] && merge_held;
        if (oldest_found && surely[oldest] && handover_q == HANDOVER_MAX && !oldest_left && !oldest_exempt
            && places_q[oldest].bank == bank && (places_q[oldest].row == row) == closing) begin
          fault_q <= closing ? FAULT_PRE : FAULT_ACT;
          fault_idx_q <= oldest;
          fault_bank_q <= bank;
          fault_row_q <= row;
          fault_age_q <= age_q[oldest];
          fault_cause_q <= {
            first_class_q[oldest],
            reread_q[oldest],
            waited_on_q[oldest],
            age_q[oldest] > AGE_W'(age_cap_q)
          };
          fault_oldest_q <= 1'b1;
        end else if (found && !gains) begin
          fault_q <= closing ? FAULT_PRE : FAULT_ACT;
          fault_idx_q <= victim;
          fault_bank_q <= bank;
          fault_row_q <= row;
          fault_age_q <= age_q[victim];
          fault_cause_q <= {
            first_class_q[victim],
            reread_q[victim],
            waited_on_q[victim],
            age_q[victim] > AGE_W'(age_cap_q)
          };
          fault_oldest_q <= 1'b0;
        end
      end

      // Judge an auto-precharge after the column command has served its own entry
      if (col_valid && col_cmd.ap && open_q[{col_cmd.rank, col_cmd.bg, col_cmd.bank}]) begin
        bank = {col_cmd.rank, col_cmd.bg, col_cmd.bank};
        row = open_row_q[bank];
        found = 1'b0;
        gains = 1'b0;
        victim = '0;
        for (int entry = 0; entry < QDEPTH; entry++) begin
          if (places_q[entry].bank == bank && entry != int'(col_idx)) begin
            if (surely[entry] && places_q[entry].row == row && !found) begin
              found  = 1'b1;
              victim = QIDX_W'(entry);
            end
            if (kept[entry] && places_q[entry].row != row) begin
              gains = 1'b1;
            end
          end
        end
        if (oldest_found && surely[oldest] && handover_q == HANDOVER_MAX && !oldest_left && oldest != col_idx
            && !(rmw_read_q[oldest] && merge_held) && places_q[oldest].bank == bank
            && places_q[oldest].row == row) begin
          found  = 1'b1;
          gains  = 1'b0;
          victim = oldest;
        end
        if (found && !gains) begin
          fault_q <= FAULT_AUTO_PRE;
          fault_idx_q <= victim;
          fault_bank_q <= bank;
          fault_row_q <= row;
          fault_age_q <= age_q[victim];
          fault_cause_q <= {
            first_class_q[victim],
            reread_q[victim],
            waited_on_q[victim],
            age_q[victim] > AGE_W'(age_cap_q)
          };
          fault_oldest_q <= oldest_found && victim == oldest;
        end
      end
    end
  end

  // Report each fault once
  // The checks sit in a clocked block, because a concurrent check of the one-cycle fault register
  // was reported twice by the simulator, once with the value just written.
  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_starved_row_kept :
      assert (fault_q != FAULT_PRE)
      else
        $error(
            "PRE closed row %0d of bank %0h, a hit of starved entry %0d (age %0d, cause %b, oldest %0d)",
            fault_row_q,
            fault_bank_q,
            fault_idx_q,
            fault_age_q,
            fault_cause_q,
            fault_oldest_q
        );

      a_starved_row_not_auto_closed :
      assert (fault_q != FAULT_AUTO_PRE)
      else
        $error(
            "auto-precharge closed row %0d of bank %0h, a hit of starved entry %0d (age %0d, cause %b, oldest %0d)",
            fault_row_q,
            fault_bank_q,
            fault_idx_q,
            fault_age_q,
            fault_cause_q,
            fault_oldest_q
        );

      a_starved_bank_kept :
      assert (fault_q != FAULT_ACT)
      else
        $error(
            "ACT of row %0d in bank %0h while starved entry %0d (age %0d, cause %b, oldest %0d) waits for another row",
            fault_row_q,
            fault_bank_q,
            fault_idx_q,
            fault_age_q,
            fault_cause_q,
            fault_oldest_q
        );
    end
  end

endmodule

bind mdc_subch mdc_sched_starved_sva u_sched_starved_sva (
    .clk(clk),
    .rst_n(rst_n),
    .age_cap(sched_cfg.age_cap),
    .freeze(replay.freeze),
    .adm_valid(qadmit_if.valid),
    .adm_idx(qadmit_if.qidx),
    .adm_line(qadmit_if.line),
    .col_cmd(issue_if.col_cmd),
    .row_cmd(issue_if.row_cmd),
    .col_valid(issue_if.col_valid),
    .col_idx(issue_if.col_tag.qidx),
    .row_valid(issue_if.row_valid),
    .merge_free_next(qsched_if.merge_free_next),
    .dec_valid(dpath_if.dec_valid),
    .dec_idx(dpath_if.dec_tag.qidx),
    .dec_action(dpath_if.dec_action),
    .ack_valid(replay.wr_ack_valid),
    .ack_idx(replay.wr_ack_qidx),
    .out_valid(dpath_if.wr_out_valid),
    .out_idx(dpath_if.wr_out_qidx)
);
