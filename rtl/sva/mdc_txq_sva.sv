// Transaction queue checks

module mdc_txq_sva
  import mdc_pkg::*;
#(
    parameter int LINE_KEY_W = RANK_W + BG_W + BANK_W + ROW_W + COL_W
) (
    input logic clk,
    input logic rst_n,
    input logic admit_grant,
    input logic admit_valid,
    input logic [QIDX_W-1:0] admit_idx,
    input logic [QDEPTH-1:0] valid,
    input logic [QDEPTH-1:0] col_pending,
    input logic [QDEPTH-1:0] free_list,
    input logic [QDEPTH-1:0] free_hold,
    input logic [QDEPTH-1:0] free_now,
    input logic alloc_valid,
    input logic [QIDX_W-1:0] alloc_idx,
    input logic spare_valid,
    input logic [QIDX_W-1:0] spare_idx,
    input logic issue_col,
    input logic [QIDX_W-1:0] issue_idx,
    input logic issue_rmw_read,
    input logic [MERGE_IDX_W-1:0] issue_merge_idx,
    input logic verdict,
    input logic [QIDX_W-1:0] verdict_idx,
    input logic [MERGE_DEPTH-1:0] merge_busy,
    input logic [MERGE_DEPTH-1:0] merge_busy_next,
    input logic merge_free_next,
    input logic [QDEPTH-1:0] merge_held,
    input logic [QDEPTH-1:0][MERGE_IDX_W-1:0] merge_idx,
    input logic [MERGE_DEPTH-1:0][QIDX_W-1:0] merge_owner,
    input logic [QIDX_W:0] occ_cap,
    input logic [NUM_RANKS*NUM_BG-1:0][QIDX_W:0] group_count,
    input logic [NUM_RANKS*NUM_BG-1:0] group_empty,
    input logic [NUM_RANKS*NUM_BG-1:0] group_full,
    input logic [QDEPTH-1:0][NUM_RANKS*NUM_BG-1:0] group_hot,
    input logic [QDEPTH-1:0] link_pending,
    input logic [QDEPTH-1:0] link_valid,
    input logic [QDEPTH-1:0][QIDX_W-1:0] link_idx,
    input logic [LINE_KEY_W-1:0] admit_key,
    input logic [QDEPTH-1:0][LINE_KEY_W-1:0] entry_key,
    input logic [QDEPTH-1:0] starved,
    input logic second_valid,
    input logic [QIDX_W-1:0] second_idx,
    input logic second_link,
    input logic [QDEPTH-1:0] col_read,
    input logic [QDEPTH-1:0] col_write,
    input logic [QDEPTH-1:0] row_hit,
    input logic [QDEPTH-1:0][BANK_ID_W-1:0] bank_id,
    input logic [NUM_BANKS_TOTAL-1:0][QIDX_W:0] read_hit_count,
    input logic [NUM_BANKS_TOTAL-1:0][QIDX_W:0] write_hit_count,
    input logic [NUM_BANKS_TOTAL-1:0] bank_read_hits,
    input logic [NUM_BANKS_TOTAL-1:0] bank_write_hits,
    input logic [NUM_BANKS_TOTAL-1:0] bank_hit_shared
);

  logic [NUM_BANKS_TOTAL-1:0][QIDX_W:0] read_hit_reference;
  logic [NUM_BANKS_TOTAL-1:0][QIDX_W:0] write_hit_reference;
  logic [QIDX_W:0] occ_cap_q;
  logic counted_q;
  logic [QDEPTH-1:0] waited_q;

  // Check the free list
  assert property (@(posedge clk) disable iff (!rst_n) admit_grant |-> alloc_valid)
  else $error("grant without a free entry");

  assert property (@(posedge clk) disable iff (!rst_n) admit_valid |-> !valid[admit_idx])
  else $error("admission into a valid entry");

  assert property (@(posedge clk) disable iff (!rst_n) spare_valid |-> alloc_valid)
  else $error("spare index without an offered one");

  assert property (@(posedge clk) disable iff (!rst_n) ((free_list | free_hold) & valid) == '0)
  else $error("valid entry on the free list");

  // Check that every index is in exactly one place
  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int entry = 0; entry < QDEPTH; entry++) begin
        int places;
        places = int'(valid[entry]) + int'(admit_valid && admit_idx == QIDX_W'(entry))
            + int'(free_hold[entry]) + int'(free_list[entry])
            + int'(alloc_valid && alloc_idx == QIDX_W'(entry))
            + int'(spare_valid && spare_idx == QIDX_W'(entry));
        assert (places == 1)
        else $error("index %0d is in %0d places of the free list and the queue", entry, places);
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) (free_now & ~valid) == '0)
  else $error("free of an entry that is not valid");

  // Check issue and verdict targets
  assert property (@(posedge clk) disable iff (!rst_n) issue_col |-> col_pending[issue_idx])
  else $error("column command for an entry with nothing to issue");

  assert property (@(posedge clk) disable iff (!rst_n) issue_col |-> row_hit[issue_idx])
  else $error("column command for an entry that misses its row");

  assert property (@(posedge clk) disable iff (!rst_n)
      verdict |-> valid[verdict_idx] && !col_pending[verdict_idx])
  else $error("verdict for an entry without a read in flight");

  // Check merge lines
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_col && issue_rmw_read |-> !merge_busy[issue_merge_idx])
  else $error("merge line handed out twice");

  assert property (@(posedge clk) disable iff (!rst_n) merge_free_next == (merge_busy_next != '1))
  else $error("next-cycle merge line state differs from the merge lines");

  // Check the owner of every held merge line
  for (genvar entry = 0; entry < QDEPTH; entry++) begin : g_owner
    assert property (@(posedge clk) disable iff (!rst_n)
        valid[entry] && merge_held[entry] |-> merge_owner[merge_idx[entry]] == QIDX_W'(entry))
    else $error("merge line of entry %0d names another owner", entry);
  end

  // Check occupancy counters
  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int group = 0; group < NUM_RANKS * NUM_BG; group++) begin
        int count;
        count = 0;
        for (int entry = 0; entry < QDEPTH; entry++) begin
          count += int'(valid[entry] && group_hot[entry][group]);
        end
        assert (count == int'(group_count[group]))
        else
          $error(
              "occupancy count of group %0d is %0d, %0d entries", group, group_count[group], count
          );
      end
    end
  end

  // Check the empty flags
  for (genvar group = 0; group < NUM_RANKS * NUM_BG; group++) begin : g_empty
    assert property (@(posedge clk) disable iff (!rst_n)
        group_empty[group] == (group_count[group] == '0))
    else $error("empty flag of group %0d differs from its count", group);
  end

  // Check the full flags against the cap of the cycle before
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occ_cap_q <= '0;
      counted_q <= 1'b0;
    end else begin
      occ_cap_q <= occ_cap;
      counted_q <= 1'b1;
    end
  end

  for (genvar group = 0; group < NUM_RANKS * NUM_BG; group++) begin : g_full
    assert property (@(posedge clk) disable iff (!rst_n)
        counted_q |-> group_full[group] == (group_count[group] >= occ_cap_q))
    else $error("full flag of group %0d differs from its count", group);
  end

  // Recount the waiting row hits of every bank
  always_comb begin
    read_hit_reference  = '0;
    write_hit_reference = '0;
    for (int entry = 0; entry < QDEPTH; entry++) begin
      if (row_hit[entry] && col_read[entry]) begin
        read_hit_reference[bank_id[entry]] += 1'b1;
      end
      if (row_hit[entry] && col_write[entry]) begin
        write_hit_reference[bank_id[entry]] += 1'b1;
      end
    end
  end

  // Check the kept hit counts and the summaries drawn from them
  for (genvar bank = 0; bank < NUM_BANKS_TOTAL; bank++) begin : g_hits
    assert property (@(posedge clk) disable iff (!rst_n)
        read_hit_count[bank] == read_hit_reference[bank]
        && write_hit_count[bank] == write_hit_reference[bank])
    else
      $error(
          "bank %0d keeps %0d read and %0d write hits, entries hold %0d and %0d",
          bank,
          read_hit_count[bank],
          write_hit_count[bank],
          read_hit_reference[bank],
          write_hit_reference[bank]
      );

    assert property (@(posedge clk) disable iff (!rst_n)
        bank_read_hits[bank] == (read_hit_reference[bank] != '0)
        && bank_write_hits[bank] == (write_hit_reference[bank] != '0)
        && bank_hit_shared[bank] == (read_hit_reference[bank] + write_hit_reference[bank] > 1))
    else $error("bank %0d hit summary differs from its entries", bank);
  end

  // Check hazard links
  for (genvar entry = 0; entry < QDEPTH; entry++) begin : g_link
    assert property (@(posedge clk) disable iff (!rst_n)
        valid[entry] && link_valid[entry] |-> valid[link_idx[entry]]
        && link_idx[entry] != QIDX_W'(entry))
    else $error("entry %0d waits on a free or its own entry", entry);
  end

  // Find the entries of the line written in this cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waited_q <= '0;
    end else begin
      for (int entry = 0; entry < QDEPTH; entry++) begin
        waited_q[entry] <= admit_valid && valid[entry] && !free_now[entry]
            && entry_key[entry] == admit_key;
      end
    end
  end

  // Check that they are starved from the next cycle
  assert property (@(posedge clk) disable iff (!rst_n) (waited_q & valid & ~starved) == '0)
  else $error("entries %b wait behind a younger line but are not starved", waited_q & ~starved);

  // Check that an entry cleared at admission finds no older line
  assert property (@(posedge clk) disable iff (!rst_n)
      second_valid && !link_pending[second_idx] |-> !second_link)
  else $error("entry %0d was cleared at admission but waits on an older line", second_idx);

endmodule

bind mdc_txq mdc_txq_sva u_txq_sva (
    .clk(clk),
    .rst_n(rst_n),
    .admit_grant(admit.grant),
    .admit_valid(admit_valid),
    .admit_idx(admit_idx),
    .valid(valid_q),
    .col_pending(col_pending),
    .free_list(free_q),
    .free_hold(free_hold_q),
    .free_now(free_now),
    .alloc_valid(alloc_valid_q),
    .alloc_idx(alloc_idx_q),
    .spare_valid(spare_valid_q),
    .spare_idx(spare_idx_q),
    .issue_col(issue.col_valid),
    .issue_idx(issue.col_tag.qidx),
    .issue_rmw_read(issue.col_tag.kind == TAG_RMW_READ),
    .issue_merge_idx(issue.col_tag.merge_idx),
    .verdict(dpath.dec_valid),
    .verdict_idx(dpath.dec_tag.qidx),
    .merge_busy(merge_busy_q),
    .merge_busy_next(merge_busy_d),
    .merge_free_next(sched.merge_free_next),
    .merge_held(merge_q),
    .merge_idx(merge_idx_q),
    .merge_owner(merge_owner_q),
    .occ_cap(cfg.occ_cap),
    .group_count(group_count_q),
    .group_empty(group_empty_q),
    .group_full(group_full_q),
    .group_hot(group_hot_q),
    .link_pending(u_link.link_pending_q),
    .link_valid(u_link.link_valid_q),
    .link_idx(u_link.link_idx_q),
    .admit_key(admit_key),
    .entry_key(entry_key),
    .starved(starved_q),
    .second_valid(u_link.second_valid_q),
    .second_idx(u_link.second_idx_q),
    .second_link(u_link.new_link_valid),
    .col_read(sched.col_read),
    .col_write(sched.col_write),
    .row_hit(row_hit),
    .bank_id(entry_bank_id),
    .read_hit_count(u_bank.read_count),
    .write_hit_count(u_bank.write_count),
    .bank_read_hits(sched.bank_read_hits),
    .bank_write_hits(sched.bank_write_hits),
    .bank_hit_shared(sched.bank_hit_shared)
);
