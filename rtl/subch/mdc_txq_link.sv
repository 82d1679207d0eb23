// Same-line hazard links of the queue

module mdc_txq_link
  import mdc_pkg::*;
#(
    parameter int LINE_KEY_W = RANK_W + BG_W + BANK_W + ROW_W + COL_W,
    parameter int FREE_CHANNELS = 3
) (
    input logic clk,
    input logic rst_n,

    // Line in its first admission stage
    input logic admit_valid,
    input logic [QIDX_W-1:0] admit_idx,
    input logic [LINE_KEY_W-1:0] admit_key,
    input logic admit_alone,

    // Queued entries
    input logic [QDEPTH-1:0] entry_valid,
    input logic [QDEPTH-1:0][LINE_KEY_W-1:0] entry_key,
    input logic [QDEPTH-1:0][QDEPTH-1:0] older,
    input logic [QDEPTH-1:0] free_now,

    // Entries freed this cycle, one per channel
    input logic [FREE_CHANNELS-1:0] free_valid,
    input logic [FREE_CHANNELS-1:0][QIDX_W-1:0] free_idx,

    output logic [QDEPTH-1:0] hazard_clear,
    output logic [QDEPTH-1:0] waited_on_next
);

  localparam int LOOKUP_LOW_W = (QIDX_W + 1) / 2;
  localparam int LOOKUP_LOW = 1 << LOOKUP_LOW_W;
  localparam int LOOKUP_HIGH = QDEPTH >> LOOKUP_LOW_W;
  localparam int LOOKUP_HIGH_W = QIDX_W > LOOKUP_LOW_W ? QIDX_W - LOOKUP_LOW_W : 1;

  logic [QDEPTH-1:0] match_q;
  logic second_valid_q;
  logic [QIDX_W-1:0] second_idx_q;
  logic [QDEPTH-1:0] link_pending_q;
  logic [QDEPTH-1:0] link_valid_q;
  logic [QDEPTH-1:0][QIDX_W-1:0] link_idx_q;

  logic [QDEPTH-1:0] match_d;
  logic [QDEPTH-1:0] youngest;
  logic new_link_valid;
  logic [QIDX_W-1:0] new_link_idx;
  logic [QDEPTH-1:0] link_freed;
  logic [FREE_CHANNELS-1:0][LOOKUP_LOW-1:0] free_low;
  logic [FREE_CHANNELS-1:0][LOOKUP_HIGH-1:0] free_high;

  // Compare the new line with every entry that stays
  always_comb begin
    for (int entry = 0; entry < QDEPTH; entry++) begin
      match_d[entry] = entry_valid[entry] && !free_now[entry] && entry_key[entry] == admit_key;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      second_valid_q <= 1'b0;
      second_idx_q <= '0;
      match_q <= '0;
    end else begin
      second_valid_q <= admit_valid;
      second_idx_q <= admit_idx;
      match_q <= admit_valid ? match_d : '0;
    end
  end

  // Pick the youngest older match still queued
  // The pick is made among the registered matches alone, which keeps the frees of this cycle
  // off the age compare. An entry is freed only after every older entry of its line, so a
  // youngest match that is freed now is the only one, and no match is left to link to.
  always_comb begin
    for (int entry = 0; entry < QDEPTH; entry++) begin
      youngest[entry] = match_q[entry] && (match_q & older[entry]) == '0;
    end
    new_link_idx = '0;
    for (int entry = 0; entry < QDEPTH; entry++) begin
      if (youngest[entry]) begin
        new_link_idx = new_link_idx | QIDX_W'(entry);
      end
    end
    new_link_valid = (match_q & ~free_now) != '0;
  end

  // Predecode the halves of each freed index
  always_comb begin
    for (int channel = 0; channel < FREE_CHANNELS; channel++) begin
      for (int low = 0; low < LOOKUP_LOW; low++) begin
        free_low[channel][low] = free_idx[channel][LOOKUP_LOW_W-1:0] == LOOKUP_LOW_W'(low);
      end
      for (int high = 0; high < LOOKUP_HIGH; high++) begin
        free_high[channel][high] = (free_idx[channel] >> LOOKUP_LOW_W) == QIDX_W'(high);
      end
    end
  end

  // Find links to a freed entry
  // Each link selects from the predecoded halves of the freed indexes instead of looking up the
  // free vector, which keeps the late write indexes to a few loads and a short select.
  always_comb begin
    for (int entry = 0; entry < QDEPTH; entry++) begin
      logic [ LOOKUP_LOW_W-1:0] link_low;
      logic [LOOKUP_HIGH_W-1:0] link_high;
      link_low = link_idx_q[entry][LOOKUP_LOW_W-1:0];
      link_high = LOOKUP_HIGH_W'(link_idx_q[entry] >> LOOKUP_LOW_W);
      link_freed[entry] = 1'b0;
      for (int channel = 0; channel < FREE_CHANNELS; channel++) begin
        if (free_valid[channel] && free_low[channel][link_low] && free_high[channel][link_high])
            begin
          link_freed[entry] = 1'b1;
        end
      end
    end
  end

  // Update links and drop waits on freed entries
  // A line alone in its bank group has no older entry to wait for, so it is hazard-free from
  // the first admission stage. The second stage then finds no match and leaves it clear.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_pending_q <= '0;
      link_valid_q <= '0;
      link_idx_q <= '0;
    end else begin
      for (int entry = 0; entry < QDEPTH; entry++) begin
        if (admit_valid && admit_idx == QIDX_W'(entry)) begin
          link_pending_q[entry] <= !admit_alone;
          link_valid_q[entry]   <= 1'b0;
        end else if (second_valid_q && second_idx_q == QIDX_W'(entry)) begin
          link_pending_q[entry] <= 1'b0;
          link_valid_q[entry] <= new_link_valid;
          link_idx_q[entry] <= new_link_idx;
        end else if (link_freed[entry]) begin
          link_valid_q[entry] <= 1'b0;
        end
      end
    end
  end

  assign hazard_clear = ~link_pending_q & ~link_valid_q;

  // Mark entries that others wait on
  // A line's matches are marked from the first admission stage and then from the second, until
  // its link is set. The older entries of a line form a chain, so every match but the youngest
  // is waited on already, and the youngest is the one the new line will wait on.
  always_comb begin
    waited_on_next = (admit_valid ? match_d : '0) | (match_q & ~free_now);
    for (int entry = 0; entry < QDEPTH; entry++) begin
      if (link_valid_q[entry]) begin
        waited_on_next[link_idx_q[entry]] = 1'b1;
      end
    end
  end

endmodule
