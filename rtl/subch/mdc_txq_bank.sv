// Queue bank state and row hits

module mdc_txq_bank
  import mdc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Commands issued this cycle
    mdc_issue_if.dst issue,

    // Line in its first admission stage
    input logic admit_valid,
    input logic [QIDX_W-1:0] admit_idx,
    input logic [BANK_ID_W-1:0] admit_bank_id,
    input logic [ROW_W-1:0] admit_row,
    input logic admit_write,

    // Entry whose read result arrives this cycle, and whether it waits again as a read or a write
    input logic verdict_read,
    input logic verdict_write,
    input logic [QIDX_W-1:0] verdict_idx,
    input logic [BANK_ID_W-1:0] verdict_bank_id,

    // Queued entries, now and next cycle
    input logic [QDEPTH-1:0][BANK_ID_W-1:0] entry_bank_id,
    input logic [QDEPTH-1:0][ROW_W-1:0] entry_row,
    input logic [QDEPTH-1:0] col_read,
    input logic [QDEPTH-1:0] col_write,
    input logic [QDEPTH-1:0] col_read_next,
    input logic [QDEPTH-1:0] col_write_next,
    input logic [QDEPTH-1:0] starved,

    output logic [QDEPTH-1:0] row_hit,
    output logic [QDEPTH-1:0] entry_bank_open,
    output logic [NUM_BANKS_TOTAL-1:0] bank_is_open,
    output logic [NUM_BANKS_TOTAL-1:0] bank_read_hits,
    output logic [NUM_BANKS_TOTAL-1:0] bank_write_hits,
    output logic [NUM_BANKS_TOTAL-1:0] bank_hit_shared,
    output logic [NUM_BANKS_TOTAL-1:0] bank_force_read,
    output logic [NUM_BANKS_TOTAL-1:0] bank_force_write
);

  localparam int COUNT_W = QIDX_W + 1;

  logic [NUM_BANKS_TOTAL-1:0] open_q;
  logic [NUM_BANKS_TOTAL-1:0][ROW_W-1:0] open_row_q;
  logic [QDEPTH-1:0] row_hit_q;
  logic [QDEPTH-1:0] entry_open_q;
  logic [NUM_BANKS_TOTAL-1:0][COUNT_W-1:0] read_count_q;
  logic [NUM_BANKS_TOTAL-1:0][COUNT_W-1:0] write_count_q;
  logic recount_q;
  logic [BANK_ID_W-1:0] recount_bank_q;
  logic [QDEPTH-1:0] recount_reads_q;
  logic [QDEPTH-1:0] recount_writes_q;
  logic [COUNT_W-1:0] recount_reads;
  logic [COUNT_W-1:0] recount_writes;
  logic [NUM_BANKS_TOTAL-1:0] read_hits_q;
  logic [NUM_BANKS_TOTAL-1:0] write_hits_q;
  logic [NUM_BANKS_TOTAL-1:0] hit_shared_q;
  logic [NUM_BANKS_TOTAL-1:0] force_read_q;
  logic [NUM_BANKS_TOTAL-1:0] force_write_q;

  logic activate;
  logic [BANK_ID_W-1:0] activate_bank;
  logic [NUM_BANKS_TOTAL-1:0] close_vec;
  logic [NUM_BANKS_TOTAL-1:0] open_d;
  logic [NUM_BANKS_TOTAL-1:0][ROW_W-1:0] open_row_d;
  logic [QDEPTH-1:0] row_hit_d;
  logic [QDEPTH-1:0] entry_open_d;
  logic [QDEPTH-1:0] activate_reads;
  logic [QDEPTH-1:0] activate_writes;
  logic [1:0] activate_read_flags;
  logic [1:0] activate_write_flags;
  logic admit_hit;
  logic verdict_read_hit;
  logic verdict_write_hit;
  logic [NUM_BANKS_TOTAL-1:0][COUNT_W-1:0] read_count;
  logic [NUM_BANKS_TOTAL-1:0][COUNT_W-1:0] write_count;
  logic [NUM_BANKS_TOTAL-1:0][COUNT_W-1:0] read_count_d;
  logic [NUM_BANKS_TOTAL-1:0][COUNT_W-1:0] write_count_d;
  logic [NUM_BANKS_TOTAL-1:0] read_hits_d;
  logic [NUM_BANKS_TOTAL-1:0] write_hits_d;
  logic [NUM_BANKS_TOTAL-1:0] hit_shared_d;
  logic [NUM_BANKS_TOTAL-1:0] force_read_d;
  logic [NUM_BANKS_TOTAL-1:0] force_write_d;

  // Count set bits with an adder tree
  function automatic logic [COUNT_W-1:0] count_set(input logic [QDEPTH-1:0] bits);
    logic [QDEPTH-1:0][COUNT_W-1:0] sums;
    for (int entry = 0; entry < QDEPTH; entry++) begin
      sums[entry] = COUNT_W'(bits[entry]);
    end
    for (int level = 0; level < QIDX_W; level++) begin
      for (int node = 0; node < (QDEPTH >> (level + 1)); node++) begin
        sums[node] = sums[2*node] + sums[2*node+1];
      end
    end
    count_set = sums[0];
  endfunction

  // Flag whether at least one and at least two bits are set
  function automatic logic [1:0] count_two(input logic [QDEPTH-1:0] bits);
    logic [QDEPTH-1:0] any_set;
    logic [QDEPTH-1:0] two_set;
    any_set = bits;
    two_set = '0;
    for (int level = 0; level < QIDX_W; level++) begin
      for (int node = 0; node < (QDEPTH >> (level + 1)); node++) begin
        two_set[node] = two_set[2*node] | two_set[2*node+1] | (any_set[2*node] & any_set[2*node+1]);
        any_set[node] = any_set[2*node] | any_set[2*node+1];
      end
    end
    count_two = {two_set[0], any_set[0]};
  endfunction

  // Step a count by the cycle's hits in and out, and flag one and two hits
  // The counts that a cycle can leave are formed from the count alone, and the hits only
  // pick one, which keeps the adder off the broadcast hit lines.
  function automatic logic [COUNT_W+1:0] step_count(input logic [COUNT_W-1:0] count,
                                                    input logic [1:0] added, input logic removed);
    logic [COUNT_W-1:0] next;
    logic any_hit;
    logic two_hits;
    case ({
      added, removed
    })
      3'b001: next = count - COUNT_W'(1);
      3'b000, 3'b011: next = count;
      3'b010, 3'b101: next = count + COUNT_W'(1);
      3'b100, 3'b111: next = count + COUNT_W'(2);
      default: next = count + COUNT_W'(3);
    endcase
    case ({
      added, removed
    })
      3'b001: begin
        any_hit  = count > COUNT_W'(1);
        two_hits = count > COUNT_W'(2);
      end
      3'b000, 3'b011: begin
        any_hit  = count != '0;
        two_hits = count > COUNT_W'(1);
      end
      3'b010, 3'b101: begin
        any_hit  = 1'b1;
        two_hits = count != '0;
      end
      default: begin
        any_hit  = 1'b1;
        two_hits = 1'b1;
      end
    endcase
    step_count = {two_hits, any_hit, next};
  endfunction

  // Decode opened and closed banks
  always_comb begin
    activate = issue.row_valid && issue.row_cmd.kind == CMD_ACT;
    activate_bank = {issue.row_cmd.rank, issue.row_cmd.bg, issue.row_cmd.bank};
    close_vec = '0;
    if (issue.row_valid && issue.row_cmd.kind == CMD_PRE) begin
      close_vec[{issue.row_cmd.rank, issue.row_cmd.bg, issue.row_cmd.bank}] = 1'b1;
    end
    if (issue.row_valid && issue.row_cmd.kind == CMD_PREAB) begin
      for (int bank = 0; bank < BANKS_PER_RANK; bank++) begin
        close_vec[int'(issue.row_cmd.rank)*BANKS_PER_RANK+bank] = 1'b1;
      end
    end
    if (issue.row_valid && issue.row_cmd.kind == CMD_PRESB) begin
      for (int group = 0; group < NUM_BG; group++) begin
        close_vec[{issue.row_cmd.rank, BG_W'(group), issue.row_cmd.bank}] = 1'b1;
      end
    end
    if (issue.col_valid && issue.col_cmd.ap) begin
      close_vec[{issue.col_cmd.rank, issue.col_cmd.bg, issue.col_cmd.bank}] = 1'b1;
    end
  end

  // Update bank state
  always_comb begin
    open_d = open_q & ~close_vec;
    open_row_d = open_row_q;
    if (activate) begin
      open_d[activate_bank] = 1'b1;
      open_row_d[activate_bank] = issue.row_cmd.row;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q <= '0;
      open_row_q <= '0;
    end else begin
      open_q <= open_d;
      open_row_q <= open_row_d;
    end
  end

  // Follow each entry's bank through the broadcasts
  always_comb begin
    for (int entry = 0; entry < QDEPTH; entry++) begin
      row_hit_d[entry] = row_hit_q[entry];
      entry_open_d[entry] = entry_open_q[entry];
      if (admit_valid && admit_idx == QIDX_W'(entry)) begin
        entry_open_d[entry] = open_d[admit_bank_id];
        row_hit_d[entry] = open_d[admit_bank_id] && open_row_d[admit_bank_id] == admit_row;
      end else if (activate && entry_bank_id[entry] == activate_bank) begin
        entry_open_d[entry] = 1'b1;
        row_hit_d[entry] = entry_row[entry] == issue.row_cmd.row;
      end else if (close_vec[entry_bank_id[entry]]) begin
        entry_open_d[entry] = 1'b0;
        row_hit_d[entry] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_hit_q <= '0;
      entry_open_q <= '0;
    end else begin
      row_hit_q <= row_hit_d;
      entry_open_q <= entry_open_d;
    end
  end

  // Collect the waiting hits of a bank that opens
  // The flags of the bank are set at once from these, and its count is taken from them in
  // the next cycle, which keeps the adder tree off the activate path.
  always_comb begin
    logic [QDEPTH-1:0] members;
    for (int entry = 0; entry < QDEPTH; entry++) begin
      if (admit_valid && admit_idx == QIDX_W'(entry)) begin
        members[entry] = admit_bank_id == activate_bank && row_hit_d[entry];
      end else begin
        members[entry] = entry_bank_id[entry] == activate_bank && row_hit_d[entry];
      end
    end
    activate_reads = members & col_read_next;
    activate_writes = members & col_write_next;
    activate_read_flags = count_two(activate_reads);
    activate_write_flags = count_two(activate_writes);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      recount_q <= 1'b0;
      recount_bank_q <= '0;
      recount_reads_q <= '0;
      recount_writes_q <= '0;
    end else begin
      recount_q <= activate;
      recount_bank_q <= activate_bank;
      recount_reads_q <= activate_reads;
      recount_writes_q <= activate_writes;
    end
  end

  // Find the single hits that arrive and leave
  // Only an admitted line and a read result can add a hit, and only a column command can
  // remove one, because a column command always goes to a waiting hit. Banks that open or
  // close in the same cycle are set apart below. The admitted row is compared with every open
  // row at once instead of after a lookup of its bank, which shortens the path into the counts.
  always_comb begin
    admit_hit = 1'b0;
    for (int bank = 0; bank < NUM_BANKS_TOTAL; bank++) begin
      if (admit_bank_id == BANK_ID_W'(bank) && open_q[bank] && open_row_q[bank] == admit_row) begin
        admit_hit = admit_valid;
      end
    end
    verdict_read_hit  = verdict_read && row_hit_q[verdict_idx];
    verdict_write_hit = verdict_write && row_hit_q[verdict_idx];
  end

  // Keep the waiting hits of every bank
  always_comb begin
    recount_reads  = count_set(recount_reads_q);
    recount_writes = count_set(recount_writes_q);
    for (int bank = 0; bank < NUM_BANKS_TOTAL; bank++) begin
      logic [1:0] read_added;
      logic [1:0] write_added;
      logic read_removed;
      logic write_removed;
      logic [COUNT_W+1:0] read_step;
      logic [COUNT_W+1:0] write_step;
      read_count[bank]  = read_count_q[bank];
      write_count[bank] = write_count_q[bank];
      if (recount_q && recount_bank_q == BANK_ID_W'(bank)) begin
        read_count[bank]  = recount_reads;
        write_count[bank] = recount_writes;
      end
      read_added = 2'(admit_hit && !admit_write && admit_bank_id == BANK_ID_W'(bank))
          + 2'(verdict_read_hit && verdict_bank_id == BANK_ID_W'(bank));
      write_added = 2'(admit_hit && admit_write && admit_bank_id == BANK_ID_W'(bank))
          + 2'(verdict_write_hit && verdict_bank_id == BANK_ID_W'(bank));
      read_removed = issue.col_valid && issue.col_cmd.kind == CMD_RD
          && {issue.col_cmd.rank, issue.col_cmd.bg, issue.col_cmd.bank} == BANK_ID_W'(bank);
      write_removed = issue.col_valid && issue.col_cmd.kind == CMD_WR
          && {issue.col_cmd.rank, issue.col_cmd.bg, issue.col_cmd.bank} == BANK_ID_W'(bank);
      read_step = step_count(read_count[bank], read_added, read_removed);
      write_step = step_count(write_count[bank], write_added, write_removed);
      read_count_d[bank] = read_step[COUNT_W-1:0];
      write_count_d[bank] = write_step[COUNT_W-1:0];
      read_hits_d[bank] = read_step[COUNT_W];
      write_hits_d[bank] = write_step[COUNT_W];
      hit_shared_d[bank] = read_step[COUNT_W+1] || write_step[COUNT_W+1]
          || (read_step[COUNT_W] && write_step[COUNT_W]);
      if (close_vec[bank] || (activate && activate_bank == BANK_ID_W'(bank))) begin
        read_count_d[bank]  = '0;
        write_count_d[bank] = '0;
        read_hits_d[bank]   = 1'b0;
        write_hits_d[bank]  = 1'b0;
        hit_shared_d[bank]  = 1'b0;
      end
      if (activate && activate_bank == BANK_ID_W'(bank)) begin
        read_hits_d[bank] = activate_read_flags[0];
        write_hits_d[bank] = activate_write_flags[0];
        hit_shared_d[bank] = activate_read_flags[1] || activate_write_flags[1]
            || (activate_read_flags[0] && activate_write_flags[0]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_count_q  <= '0;
      write_count_q <= '0;
    end else begin
      read_count_q  <= read_count_d;
      write_count_q <= write_count_d;
    end
  end

  // Precharge for a starved entry when no starved entry hits the open row
  always_comb begin
    logic [QDEPTH-1:0] read_miss;
    logic [QDEPTH-1:0] write_miss;
    logic [QDEPTH-1:0] starved_hit;
    logic [QDEPTH-1:0] members;
    read_miss   = col_read & starved & entry_open_q & ~row_hit_q;
    write_miss  = col_write & starved & entry_open_q & ~row_hit_q;
    starved_hit = (col_read | col_write) & starved & row_hit_q;
    for (int bank = 0; bank < NUM_BANKS_TOTAL; bank++) begin
      for (int entry = 0; entry < QDEPTH; entry++) begin
        members[entry] = entry_bank_id[entry] == BANK_ID_W'(bank);
      end
      force_read_d[bank] = open_q[bank] && (read_miss & members) != '0
          && (starved_hit & members) == '0;
      force_write_d[bank] = open_q[bank] && (write_miss & members) != '0
          && (starved_hit & members) == '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_hits_q   <= '0;
      write_hits_q  <= '0;
      hit_shared_q  <= '0;
      force_read_q  <= '0;
      force_write_q <= '0;
    end else begin
      read_hits_q   <= read_hits_d;
      write_hits_q  <= write_hits_d;
      hit_shared_q  <= hit_shared_d;
      force_read_q  <= force_read_d;
      force_write_q <= force_write_d;
    end
  end

  assign row_hit = row_hit_q;
  assign entry_bank_open = entry_open_q;
  assign bank_is_open = open_q;
  assign bank_read_hits = read_hits_q;
  assign bank_write_hits = write_hits_q;
  assign bank_hit_shared = hit_shared_q;
  assign bank_force_read = force_read_q;
  assign bank_force_write = force_write_q;

endmodule
