// Oldest starved entry and starved banks

module mdc_sched_head
  import mdc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // Only the entry state and the merge offer are used.
    /* verilator lint_off UNUSEDSIGNAL */
    mdc_qsched_if.sched queue,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [QDEPTH-1:0][NUM_BANKS_TOTAL-1:0] bank_hot,

    // Oldest waiting entry past the age cap
    output logic [QDEPTH-1:0] head,
    output logic head_write,
    output logic head_hit,
    output logic head_ready,
    output logic head_ready_early,
    output logic head_yield,
    output logic [NUM_BANKS_TOTAL-1:0] head_bank,

    // Banks holding a starved row hit, and closed banks wanted by a starved miss
    output logic [NUM_BANKS_TOTAL-1:0] bank_starved_hit,
    output logic [NUM_BANKS_TOTAL-1:0] bank_starved_miss
);

  logic [QDEPTH-1:0] waiting;
  logic [QDEPTH-1:0] starved_waiting;
  logic [QDEPTH-1:0] oldest;
  logic oldest_any;
  logic [QDEPTH-1:0] first_q;
  logic [QDEPTH-1:0] head_q;
  logic [NUM_BANKS_TOTAL-1:0] head_bank_q;
  logic [NUM_BANKS_TOTAL-1:0] starved_hit_q;
  logic [NUM_BANKS_TOTAL-1:0] starved_miss_q;
  logic merge_free_q;
  logic head_valid;
  logic head_rmw;

  assign waiting = queue.col_read | queue.col_write;
  assign starved_waiting = waiting & queue.starved;

  // Stage one: find the oldest starved entry
  mdc_sched_oldest u_oldest (
      .candidate(starved_waiting),
      .older(queue.older),
      .oldest(oldest),
      .any(oldest_any)
  );

  // Stage two: register the entry together with its bank
  // The bank is taken from the first stage so that both registers always name one entry.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_q <= '0;
      head_q <= '0;
      head_bank_q <= '0;
    end else begin
      logic [NUM_BANKS_TOTAL-1:0] bank;
      bank = '0;
      for (int entry = 0; entry < QDEPTH; entry++) begin
        if (first_q[entry]) begin
          bank = bank | bank_hot[entry];
        end
      end
      first_q <= oldest_any ? oldest : '0;
      head_q <= first_q;
      head_bank_q <= bank;
    end
  end

  // Summarize starved hits and misses per bank
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      starved_hit_q <= '0;
      starved_miss_q <= '0;
    end else begin
      logic [NUM_BANKS_TOTAL-1:0] hits;
      logic [NUM_BANKS_TOTAL-1:0] misses;
      hits = '0;
      misses = '0;
      for (int entry = 0; entry < QDEPTH; entry++) begin
        if (starved_waiting[entry] && queue.row_hit[entry]) begin
          hits = hits | bank_hot[entry];
        end
        if (starved_waiting[entry] && !queue.row_hit[entry]) begin
          misses = misses | bank_hot[entry];
        end
      end
      starved_hit_q <= hits;
      starved_miss_q <= misses;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      merge_free_q <= 1'b0;
    end else begin
      merge_free_q <= queue.merge_free_next;
    end
  end

  // Read the head's state as it stands now
  // A read-modify-write read that finds no free merge line gives up the head's rights, because
  // the line it waits for is freed only by a younger write.
  assign head = head_q & waiting;
  assign head_valid = head != '0;
  assign head_write = (head & queue.col_write) != '0;
  assign head_hit = (head & queue.row_hit) != '0;
  assign head_rmw = (head & queue.rmw_read) != '0;
  assign head_ready_early = head_valid && (!head_rmw || merge_free_q);
  // Cycle-exact merge state, the column picker's own test, so the rights end as a line is taken
  assign head_yield = head_rmw && !queue.merge_free_next;
  assign head_ready = head_ready_early && !head_yield;
  assign head_bank = head_bank_q;
  assign bank_starved_hit = starved_hit_q;
  assign bank_starved_miss = starved_miss_q;

endmodule
