// Starved request row and bank checker

module mdc_sched_starved_sva
  import mdc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [15:0] age_cap,

    // Admission and issue
    input logic adm_valid,
    input logic [QIDX_W-1:0] adm_idx,
    // Only the location and line address are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input line_req_t adm_line,
    input dfi_cmd_t col_cmd,
    input dfi_cmd_t row_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic col_valid,
    input logic [QIDX_W-1:0] col_idx,
    input logic row_valid,

    // Verdicts and write completion
    input logic dec_valid,
    input logic [QIDX_W-1:0] dec_idx,
    input line_action_e dec_action,
    input logic ack_valid,
    input logic [QIDX_W-1:0] ack_idx,
    input logic out_valid,
    input logic [QIDX_W-1:0] out_idx
);

  localparam int AGE_W = 16;
  localparam int GRACE_W = 3;
  localparam logic [GRACE_W-1:0] GRACE_MAX = '1;
  // The rules hold from the fourth cycle after a request becomes starved
  localparam int GRACE = 4;

  typedef enum logic [1:0] {
    FAULT_NONE,
    FAULT_PRE,
    FAULT_AUTO_PRE,
    FAULT_ACT
  } fault_e;

  logic [QDEPTH-1:0] held_q;
  logic [QDEPTH-1:0] waiting_q;
  logic [QDEPTH-1:0] acked_q;
  logic [QDEPTH-1:0] read_out_q;
  logic [QDEPTH-1:0] reread_q;
  logic [QDEPTH-1:0] waited_on_q;
  logic [QDEPTH-1:0][AGE_W-1:0] age_q;
  logic [QDEPTH-1:0][GRACE_W-1:0] wait_age_q;
  logic [QDEPTH-1:0][GRACE_W-1:0] waiter_age_q;
  logic [QDEPTH-1:0][BANK_ID_W-1:0] key_q;
  logic [QDEPTH-1:0][ROW_W-1:0] row_q;
  logic [QDEPTH-1:0][LINE_ADDR_W-1:0] line_q;
  logic [NUM_BANKS_TOTAL-1:0] open_q;
  logic [NUM_BANKS_TOTAL-1:0][ROW_W-1:0] open_row_q;
  logic [QDEPTH-1:0] free_now;
  logic [QDEPTH-1:0] surely;
  logic [QDEPTH-1:0] possibly;
  logic [AGE_W+1:0] sure_age;

  fault_e fault_q;
  logic [QIDX_W-1:0] fault_idx_q;
  logic [BANK_ID_W-1:0] fault_key_q;
  logic [ROW_W-1:0] fault_row_q;

  // Free reads at their verdict and writes at the later of ack and read-out
  always_comb begin
    for (int entry = 0; entry < QDEPTH; entry++) begin
      logic ack_now;
      logic out_now;
      ack_now = ack_valid && ack_idx == QIDX_W'(entry);
      out_now = out_valid && out_idx == QIDX_W'(entry);
      free_now[entry] = (dec_valid && dec_idx == QIDX_W'(entry) && dec_action == ACTION_FREE)
          || ((ack_now || out_now) && (acked_q[entry] || ack_now) && (read_out_q[entry] || out_now));
    end
  end

  // Judge starvation by the entry's own age, a re-read or a younger line to its address
  // Ages count the cycles after the queue write. An entry is surely starved from the fourth
  // cycle after its age passes the cap, and possibly starved from two cycles before the cap,
  // because the specification leaves open whether the grant or the queue write is the admission
  // and whether that cycle counts.
  assign sure_age = (AGE_W + 2)'(age_cap) + (AGE_W + 2)'(GRACE);

  always_comb begin
    for (int entry = 0; entry < QDEPTH; entry++) begin
      surely[entry] = waiting_q[entry] && wait_age_q[entry] >= GRACE_W'(GRACE)
          && ((AGE_W + 2)'(age_q[entry]) >= sure_age || reread_q[entry]
              || (waited_on_q[entry] && waiter_age_q[entry] >= GRACE_W'(GRACE)));
      possibly[entry] = waiting_q[entry]
          && ((AGE_W + 2)'(age_q[entry]) + 2 >= (AGE_W + 2)'(age_cap) || reread_q[entry]
              || waited_on_q[entry]);
    end
  end

  // Follow every entry from admission to free
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q <= '0;
      waiting_q <= '0;
      acked_q <= '0;
      read_out_q <= '0;
      reread_q <= '0;
      waited_on_q <= '0;
      age_q <= '0;
      wait_age_q <= '0;
      waiter_age_q <= '0;
      key_q <= '0;
      row_q <= '0;
      line_q <= '0;
    end else begin
      for (int entry = 0; entry < QDEPTH; entry++) begin
        if (age_q[entry] != '1) begin
          age_q[entry] <= age_q[entry] + 1'b1;
        end
        if (wait_age_q[entry] != GRACE_MAX) begin
          wait_age_q[entry] <= wait_age_q[entry] + 1'b1;
        end
        if (waiter_age_q[entry] != GRACE_MAX) begin
          waiter_age_q[entry] <= waiter_age_q[entry] + 1'b1;
        end

        // Mark an older entry that a new line to its address waits on
        if (adm_valid && held_q[entry] && !free_now[entry] && !waited_on_q[entry]
            && line_q[entry] == adm_line.line_addr) begin
          waited_on_q[entry]  <= 1'b1;
          waiter_age_q[entry] <= '0;
        end

        if (col_valid && col_idx == QIDX_W'(entry)) begin
          waiting_q[entry] <= 1'b0;
          reread_q[entry]  <= 1'b0;
        end
        if (ack_valid && ack_idx == QIDX_W'(entry)) begin
          acked_q[entry] <= 1'b1;
        end
        if (out_valid && out_idx == QIDX_W'(entry)) begin
          read_out_q[entry] <= 1'b1;
        end

        // Wait again for a re-read, a merged write or a write-back
        if (dec_valid && dec_idx == QIDX_W'(entry) && dec_action != ACTION_FREE) begin
          waiting_q[entry]  <= 1'b1;
          reread_q[entry]   <= dec_action == ACTION_RETRY;
          wait_age_q[entry] <= '0;
        end

        if (free_now[entry]) begin
          held_q[entry] <= 1'b0;
          waiting_q[entry] <= 1'b0;
          reread_q[entry] <= 1'b0;
          waited_on_q[entry] <= 1'b0;
        end

        if (adm_valid && adm_idx == QIDX_W'(entry)) begin
          held_q[entry] <= 1'b1;
          waiting_q[entry] <= 1'b1;
          acked_q[entry] <= 1'b0;
          read_out_q[entry] <= 1'b0;
          reread_q[entry] <= 1'b0;
          waited_on_q[entry] <= 1'b0;
          age_q[entry] <= '0;
          wait_age_q[entry] <= '0;
          key_q[entry] <= {adm_line.loc.rank, adm_line.loc.bg, adm_line.loc.bank};
          row_q[entry] <= adm_line.loc.row;
          line_q[entry] <= adm_line.line_addr;
        end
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

  // Judge every PRE, auto-precharge and ACT against the entries of its bank
  // A close or an activate is allowed when an entry of the row that gains may be starved, so
  // the order among starved requests stays free. PRESB and PREAB are not judged, because
  // refresh and refresh management keep their precedence.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fault_q <= FAULT_NONE;
      fault_idx_q <= '0;
      fault_key_q <= '0;
      fault_row_q <= '0;
    end else begin
      logic closing;
      logic opening;
      logic [BANK_ID_W-1:0] key;
      logic [ROW_W-1:0] row;
      logic found;
      logic gains;
      logic [QIDX_W-1:0] victim;

      closing = 1'b0;
      opening = 1'b0;
      key = '0;
      row = '0;
      if (row_valid && row_cmd.kind == CMD_PRE && open_q[{row_cmd.rank, row_cmd.bg, row_cmd.bank}]) begin
        closing = 1'b1;
        key = {row_cmd.rank, row_cmd.bg, row_cmd.bank};
        row = open_row_q[{row_cmd.rank, row_cmd.bg, row_cmd.bank}];
      end else if (row_valid && row_cmd.kind == CMD_ACT) begin
        opening = 1'b1;
        key = {row_cmd.rank, row_cmd.bg, row_cmd.bank};
        row = row_cmd.row;
      end
      fault_q <= FAULT_NONE;

      // Find a starved entry that loses its row or its bank
      if (closing || opening) begin
        found  = 1'b0;
        gains  = 1'b0;
        victim = '0;
        for (int entry = 0; entry < QDEPTH; entry++) begin
          if (key_q[entry] == key) begin
            if (surely[entry] && (row_q[entry] == row) == closing && !found) begin
              found  = 1'b1;
              victim = QIDX_W'(entry);
            end
            if (possibly[entry] && (row_q[entry] == row) == opening) begin
              gains = 1'b1;
            end
          end
        end
        if (found && !gains) begin
          fault_q <= closing ? FAULT_PRE : FAULT_ACT;
          fault_idx_q <= victim;
          fault_key_q <= key;
          fault_row_q <= row;
        end
      end

      // Judge an auto-precharge after the column command has served its own entry
      if (col_valid && col_cmd.ap && open_q[{col_cmd.rank, col_cmd.bg, col_cmd.bank}]) begin
        key = {col_cmd.rank, col_cmd.bg, col_cmd.bank};
        row = open_row_q[{col_cmd.rank, col_cmd.bg, col_cmd.bank}];
        found = 1'b0;
        gains = 1'b0;
        victim = '0;
        for (int entry = 0; entry < QDEPTH; entry++) begin
          if (key_q[entry] == key && entry != int'(col_idx)) begin
            if (surely[entry] && row_q[entry] == row && !found) begin
              found  = 1'b1;
              victim = QIDX_W'(entry);
            end
            if (possibly[entry] && row_q[entry] != row) begin
              gains = 1'b1;
            end
          end
        end
        if (found && !gains) begin
          fault_q <= FAULT_AUTO_PRE;
          fault_idx_q <= victim;
          fault_key_q <= key;
          fault_row_q <= row;
        end
      end
    end
  end

  a_starved_row_kept :
  assert property (@(posedge clk) disable iff (!rst_n) fault_q != FAULT_PRE)
  else
    $error(
        "PRE closed row %0d of bank %0h, which holds a hit of starved entry %0d, for no starved request",
        fault_row_q,
        fault_key_q,
        fault_idx_q
    );

  a_starved_row_not_auto_closed :
  assert property (@(posedge clk) disable iff (!rst_n) fault_q != FAULT_AUTO_PRE)
  else
    $error(
        "auto-precharge closed row %0d of bank %0h, which holds a hit of starved entry %0d",
        fault_row_q,
        fault_key_q,
        fault_idx_q
    );

  a_starved_bank_kept :
  assert property (@(posedge clk) disable iff (!rst_n) fault_q != FAULT_ACT)
  else
    $error(
        "ACT of row %0d in bank %0h while starved entry %0d waits for another row, for no starved request",
        fault_row_q,
        fault_key_q,
        fault_idx_q
    );

endmodule

bind mdc_subch mdc_sched_starved_sva u_sched_starved_sva (
    .clk(clk),
    .rst_n(rst_n),
    .age_cap(sched_cfg.age_cap),
    .adm_valid(qadmit_if.valid),
    .adm_idx(qadmit_if.qidx),
    .adm_line(qadmit_if.line),
    .col_cmd(issue_if.col_cmd),
    .row_cmd(issue_if.row_cmd),
    .col_valid(issue_if.col_valid),
    .col_idx(issue_if.col_tag.qidx),
    .row_valid(issue_if.row_valid),
    .dec_valid(dpath_if.dec_valid),
    .dec_idx(dpath_if.dec_tag.qidx),
    .dec_action(dpath_if.dec_action),
    .ack_valid(replay.wr_ack_valid),
    .ack_idx(replay.wr_ack_qidx),
    .out_valid(dpath_if.wr_out_valid),
    .out_idx(dpath_if.wr_out_qidx)
);
