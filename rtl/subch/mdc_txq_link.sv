// Same-line hazard links of the queue

module mdc_txq_link
  import mdc_pkg::*;
#(
    parameter int LINE_KEY_W = RANK_W + BG_W + BANK_W + ROW_W + COL_W
) (
    input logic clk,
    input logic rst_n,

    // Line in its first admission stage
    input logic admit_valid,
    input logic [QIDX_W-1:0] admit_idx,
    input logic [LINE_KEY_W-1:0] admit_key,

    // Queued entries
    input logic [QDEPTH-1:0] entry_valid,
    input logic [QDEPTH-1:0][LINE_KEY_W-1:0] entry_key,
    input logic [QDEPTH-1:0][QDEPTH-1:0] older,
    input logic [QDEPTH-1:0] free_now,

    output logic [QDEPTH-1:0] hazard_clear,
    output logic [QDEPTH-1:0] waited_on
);

  logic [QDEPTH-1:0] match_q;
  logic second_valid_q;
  logic [QIDX_W-1:0] second_idx_q;
  logic [QDEPTH-1:0] link_pending_q;
  logic [QDEPTH-1:0] link_valid_q;
  logic [QDEPTH-1:0][QIDX_W-1:0] link_idx_q;
  logic [QDEPTH-1:0] waited_on_q;

  logic [QDEPTH-1:0] match_d;
  logic [QDEPTH-1:0] live_match;
  logic [QDEPTH-1:0] youngest;
  logic new_link_valid;
  logic [QIDX_W-1:0] new_link_idx;
  logic [QDEPTH-1:0] waited_on_d;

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
  always_comb begin
    live_match = match_q & ~free_now;
    for (int entry = 0; entry < QDEPTH; entry++) begin
      youngest[entry] = live_match[entry] && (live_match & older[entry]) == '0;
    end
    new_link_valid = live_match != '0;
    new_link_idx   = '0;
    for (int entry = 0; entry < QDEPTH; entry++) begin
      if (youngest[entry]) begin
        new_link_idx = new_link_idx | QIDX_W'(entry);
      end
    end
  end

  // Update links and drop waits on freed entries
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_pending_q <= '0;
      link_valid_q <= '0;
      link_idx_q <= '0;
    end else begin
      for (int entry = 0; entry < QDEPTH; entry++) begin
        if (admit_valid && admit_idx == QIDX_W'(entry)) begin
          link_pending_q[entry] <= 1'b1;
          link_valid_q[entry]   <= 1'b0;
        end else if (second_valid_q && second_idx_q == QIDX_W'(entry)) begin
          link_pending_q[entry] <= 1'b0;
          link_valid_q[entry] <= new_link_valid;
          link_idx_q[entry] <= new_link_idx;
        end else if (free_now[link_idx_q[entry]]) begin
          link_valid_q[entry] <= 1'b0;
        end
      end
    end
  end

  assign hazard_clear = ~link_pending_q & ~link_valid_q;

  // Mark entries that others wait on
  always_comb begin
    waited_on_d = '0;
    for (int entry = 0; entry < QDEPTH; entry++) begin
      if (link_valid_q[entry]) begin
        waited_on_d[link_idx_q[entry]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waited_on_q <= '0;
    end else begin
      waited_on_q <= waited_on_d;
    end
  end

  assign waited_on = waited_on_q;

endmodule
