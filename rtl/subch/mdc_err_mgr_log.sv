// Error log, two entries in and one out per cycle

module mdc_err_mgr_log
  import mdc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [NUM_SUBCH-1:0] push,
    input err_log_entry_t [NUM_SUBCH-1:0] entry,
    input logic pop,
    output logic head_valid,
    output err_log_entry_t head,
    output logic [LOG_PTR_W:0] count,
    output logic dropped
);

  localparam int COUNT_W = LOG_PTR_W + 1;

  err_log_entry_t [LOG_DEPTH-1:0] entry_q;
  logic [LOG_PTR_W-1:0] rptr_q;
  logic [LOG_PTR_W-1:0] wptr_q;
  logic [COUNT_W-1:0] count_q;

  logic popped;
  logic [COUNT_W-1:0] room_count;
  logic [NUM_SUBCH-1:0] accept;
  logic [LOG_PTR_W-1:0] second_ptr;

  // Apply the pop before the new entries
  assign popped = pop && count_q != '0;
  assign room_count = count_q - COUNT_W'(popped);

  // Accept entries in sub-channel order while there is room
  always_comb begin
    accept[0] = push[0] && room_count < COUNT_W'(LOG_DEPTH);
    accept[1] = push[1] && (room_count + COUNT_W'(accept[0])) < COUNT_W'(LOG_DEPTH);
  end

  assign second_ptr = wptr_q + LOG_PTR_W'(accept[0]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rptr_q  <= '0;
      wptr_q  <= '0;
      count_q <= '0;
      dropped <= 1'b0;
    end else begin
      rptr_q  <= rptr_q + LOG_PTR_W'(popped);
      wptr_q  <= wptr_q + LOG_PTR_W'(accept[0]) + LOG_PTR_W'(accept[1]);
      count_q <= room_count + COUNT_W'(accept[0]) + COUNT_W'(accept[1]);
      dropped <= (push & ~accept) != '0;
    end
  end

  // Store entries
  always_ff @(posedge clk) begin
    if (accept[0]) begin
      entry_q[wptr_q] <= entry[0];
    end
    if (accept[1]) begin
      entry_q[second_ptr] <= entry[1];
    end
  end

  assign head_valid = count_q != '0;
  assign head = head_valid ? entry_q[rptr_q] : '0;
  assign count = count_q;

endmodule
