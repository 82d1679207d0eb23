// Replay buffer checks

module mdc_replay_sva
  import mdc_pkg::*;
#(
    parameter int RING_CYCLES = 32,
    parameter int TAU_W = 8
) (
    input logic clk,
    input logic rst_n,
    input logic record,
    input logic [TAU_W-1:0] stream_q,
    input logic start_now,
    input logic fail_now,
    input logic [TAU_W-1:0] window_tau,
    input logic take_copy,
    input logic [TAU_W-1:0] read_q,
    input logic [TAU_W-1:0] end_q,
    input logic replay_q,
    input logic [NUM_SUBCH-1:0] sched_col_valid,
    input logic [NUM_SUBCH-1:0] sched_row_valid,
    input logic [NUM_SUBCH-1:0] ack_full,
    input logic [NUM_SUBCH-1:0] ack_push
);

  localparam int RING_W = $clog2(RING_CYCLES);

  // Shadow of the cycle that each buffer slot holds
  logic [RING_CYCLES-1:0][TAU_W-1:0] stamp_q;
  logic [RING_CYCLES-1:0] stamped_q;
  logic [TAU_W-1:0] next_record_q;
  logic record_seen_q;
  logic [TAU_W-1:0] next_copy_q;
  logic copy_expected_q;
  logic [TAU_W-1:0] window_size;
  logic [RING_W-1:0] read_slot;

  // A window ends at the held scheduler cycle, or after the cycle now recorded
  assign window_size = (replay_q ? end_q : stream_q + TAU_W'(1)) - window_tau;
  assign read_slot = read_q[RING_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stamped_q <= '0;
      record_seen_q <= 1'b0;
      next_record_q <= '0;
      copy_expected_q <= 1'b0;
      next_copy_q <= '0;
    end else begin
      if (record) begin
        stamp_q[stream_q[RING_W-1:0]] <= stream_q;
        stamped_q[stream_q[RING_W-1:0]] <= 1'b1;
        record_seen_q <= 1'b1;
        next_record_q <= stream_q + TAU_W'(1);
      end
      if (start_now || fail_now) begin
        copy_expected_q <= 1'b1;
        next_copy_q <= window_tau;
      end else if (take_copy) begin
        next_copy_q <= next_copy_q + TAU_W'(1);
      end
    end
  end

  // Record every scheduler cycle once, in order, and nothing while frozen
  a_record_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      record && record_seen_q |-> stream_q == next_record_q);

  a_no_issue_while_frozen :
  assert property (@(posedge clk) disable iff (!rst_n)
      replay_q |-> sched_col_valid == '0 && sched_row_valid == '0);

  // Keep a new window inside the buffer
  a_window_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_now || fail_now |-> window_size != '0 && window_size <= TAU_W'(RING_CYCLES));

  // Copy every slot of the window once, in order, from the cycle it was recorded in
  a_copy_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_copy |-> copy_expected_q && read_q == next_copy_q);

  a_copy_not_overwritten :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_copy |-> stamped_q[read_slot] && stamp_q[read_slot] == read_q);

  // End a replay only after the whole window, and resume recording where it ended
  a_replay_covers_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      $fell(replay_q) |-> next_copy_q == end_q && stream_q == end_q);

  // Never drop a write acknowledgement for want of room
  a_ack_room :
  assert property (@(posedge clk) disable iff (!rst_n) (ack_full & ack_push) == '0);

endmodule

bind mdc_replay mdc_replay_sva #(
    .TAU_W(TAU_W)
) u_replay_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .record         (u_ctrl.record),
    .stream_q       (u_ctrl.stream_q),
    .start_now      (u_ctrl.start_now),
    .fail_now       (u_ctrl.fail_now),
    .window_tau     (u_ctrl.window_tau),
    .take_copy      (u_ctrl.take_copy),
    .read_q         (u_ctrl.read_q),
    .end_q          (u_ctrl.end_q),
    .replay_q       (u_ctrl.replay_q),
    .sched_col_valid(sched_col_valid),
    .sched_row_valid(sched_row_valid),
    .ack_full       (ack_full),
    .ack_push       (ack_push)
);
