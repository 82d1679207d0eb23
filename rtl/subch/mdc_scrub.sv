// Patrol scrubber of one sub-channel

module mdc_scrub
  import mdc_pkg::*;
#(
    parameter int SUBCH_INDEX = 0
) (
    input logic clk,
    input logic rst_n,
    input logic run,
    input logic two_ranks,
    input logic [SCRUB_CREDIT_W-1:0] interval,
    input logic [SCRUB_CREDIT_W-1:0] promote,
    input logic [ROW_W-1:0] row_last,
    mdc_admit_if.src scrub,
    output logic walk_done
);

  localparam logic [SCRUB_CREDIT_W-1:0] CREDIT_MAX = '1;

  // Rate
  logic active;
  logic [SCRUB_CREDIT_W-1:0] tick_count_q;
  logic tick;
  logic [SCRUB_CREDIT_W-1:0] credit_q;
  logic promoted_q;
  logic taken;
  logic [ADMIT_AGE_W-1:0] age_q;

  // Walk position
  logic [BG_W-1:0] bg_q;
  logic [COL_W-1:0] col_q;
  logic [BANK_W-1:0] bank_q;
  logic [RANK_W-1:0] rank_q;
  logic [ROW_W-1:0] row_q;
  logic bg_wrap;
  logic col_wrap;
  logic bank_wrap;
  logic rank_wrap;
  logic row_wrap;
  logic past_last;
  logic walk_end;

  assign active = run && interval != '0;
  assign taken  = scrub.valid && scrub.grant;

  // Count cycles between credits
  assign tick   = active && (tick_count_q >= interval - 1'b1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tick_count_q <= '0;
    end else if (!active || tick) begin
      tick_count_q <= '0;
    end else begin
      tick_count_q <= tick_count_q + 1'b1;
    end
  end

  // Keep the credits owed
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credit_q <= '0;
    end else if (interval == '0) begin
      credit_q <= '0;
    end else if (tick && !taken) begin
      if (credit_q != CREDIT_MAX) begin
        credit_q <= credit_q + 1'b1;
      end
    end else if (taken && !tick) begin
      credit_q <= credit_q - 1'b1;
    end
  end

  // Promote a scrubber that has fallen behind
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      promoted_q <= 1'b0;
    end else begin
      promoted_q <= promote != '0 && credit_q >= promote;
    end
  end

  // Offer the line at the walk position
  always_comb begin
    scrub.line = '0;
    scrub.line.kind = LINE_SCRUB;
    scrub.line.loc.subch = SUBCH_SEL_W'(SUBCH_INDEX);
    scrub.line.loc.rank = rank_q;
    scrub.line.loc.bg = bg_q;
    scrub.line.loc.bank = bank_q;
    scrub.line.loc.row = row_q;
    scrub.line.loc.col = col_q;
    scrub.line.starved = promoted_q;
  end

  assign scrub.valid = rst_n && active && credit_q != '0;
  assign scrub.wdata = '0;
  assign scrub.wmask = '0;
  assign scrub.age = age_q;

  // Age the offered line from the cycle it was first offered
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      age_q <= '0;
    end else if (!scrub.valid || taken) begin
      age_q <= '0;
    end else if (age_q != '1) begin
      age_q <= age_q + 1'b1;
    end
  end

  // Step the walk: bank group fastest, then column, bank, rank and row
  assign bg_wrap = bg_q == BG_W'(NUM_BG - 1);
  assign col_wrap = bg_wrap && col_q == '1;
  assign bank_wrap = col_wrap && bank_q == '1;
  assign rank_wrap = bank_wrap && (!two_ranks || rank_q == RANK_W'(NUM_RANKS - 1));
  assign row_wrap = rank_wrap && row_q >= row_last;

  // End the walk at the next line once LAST drops below the row in progress
  assign past_last = row_q > row_last;
  assign walk_end = row_wrap || past_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bg_q <= '0;
      col_q <= '0;
      bank_q <= '0;
      rank_q <= '0;
      row_q <= '0;
      walk_done <= 1'b0;
    end else begin
      walk_done <= taken && walk_end;
      if (taken && past_last) begin
        bg_q <= '0;
        col_q <= '0;
        bank_q <= '0;
        rank_q <= '0;
        row_q <= '0;
      end else if (taken) begin
        bg_q <= bg_q + 1'b1;
        if (bg_wrap) begin
          col_q <= col_q + 1'b1;
        end
        if (col_wrap) begin
          bank_q <= bank_q + 1'b1;
        end
        if (bank_wrap) begin
          rank_q <= rank_wrap ? '0 : rank_q + 1'b1;
        end
        if (rank_wrap) begin
          row_q <= row_wrap ? '0 : row_q + 1'b1;
        end
      end
    end
  end

endmodule
