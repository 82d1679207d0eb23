// Queue entry life cycle for checkers

module mdc_sva_entry_track
  import mdc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Admission, verdicts and write completion
    input logic adm_valid,
    input logic [QIDX_W-1:0] adm_idx,
    input logic dec_valid,
    input logic [QIDX_W-1:0] dec_idx,
    input line_action_e dec_action,
    input logic ack_valid,
    input logic [QIDX_W-1:0] ack_idx,
    input logic out_valid,
    input logic [QIDX_W-1:0] out_idx,

    // Entries in the queue, and those freed this cycle
    output logic [QDEPTH-1:0] held,
    output logic [QDEPTH-1:0] free_now
);

  logic [QDEPTH-1:0] held_q;
  logic [QDEPTH-1:0] acked_q;
  logic [QDEPTH-1:0] read_out_q;

  assign held = held_q;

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

  // Follow every entry from admission to free
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q <= '0;
      acked_q <= '0;
      read_out_q <= '0;
    end else begin
      for (int entry = 0; entry < QDEPTH; entry++) begin
        if (ack_valid && ack_idx == QIDX_W'(entry)) begin
          acked_q[entry] <= 1'b1;
        end
        if (out_valid && out_idx == QIDX_W'(entry)) begin
          read_out_q[entry] <= 1'b1;
        end
        if (free_now[entry]) begin
          held_q[entry] <= 1'b0;
        end
        if (adm_valid && adm_idx == QIDX_W'(entry)) begin
          held_q[entry] <= 1'b1;
          acked_q[entry] <= 1'b0;
          read_out_q[entry] <= 1'b0;
        end
      end
    end
  end

endmodule
