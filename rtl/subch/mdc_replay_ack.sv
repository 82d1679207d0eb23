// Write acknowledgement queue of one sub-channel

module mdc_replay_ack
  import mdc_pkg::*;
#(
    parameter int DEPTH = 16,
    parameter int TAU_W = 8
) (
    input logic clk,
    input logic rst_n,

    // Writes as the scheduler issues them
    input logic push_valid,
    input logic [QIDX_W-1:0] push_qidx,
    input logic [TAU_W-1:0] push_tau,

    // Stream position and the age that acknowledges
    input logic [TAU_W-1:0] stream_tau,
    input logic [TAU_W-1:0] ack_age,
    input logic hold,

    output logic ack_valid,
    output logic [QIDX_W-1:0] ack_qidx,
    output logic full
);

  localparam int PTR_W = $clog2(DEPTH);

  logic [DEPTH-1:0][QIDX_W-1:0] qidx_q;
  logic [DEPTH-1:0][TAU_W-1:0] tau_q;
  logic [PTR_W-1:0] write_ptr_q;
  logic [PTR_W-1:0] read_ptr_q;
  logic [PTR_W:0] count_q;
  logic [TAU_W-1:0] acked_limit_q;
  logic [TAU_W-1:0] head_age;
  logic pop;

  // Register the newest stream position that is old enough
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acked_limit_q <= '0;
    end else begin
      acked_limit_q <= stream_tau - ack_age;
    end
  end

  // Pop the oldest write once it is acknowledged
  // The limit lags the stream by one cycle, which only delays an acknowledgement.
  assign head_age = acked_limit_q - tau_q[read_ptr_q];
  assign pop = count_q != '0 && !hold && !head_age[TAU_W-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
    end else begin
      if (push_valid) begin
        write_ptr_q <= write_ptr_q + PTR_W'(1);
      end
      if (pop) begin
        read_ptr_q <= read_ptr_q + PTR_W'(1);
      end
      count_q <= count_q + (PTR_W + 1)'(push_valid) - (PTR_W + 1)'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push_valid) begin
      qidx_q[write_ptr_q] <= push_qidx;
      tau_q[write_ptr_q] <= push_tau;
    end
  end

  assign ack_valid = pop;
  assign ack_qidx = qidx_q[read_ptr_q];
  assign full = count_q == (PTR_W + 1)'(DEPTH);

endmodule
