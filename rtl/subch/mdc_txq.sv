// Sub-channel transaction queue

module mdc_txq
  import mdc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // Only the age cap and the occupancy cap are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input sched_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    mdc_wdb_if.admit wdb,
    mdc_issue_if.dst issue,
    mdc_dpath_if.dst dpath,
    input logic wr_ack_valid,
    input logic [QIDX_W-1:0] wr_ack_qidx,
    output logic idle,
    output logic [NUM_RANKS-1:0] rank_idle,
    output dram_loc_t verdict_loc,
    mdc_qadmit_if.queue admit,
    mdc_qsched_if.queue sched
);

  localparam int NUM_GROUPS = NUM_RANKS * NUM_BG;
  localparam int GROUP_W = RANK_W + BG_W;
  localparam int COUNT_W = QIDX_W + 1;
  localparam int LINE_KEY_W = RANK_W + BG_W + BANK_W + ROW_W + COL_W;
  localparam int FREE_CHANNELS = 3;
  localparam int FREE_STEPS = FREE_CHANNELS + 1;

  typedef enum logic [1:0] {
    ENTRY_READ_WAIT,
    ENTRY_READ_ISSUED,
    ENTRY_WRITE_WAIT,
    ENTRY_WRITE_ISSUED
  } entry_state_e;

  // Entry registers
  logic [QDEPTH-1:0] valid_q;
  entry_state_e [QDEPTH-1:0] state_q;
  line_kind_e [QDEPTH-1:0] kind_q;
  logic [QDEPTH-1:0] merge_q;
  logic [QDEPTH-1:0][MERGE_IDX_W-1:0] merge_idx_q;
  logic [QDEPTH-1:0][PORT_W-1:0] port_q;
  logic [QDEPTH-1:0][ROB_IDX_W-1:0] slot_q;
  logic [QDEPTH-1:0] urgent_q;
  dram_loc_t [QDEPTH-1:0] loc_q;
  logic [QDEPTH-1:0][NUM_GROUPS-1:0] group_hot_q;
  logic [QDEPTH-1:0][NUM_RANKS-1:0] rank_hot_q;
  logic [QDEPTH-1:0][NUM_BANKS_TOTAL-1:0] bank_hot_q;
  logic [QDEPTH-1:0] ack_seen_q;
  logic [QDEPTH-1:0] out_seen_q;
  logic [QDEPTH-1:0] retry_q;

  // Next entry state
  logic [QDEPTH-1:0] valid_d;
  entry_state_e [QDEPTH-1:0] state_d;
  logic [NUM_RANKS-1:0][QDEPTH-1:0] rank_members_d;
  logic [QDEPTH-1:0] col_pending;
  logic [QDEPTH-1:0] col_read_d;
  logic [QDEPTH-1:0] col_write_d;

  // Free list and occupancy
  logic [QDEPTH-1:0] free_q;
  logic [QDEPTH-1:0] free_hold_q;
  logic [QDEPTH-1:0] free_d;
  logic alloc_valid_q;
  logic [QIDX_W-1:0] alloc_idx_q;
  logic spare_valid_q;
  logic [QIDX_W-1:0] spare_idx_q;
  logic [QDEPTH-1:0] pool;
  logic [QDEPTH-1:0] pool_low_hot;
  logic [QDEPTH-1:0] pool_high_hot;
  logic [QIDX_W-1:0] pool_low_idx;
  logic [QIDX_W-1:0] pool_high_idx;
  logic pool_any;
  logic pool_two;
  logic take_low;
  logic take_high;
  logic alloc_valid_d;
  logic [QIDX_W-1:0] alloc_idx_d;
  logic spare_valid_d;
  logic [QIDX_W-1:0] spare_idx_d;
  logic [NUM_GROUPS-1:0][COUNT_W-1:0] group_count_q;
  logic [NUM_GROUPS-1:0][COUNT_W-1:0] group_count_d;
  logic [NUM_GROUPS-1:0] group_full_q;
  logic [NUM_GROUPS-1:0] group_empty_q;
  logic [NUM_GROUPS-1:0][COUNT_W-1:0] group_base;
  logic [NUM_GROUPS-1:0][FREE_STEPS-1:0][COUNT_W-1:0] group_step;
  logic [NUM_GROUPS-1:0][FREE_STEPS-1:0] group_step_full;
  logic [NUM_GROUPS-1:0][FREE_STEPS-1:0] group_step_empty;
  logic [NUM_GROUPS-1:0] group_full_d;
  logic [NUM_GROUPS-1:0] group_empty_d;

  // Admission
  logic admit_valid;
  logic [QIDX_W-1:0] admit_idx;
  dram_loc_t admit_loc;
  logic [BANK_ID_W-1:0] admit_bank_id;
  logic [GROUP_W-1:0] admit_group;
  logic admit_write_data;
  logic [LINE_KEY_W-1:0] admit_key;

  // Frees and events
  logic [QDEPTH-1:0] issue_now;
  logic [QDEPTH-1:0] verdict_now;
  logic [QDEPTH-1:0] ack_now;
  logic [QDEPTH-1:0] out_now;
  logic [QDEPTH-1:0] write_free;
  logic [QDEPTH-1:0] read_free;
  logic [QDEPTH-1:0] free_now;
  logic [QDEPTH-1:0] retry_now;
  logic same_write;
  logic [FREE_CHANNELS-1:0] channel_free;
  logic [FREE_CHANNELS-1:0][QIDX_W-1:0] channel_idx;
  logic [QDEPTH-1:0] ack_free;
  logic [QDEPTH-1:0] out_free;
  logic [NUM_GROUPS-1:0] read_leaves;
  logic [NUM_GROUPS-1:0] ack_leaves;
  logic [NUM_GROUPS-1:0] out_leaves;
  logic verdict_to_read;
  logic verdict_to_write;

  // Merge buffer lines
  logic [MERGE_DEPTH-1:0] merge_busy_q;
  logic [MERGE_DEPTH-1:0] merge_busy_d;
  logic merge_free_q;
  logic merge_spare_q;
  logic [MERGE_IDX_W-1:0] merge_free_idx_q;
  logic [MERGE_DEPTH-1:0][QIDX_W-1:0] merge_owner_q;
  logic merge_return;

  // Submodule results
  logic [QDEPTH-1:0][QDEPTH-1:0] older;
  logic [QDEPTH-1:0] age_starved_next;
  logic [QDEPTH-1:0] hazard_clear;
  logic [QDEPTH-1:0] waited_on_next;
  logic [QDEPTH-1:0] retry_next;
  logic [QDEPTH-1:0] starved_q;
  logic [QDEPTH-1:0] row_hit;
  logic [QDEPTH-1:0] entry_bank_open;
  logic [QDEPTH-1:0][BANK_ID_W-1:0] entry_bank_id;
  logic [QDEPTH-1:0][ROW_W-1:0] entry_row;
  logic [QDEPTH-1:0][LINE_KEY_W-1:0] entry_key;

  // Batching summaries
  logic [QDEPTH-1:0] read_ready;
  logic [QDEPTH-1:0] write_ready;
  logic [QDEPTH-1:0] rmw_waiting;
  logic [QDEPTH-1:0] merge_writes;
  logic [COUNT_W-1:0] write_ready_count_d;
  logic [COUNT_W-1:0] write_ready_count_q;
  logic read_waiting_q;
  logic read_pressing_q;
  logic write_pressing_q;
  logic merge_pressing_q;
  logic idle_q;
  logic [NUM_RANKS-1:0] rank_idle_q;

  // Keep only the lowest set bit, with a prefix tree of the bits below each one
  function automatic logic [QDEPTH-1:0] lowest_hot(input logic [QDEPTH-1:0] bits);
    logic [QDEPTH-1:0] below;
    below = bits << 1;
    for (int span = 1; span < QDEPTH; span = span * 2) begin
      below = below | (below << span);
    end
    lowest_hot = bits & ~below;
  endfunction

  // Keep only the highest set bit
  function automatic logic [QDEPTH-1:0] highest_hot(input logic [QDEPTH-1:0] bits);
    logic [QDEPTH-1:0] above;
    above = bits >> 1;
    for (int span = 1; span < QDEPTH; span = span * 2) begin
      above = above | (above >> span);
    end
    highest_hot = bits & ~above;
  endfunction

  // Encode a one-hot vector with an OR per index bit
  function automatic logic [QIDX_W-1:0] encode(input logic [QDEPTH-1:0] hot);
    encode = '0;
    for (int entry = 0; entry < QDEPTH; entry++) begin
      encode = encode | (hot[entry] ? QIDX_W'(entry) : '0);
    end
  endfunction

  // Count set bits with an adder tree
  function automatic logic [COUNT_W-1:0] count_ones(input logic [QDEPTH-1:0] bits);
    logic [QDEPTH-1:0][COUNT_W-1:0] sums;
    for (int entry = 0; entry < QDEPTH; entry++) begin
      sums[entry] = COUNT_W'(bits[entry]);
    end
    for (int level = 0; level < QIDX_W; level++) begin
      for (int node = 0; node < (QDEPTH >> (level + 1)); node++) begin
        sums[node] = sums[2*node] + sums[2*node+1];
      end
    end
    count_ones = sums[0];
  endfunction

  // Decode the admitted line
  always_comb begin
    admit_valid = admit.valid;
    admit_idx = admit.qidx;
    admit_loc = admit.line.loc;
    admit_bank_id = {admit_loc.rank, admit_loc.bg, admit_loc.bank};
    admit_group = {admit_loc.rank, admit_loc.bg};
    admit_key = {admit_loc.rank, admit_loc.bg, admit_loc.bank, admit_loc.row, admit_loc.col};
    admit_write_data = admit.line.kind == LINE_WRITE || admit.line.kind == LINE_RMW;
  end

  // Write admitted data into the write data buffer
  assign wdb.adm_valid = admit_valid && admit_write_data;
  assign wdb.adm_idx   = admit_idx;
  assign wdb.adm_data  = admit.wdata;
  assign wdb.adm_mask  = admit.wmask;

  // Decode per-entry events
  always_comb begin
    for (int entry = 0; entry < QDEPTH; entry++) begin
      issue_now[entry] = issue.col_valid && issue.col_tag.qidx == QIDX_W'(entry);
      verdict_now[entry] = dpath.dec_valid && dpath.dec_tag.qidx == QIDX_W'(entry);
      ack_now[entry] = wr_ack_valid && wr_ack_qidx == QIDX_W'(entry);
      out_now[entry] = dpath.wr_out_valid && dpath.wr_out_qidx == QIDX_W'(entry);
    end
  end

  // Free reads at their verdict and writes at the later of ack and read-out
  always_comb begin
    for (int entry = 0; entry < QDEPTH; entry++) begin
      read_free[entry] = valid_q[entry] && verdict_now[entry] && dpath.dec_action == ACTION_FREE;
      retry_now[entry] = valid_q[entry] && verdict_now[entry] && dpath.dec_action == ACTION_RETRY;
      write_free[entry] = valid_q[entry] && (ack_now[entry] || out_now[entry])
          && (ack_seen_q[entry] || ack_now[entry]) && (out_seen_q[entry] || out_now[entry]);
    end
    free_now = read_free | write_free;
  end

  // Next state of every entry
  always_comb begin
    valid_d = valid_q & ~free_now;
    state_d = state_q;
    for (int rank = 0; rank < NUM_RANKS; rank++) begin
      for (int entry = 0; entry < QDEPTH; entry++) begin
        rank_members_d[rank][entry] = rank_hot_q[entry][rank];
      end
    end
    for (int entry = 0; entry < QDEPTH; entry++) begin
      if (issue_now[entry]) begin
        state_d[entry] = state_q[entry] == ENTRY_WRITE_WAIT ? ENTRY_WRITE_ISSUED : ENTRY_READ_ISSUED;
      end
      // Change kind in place at the verdict
      if (verdict_now[entry] && (dpath.dec_action == ACTION_MERGE
          || dpath.dec_action == ACTION_WRITE_BACK)) begin
        state_d[entry] = ENTRY_WRITE_WAIT;
      end
      if (retry_now[entry]) begin
        state_d[entry] = ENTRY_READ_WAIT;
      end
      if (admit_valid && admit_idx == QIDX_W'(entry)) begin
        valid_d[entry] = 1'b1;
        state_d[entry] = admit.line.kind == LINE_WRITE ? ENTRY_WRITE_WAIT : ENTRY_READ_WAIT;
        for (int rank = 0; rank < NUM_RANKS; rank++) begin
          rank_members_d[rank][entry] = admit_loc.rank == RANK_W'(rank);
        end
      end
      col_pending[entry] = valid_q[entry]
          && (state_q[entry] == ENTRY_READ_WAIT || state_q[entry] == ENTRY_WRITE_WAIT);
      // A freed entry is always in an issued state, so its column flags are clear without the
      // free term. Leaving it out keeps the write indexes off the bank counts.
      col_read_d[entry] = (valid_q[entry] || valid_d[entry]) && state_d[entry] == ENTRY_READ_WAIT;
      col_write_d[entry] = (valid_q[entry] || valid_d[entry]) && state_d[entry] == ENTRY_WRITE_WAIT;
    end
  end

  // Register entry state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
      state_q <= {QDEPTH{ENTRY_READ_WAIT}};
      merge_q <= '0;
      merge_idx_q <= '0;
      ack_seen_q <= '0;
      out_seen_q <= '0;
      retry_q <= '0;
    end else begin
      valid_q <= valid_d;
      state_q <= state_d;
      for (int entry = 0; entry < QDEPTH; entry++) begin
        if (admit_valid && admit_idx == QIDX_W'(entry)) begin
          merge_q[entry] <= 1'b0;
          ack_seen_q[entry] <= 1'b0;
          out_seen_q[entry] <= 1'b0;
          retry_q[entry] <= 1'b0;
        end else begin
          // Give back the merge line of a read that is read again
          if (retry_now[entry]) begin
            retry_q[entry] <= 1'b1;
            merge_q[entry] <= 1'b0;
          end
          if (issue_now[entry] && issue.col_tag.kind == TAG_RMW_READ) begin
            merge_q[entry] <= 1'b1;
            merge_idx_q[entry] <= issue.col_tag.merge_idx;
          end
          if (ack_now[entry]) begin
            ack_seen_q[entry] <= 1'b1;
          end
          if (out_now[entry]) begin
            out_seen_q[entry] <= 1'b1;
          end
        end
      end
    end
  end

  // Store the fields of an admitted line
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kind_q <= {QDEPTH{LINE_READ}};
      port_q <= '0;
      slot_q <= '0;
      urgent_q <= '0;
      loc_q <= '0;
      group_hot_q <= '0;
      rank_hot_q <= '0;
      bank_hot_q <= '0;
    end else begin
      for (int entry = 0; entry < QDEPTH; entry++) begin
        if (admit_valid && admit_idx == QIDX_W'(entry)) begin
          kind_q[entry] <= admit.line.kind;
          port_q[entry] <= admit.line.port;
          slot_q[entry] <= admit.line.slot;
          urgent_q[entry] <= admit.line.urgent;
          loc_q[entry] <= admit_loc;
          group_hot_q[entry] <= NUM_GROUPS'(1) << admit_group;
          rank_hot_q[entry] <= NUM_RANKS'(1) << admit_loc.rank;
          bank_hot_q[entry] <= NUM_BANKS_TOTAL'(1) << {admit_group, admit_loc.bank};
        end
      end
    end
  end

  // Find the lowest and highest pool index
  // A freed index joins the pool from its hold register, so it stays out of the free list for
  // one cycle.
  always_comb begin
    pool = free_q | free_hold_q;
    pool_low_hot = lowest_hot(pool);
    pool_high_hot = highest_hot(pool);
    pool_low_idx = encode(pool_low_hot);
    pool_high_idx = encode(pool_high_hot);
    pool_any = pool != '0;
    pool_two = (pool & ~pool_low_hot) != '0;
  end

  // Refill the offered and spare indexes
  // Both outcomes come from registers, and the grant, which ends the admission pick, only
  // selects between them.
  always_comb begin
    if (admit.grant) begin
      alloc_valid_d = spare_valid_q || pool_any;
      alloc_idx_d = spare_valid_q ? spare_idx_q : pool_low_idx;
      spare_valid_d = spare_valid_q ? pool_any : pool_two;
      spare_idx_d = spare_valid_q ? pool_low_idx : pool_high_idx;
      take_low = 1'b1;
      take_high = !spare_valid_q;
    end else begin
      alloc_valid_d = alloc_valid_q || pool_any;
      alloc_idx_d = alloc_valid_q ? alloc_idx_q : pool_low_idx;
      spare_valid_d = spare_valid_q || (alloc_valid_q ? pool_any : pool_two);
      spare_idx_d = spare_valid_q ? spare_idx_q : (alloc_valid_q ? pool_low_idx : pool_high_idx);
      take_low = !spare_valid_q;
      take_high = !alloc_valid_q;
    end
    free_d = pool & ~(take_low ? pool_low_hot : '0) & ~(take_high ? pool_high_hot : '0);
  end

  // Offer indexes 0 and 1 after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_q <= ~QDEPTH'(3);
      free_hold_q <= '0;
      alloc_valid_q <= 1'b1;
      alloc_idx_q <= QIDX_W'(0);
      spare_valid_q <= 1'b1;
      spare_idx_q <= QIDX_W'(1);
    end else begin
      free_q <= free_d;
      free_hold_q <= free_now;
      alloc_valid_q <= alloc_valid_d;
      alloc_idx_q <= alloc_idx_d;
      spare_valid_q <= spare_valid_d;
      spare_idx_q <= spare_idx_d;
    end
  end

  assign admit.free_valid = alloc_valid_q;
  assign admit.free_idx   = alloc_idx_q;
  assign admit.wdb_ready  = wdb.adm_ready;

  // Split the write frees by channel
  // An entry whose ack and read-out come together is freed once, by the ack channel.
  always_comb begin
    same_write = wr_ack_valid && dpath.wr_out_valid && wr_ack_qidx == dpath.wr_out_qidx;
    for (int entry = 0; entry < QDEPTH; entry++) begin
      ack_free[entry] = ack_now[entry] && write_free[entry];
      out_free[entry] = out_now[entry] && valid_q[entry] && ack_seen_q[entry] && !same_write;
    end
    channel_free = {read_free != '0, ack_free != '0, out_free != '0};
    channel_idx  = {dpath.dec_tag.qidx, wr_ack_qidx, dpath.wr_out_qidx};
  end

  // Find the bank group of each free channel
  always_comb begin
    read_leaves = '0;
    ack_leaves  = '0;
    out_leaves  = '0;
    for (int entry = 0; entry < QDEPTH; entry++) begin
      read_leaves = read_leaves | (read_free[entry] ? group_hot_q[entry] : '0);
      ack_leaves  = ack_leaves | (ack_free[entry] ? group_hot_q[entry] : '0);
      out_leaves  = out_leaves | (out_free[entry] ? group_hot_q[entry] : '0);
    end
  end

  // Count entries per rank and bank group
  // Every count and flag that the frees can leave is formed ahead of them, and the frees only
  // pick one, which keeps the adders off the late free indexes.
  always_comb begin
    for (int group = 0; group < NUM_GROUPS; group++) begin
      group_base[group] = group_count_q[group];
      if (admit_valid && admit_group == GROUP_W'(group)) begin
        group_base[group] = group_base[group] + COUNT_W'(1);
      end
      for (int step = 0; step < FREE_STEPS; step++) begin
        group_step[group][step] = group_base[group] - COUNT_W'(step);
        group_step_full[group][step] = group_step[group][step] >= cfg.occ_cap;
        group_step_empty[group][step] = group_step[group][step] == '0;
      end
    end
  end

  // Pick by the number of frees in the group
  always_comb begin
    for (int group = 0; group < NUM_GROUPS; group++) begin
      logic [FREE_STEPS-1:0] pick;
      logic read_leaf;
      logic ack_leaf;
      logic out_leaf;
      read_leaf = read_leaves[group];
      ack_leaf = ack_leaves[group];
      out_leaf = out_leaves[group];
      pick[0] = !read_leaf && !ack_leaf && !out_leaf;
      pick[1] = (read_leaf ^ ack_leaf ^ out_leaf) && !(read_leaf && ack_leaf && out_leaf);
      pick[2] = (read_leaf && ack_leaf && !out_leaf) || (read_leaf && !ack_leaf && out_leaf)
          || (!read_leaf && ack_leaf && out_leaf);
      pick[3] = read_leaf && ack_leaf && out_leaf;
      group_count_d[group] = '0;
      group_full_d[group] = 1'b0;
      group_empty_d[group] = 1'b0;
      for (int step = 0; step < FREE_STEPS; step++) begin
        group_count_d[group] = group_count_d[group] | (pick[step] ? group_step[group][step] : '0);
        group_full_d[group] = group_full_d[group] | (pick[step] && group_step_full[group][step]);
        group_empty_d[group] = group_empty_d[group] | (pick[step] && group_step_empty[group][step]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_count_q <= '0;
      group_full_q  <= '0;
      group_empty_q <= '1;
    end else begin
      group_count_q <= group_count_d;
      group_full_q  <= group_full_d;
      group_empty_q <= group_empty_d;
    end
  end

  assign admit.bg_full = group_full_q;

  // Hand out and return merge buffer lines
  always_comb begin
    merge_busy_d = merge_busy_q;
    if (issue.col_valid && issue.col_tag.kind == TAG_RMW_READ) begin
      merge_busy_d[issue.col_tag.merge_idx] = 1'b1;
    end
    for (int entry = 0; entry < QDEPTH; entry++) begin
      if ((free_now[entry] || retry_now[entry]) && merge_q[entry]) begin
        merge_busy_d[merge_idx_q[entry]] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      merge_busy_q <= '0;
      merge_free_q <= 1'b1;
      merge_spare_q <= 1'b1;
      merge_free_idx_q <= '0;
      merge_owner_q <= '0;
    end else begin
      merge_busy_q <= merge_busy_d;
      if (issue.col_valid && issue.col_tag.kind == TAG_RMW_READ) begin
        merge_owner_q[issue.col_tag.merge_idx] <= issue.col_tag.qidx;
      end
      merge_free_q <= merge_busy_d != '1;
      merge_spare_q <= $countones(~merge_busy_d) > 1;
      merge_free_idx_q <= '0;
      for (int line = MERGE_DEPTH - 1; line >= 0; line--) begin
        if (!merge_busy_d[line]) begin
          merge_free_idx_q <= MERGE_IDX_W'(line);
        end
      end
    end
  end

  // Find a merge line returned by this cycle's frees
  // The write indexes are compared with the owners of the eight merge lines instead of looking
  // up 64 entries, which keeps the next-cycle merge state that the scheduler reads short. The
  // owner of a line is the entry that took it last, and a line is handed out only when free.
  always_comb begin
    logic read_return;
    logic write_return;
    read_return = dpath.dec_valid && valid_q[dpath.dec_tag.qidx] && merge_q[dpath.dec_tag.qidx]
        && (dpath.dec_action == ACTION_FREE || dpath.dec_action == ACTION_RETRY);
    write_return = 1'b0;
    for (int line = 0; line < MERGE_DEPTH; line++) begin
      logic [QIDX_W-1:0] owner;
      logic owned;
      logic ack_hit;
      logic out_hit;
      owner   = merge_owner_q[line];
      owned   = valid_q[owner] && merge_q[owner] && merge_idx_q[owner] == MERGE_IDX_W'(line);
      ack_hit = wr_ack_valid && wr_ack_qidx == owner;
      out_hit = dpath.wr_out_valid && dpath.wr_out_qidx == owner;
      if (owned && ((ack_hit && (out_seen_q[owner] || out_hit)) || (out_hit && ack_seen_q[owner])))
          begin
        write_return = 1'b1;
      end
    end
    merge_return = read_return || write_return;
  end

  // Age and hazard links
  mdc_txq_age #(
      .AGE_W($bits(cfg.age_cap))
  ) u_age (
      .clk(clk),
      .rst_n(rst_n),
      .age_cap(cfg.age_cap),
      .admit_valid(admit_valid),
      .admit_idx(admit_idx),
      .admit_starved(admit.line.starved),
      .older(older),
      .starved_next(age_starved_next)
  );

  mdc_txq_link #(
      .LINE_KEY_W(LINE_KEY_W),
      .FREE_CHANNELS(FREE_CHANNELS)
  ) u_link (
      .clk(clk),
      .rst_n(rst_n),
      .admit_valid(admit_valid),
      .admit_idx(admit_idx),
      .admit_key(admit_key),
      .admit_alone(group_empty_q[admit_group]),
      .entry_valid(valid_q),
      .entry_key(entry_key),
      .older(older),
      .free_now(free_now),
      .free_valid(channel_free),
      .free_idx(channel_idx),
      .hazard_clear(hazard_clear),
      .waited_on_next(waited_on_next)
  );

  // Register the starved flag of each cause
  // A re-read is served in the class of starved entries until its column command. The write of
  // a read-modify-write or the write-back that follows it is not a re-read, and keeping it
  // starved would let it take the oldest starved entry's rights. The flag is formed a cycle
  // ahead so that the scheduler reads it straight from a register.
  always_comb begin
    for (int entry = 0; entry < QDEPTH; entry++) begin
      retry_next[entry] = !(admit_valid && admit_idx == QIDX_W'(entry))
          && ((retry_q[entry] && sched.col_read[entry]) || retry_now[entry]);
    end
  end

  // Register the starved flags
  // No entry is valid before its first admission, so the reset value is never read.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      starved_q <= '1;
    end else begin
      starved_q <= age_starved_next | waited_on_next | retry_next;
    end
  end

  // Tell the bank counts where a decoded line waits next
  // A verdict names an issued read, which neither a free of a write nor an admission can touch,
  // so its next column flags follow from the action alone.
  always_comb begin
    verdict_to_read = dpath.dec_valid && valid_q[dpath.dec_tag.qidx]
        && dpath.dec_action == ACTION_RETRY;
    verdict_to_write = dpath.dec_valid && valid_q[dpath.dec_tag.qidx]
        && (dpath.dec_action == ACTION_MERGE || dpath.dec_action == ACTION_WRITE_BACK);
  end

  // Bank state and row hits
  always_comb begin
    for (int entry = 0; entry < QDEPTH; entry++) begin
      entry_bank_id[entry] = {loc_q[entry].rank, loc_q[entry].bg, loc_q[entry].bank};
      entry_row[entry] = loc_q[entry].row;
      entry_key[entry] = {
        loc_q[entry].rank, loc_q[entry].bg, loc_q[entry].bank, loc_q[entry].row, loc_q[entry].col
      };
    end
  end

  mdc_txq_bank u_bank (
      .clk(clk),
      .rst_n(rst_n),
      .issue(issue),
      .admit_valid(admit_valid),
      .admit_idx(admit_idx),
      .admit_bank_id(admit_bank_id),
      .admit_row(admit_loc.row),
      .admit_write(admit.line.kind == LINE_WRITE),
      .verdict_read(verdict_to_read),
      .verdict_write(verdict_to_write),
      .verdict_idx(dpath.dec_tag.qidx),
      .verdict_bank_id({verdict_loc.rank, verdict_loc.bg, verdict_loc.bank}),
      .entry_bank_id(entry_bank_id),
      .entry_row(entry_row),
      .col_read(sched.col_read),
      .col_write(sched.col_write),
      .col_read_next(col_read_d),
      .col_write_next(col_write_d),
      .starved(starved_q),
      .row_hit(row_hit),
      .entry_bank_open(entry_bank_open),
      .bank_is_open(sched.bank_is_open),
      .bank_read_hits(sched.bank_read_hits),
      .bank_write_hits(sched.bank_write_hits),
      .bank_hit_shared(sched.bank_hit_shared),
      .bank_force_read(sched.bank_force_read),
      .bank_force_write(sched.bank_force_write)
  );

  // Summarize issuable work for batching
  always_comb begin
    read_ready  = col_pending & hazard_clear;
    write_ready = col_pending & hazard_clear;
    for (int entry = 0; entry < QDEPTH; entry++) begin
      read_ready[entry]  = read_ready[entry] && state_q[entry] == ENTRY_READ_WAIT;
      write_ready[entry] = write_ready[entry] && state_q[entry] == ENTRY_WRITE_WAIT;
    end
    for (int entry = 0; entry < QDEPTH; entry++) begin
      rmw_waiting[entry] = read_ready[entry] && kind_q[entry] == LINE_RMW;
    end
    merge_writes = write_ready & merge_q;
    write_ready_count_d = count_ones(write_ready);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ready_count_q <= '0;
      read_waiting_q <= 1'b0;
      read_pressing_q <= 1'b0;
      write_pressing_q <= 1'b0;
      merge_pressing_q <= 1'b0;
    end else begin
      write_ready_count_q <= write_ready_count_d;
      read_waiting_q <= read_ready != '0;
      read_pressing_q <= (read_ready & (starved_q | urgent_q)) != '0;
      write_pressing_q <= (write_ready & starved_q) != '0;
      merge_pressing_q <= !merge_free_q && rmw_waiting != '0 && merge_writes != '0;
    end
  end

  // Report idle ranks
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      idle_q <= 1'b1;
      rank_idle_q <= '1;
    end else begin
      idle_q <= valid_d == '0;
      for (int rank = 0; rank < NUM_RANKS; rank++) begin
        rank_idle_q[rank] <= (valid_d & rank_members_d[rank]) == '0;
      end
    end
  end

  assign idle = idle_q;

  // Give the error manager the location of the decoded line
  assign verdict_loc = loc_q[dpath.dec_tag.qidx];
  assign rank_idle = rank_idle_q;

  // Export entry state to the scheduler
  always_comb begin
    for (int entry = 0; entry < QDEPTH; entry++) begin
      sched.col_read[entry] = col_pending[entry] && state_q[entry] == ENTRY_READ_WAIT;
      sched.col_write[entry] = col_pending[entry] && state_q[entry] == ENTRY_WRITE_WAIT;
      sched.rmw_read[entry] = sched.col_read[entry] && kind_q[entry] == LINE_RMW;
      sched.rank[entry] = loc_q[entry].rank;
      sched.bg[entry] = loc_q[entry].bg;
      sched.bank[entry] = loc_q[entry].bank;
      sched.row[entry] = loc_q[entry].row;
      sched.col[entry] = loc_q[entry].col;
      if (state_q[entry] == ENTRY_WRITE_WAIT || state_q[entry] == ENTRY_WRITE_ISSUED) begin
        sched.tag_kind[entry] = TAG_WRITE;
      end else if (kind_q[entry] == LINE_RMW) begin
        sched.tag_kind[entry] = TAG_RMW_READ;
      end else if (kind_q[entry] == LINE_SCRUB) begin
        sched.tag_kind[entry] = TAG_SCRUB;
      end else begin
        sched.tag_kind[entry] = TAG_READ;
      end
    end
  end

  assign sched.hazard_clear = hazard_clear;
  assign sched.row_hit = row_hit;
  assign sched.bank_open = entry_bank_open;
  assign sched.starved = starved_q;
  assign sched.urgent = urgent_q;
  assign sched.older = older;
  assign sched.port = port_q;
  assign sched.slot = slot_q;
  assign sched.merge = merge_q;
  assign sched.merge_idx = merge_idx_q;
  assign sched.retry = retry_q;
  assign sched.queued = valid_q;
  assign sched.bank_hot = bank_hot_q;
  assign sched.group_hot = group_hot_q;
  assign sched.rank_hot = rank_hot_q;
  assign sched.write_ready_count = write_ready_count_q;
  assign sched.read_waiting = read_waiting_q;
  assign sched.read_pressing = read_pressing_q;
  assign sched.write_pressing = write_pressing_q;
  assign sched.merge_pressing = merge_pressing_q;
  // Tell the scheduler whether a merge line is free next cycle
  assign sched.merge_free_next = merge_return || merge_spare_q
      || (merge_free_q && !(issue.col_valid && issue.col_tag.kind == TAG_RMW_READ));
  assign sched.merge_free_idx = merge_free_idx_q;
  assign sched.rank_idle = rank_idle_q;

  // Offer the admitted line as an early activate
  assign sched.new_valid = admit_valid;
  assign sched.new_rank = admit_loc.rank;
  assign sched.new_bg = admit_loc.bg;
  assign sched.new_bank = admit_loc.bank;
  assign sched.new_row = admit_loc.row;

endmodule
