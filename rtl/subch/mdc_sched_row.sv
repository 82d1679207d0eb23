// Activate and precharge picker

module mdc_sched_row
  import mdc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    mdc_qsched_if.sched queue,
    input logic [QDEPTH-1:0][NUM_BANKS_TOTAL-1:0] bank_hot,
    input logic [QDEPTH-1:0][NUM_RANKS-1:0] rank_hot,

    // Stage one inputs
    input logic write_mode,
    input logic [NUM_BANKS_TOTAL-1:0] bank_row_ok,
    input logic [NUM_BANKS_TOTAL-1:0] bank_row_ok_starved,
    input logic [NUM_BANKS_TOTAL-1:0] bank_row_ok_head,
    // Entries whose bank the head gives back this cycle
    input logic [QDEPTH-1:0] bank_released,
    input logic [QDEPTH-1:0] bank_released_starved,
    input logic [QDEPTH-1:0] head,

    // Commands issued this cycle
    input logic [NUM_RANKS-1:0] issued_act_ranks,
    input logic [NUM_RANKS-1:0] issued_all_bank_ranks,
    input logic [NUM_BANKS_TOTAL-1:0] issued_banks,

    output logic pick_valid,
    output logic [QDEPTH-1:0] pick,
    output logic pick_act
);

  typedef enum logic [1:0] {
    CLASS_STARVED,
    CLASS_URGENT,
    CLASS_DIRECTION,
    CLASS_ANY
  } row_class_e;

  localparam int NUM_CLASSES = 4;

  logic [NUM_CLASSES-1:0][QDEPTH-1:0] class_d;
  logic [NUM_CLASSES-1:0][QDEPTH-1:0] class_q;
  logic [QDEPTH-1:0] act_q;
  logic [QDEPTH-1:0] drop;
  logic [NUM_CLASSES-1:0][QDEPTH-1:0] oldest;
  logic [NUM_CLASSES-1:0] class_any;

  // Stage one: register eligibility and class of each entry
  always_comb begin
    for (int entry = 0; entry < QDEPTH; entry++) begin
      logic eligible;
      logic same_direction;
      logic bank_ok;
      // Entries of the other direction may only open closed banks, to avoid row thrashing.
      // The head may also close its bank in either batch.
      same_direction = write_mode ? queue.col_write[entry] : queue.col_read[entry];
      if (head[entry]) begin
        bank_ok = (bank_hot[entry] & bank_row_ok_head) != '0;
      end else if (queue.starved[entry]) begin
        bank_ok = (bank_hot[entry] & bank_row_ok_starved) != '0 || bank_released_starved[entry];
      end else begin
        bank_ok = (bank_hot[entry] & bank_row_ok) != '0 || bank_released[entry];
      end
      eligible = (queue.col_read[entry] || queue.col_write[entry]) && !queue.row_hit[entry]
          && bank_ok && (same_direction || !queue.bank_open[entry] || head[entry]);
      class_d[CLASS_STARVED][entry] = eligible && queue.starved[entry];
      class_d[CLASS_URGENT][entry] = eligible && same_direction && queue.urgent[entry];
      class_d[CLASS_DIRECTION][entry] = eligible && same_direction;
      class_d[CLASS_ANY][entry] = eligible;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      class_q <= '0;
      act_q   <= '0;
    end else begin
      class_q <= class_d;
      act_q   <= ~queue.bank_open;
    end
  end

  // Stage two: drop entries that meet the command now issuing
  always_comb begin
    for (int entry = 0; entry < QDEPTH; entry++) begin
      drop[entry] = (rank_hot[entry] & issued_all_bank_ranks) != '0
          || (act_q[entry] && (rank_hot[entry] & issued_act_ranks) != '0)
          || (bank_hot[entry] & issued_banks) != '0;
    end
  end

  // Pick the oldest of each class in parallel
  for (genvar class_idx = 0; class_idx < NUM_CLASSES; class_idx++) begin : g_class
    mdc_sched_oldest u_oldest (
        .candidate(class_q[class_idx] & ~drop),
        .older(queue.older),
        .oldest(oldest[class_idx]),
        .any(class_any[class_idx])
    );
  end

  // Take the best class
  always_comb begin
    pick = '0;
    for (int class_idx = NUM_CLASSES - 1; class_idx >= 0; class_idx--) begin
      if (class_any[class_idx]) begin
        pick = oldest[class_idx];
      end
    end
    pick_valid = class_any != '0;
    pick_act   = (pick & act_q) != '0;
  end

endmodule
