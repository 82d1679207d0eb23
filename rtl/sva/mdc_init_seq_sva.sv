// Initialization sequencer checker

module mdc_init_seq_sva
  import mdc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic running,
    input logic busy,
    input logic done,
    input logic err,
    input logic mrw_busy,
    input logic list_write,
    input logic [NUM_SUBCH-1:0] mrw_valid,
    input logic [NUM_SUBCH-1:0] mrw_offer,
    input logic [NUM_SUBCH-1:0] mrw_done,
    input logic [RANK_W-1:0] mrw_rank,
    input logic [7:0] mrw_addr,
    input logic [7:0] mrw_data,
    input logic freeze,
    input logic settled,
    input logic reset_level,
    input logic [SEQ_WAIT_W-1:0] wait_count,
    input logic [SEQ_IDX_W-1:0] pointer
);

  // Status bits exclude each other
  a_busy_not_done :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) busy |-> !done && !err)
  else $error("sequencer busy with done or error set");

  a_done_not_err :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !(done && err))
  else $error("sequencer done and in error");

  // The list and the run-time write never overlap
  a_one_user :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !(busy && mrw_busy))
  else $error("run-time write accepted while the list runs");

  a_list_stable :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) list_write |-> !busy)
  else $error("command list written while it runs");

  // Stop the list and its WAIT count during a replay freeze
  a_frozen :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      freeze |=> $stable(wait_count) && $stable(reset_level))
  else $error("sequencer moved during a replay freeze");

  // Hold the list and its writes while the block is disabled
  a_disabled_held :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      busy && !running |=> $stable(pointer) && $stable(wait_count) && $stable(reset_level) && busy)
  else $error("command list moved while the block was disabled");

  a_disabled_quiet :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      busy && !running |-> mrw_offer == '0)
  else $error("list MRW offered while the block was disabled");

  // Change the reset level only when every command is acknowledged
  a_reset_settled :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      reset_level != $past(reset_level) |-> $past(settled))
  else $error("reset level changed before the commands ahead of it were acknowledged");

  // Hold each request until its sub-channel answers
  for (genvar s = 0; s < NUM_SUBCH; s++) begin : g_subch
    a_request_held :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        mrw_valid[s] && !mrw_done[s] |=> mrw_valid[s] && $stable(
        mrw_rank
    ) && $stable(
        mrw_addr
    ) && $stable(
        mrw_data
    ))
    else $error("sub-channel %0d request dropped before its answer", s);

    a_done_once :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1) mrw_done[s] |=> !mrw_done[s])
    else $error("sub-channel %0d answered twice", s);
  end

endmodule

bind mdc_init_seq mdc_init_seq_sva u_init_seq_sva (
    .clk(clk),
    .rst_n(rst_n),
    .running(running),
    .busy(busy_q),
    .done(done_q),
    .err(err_q),
    .mrw_busy(mrw_busy_q),
    .list_write(write_commit && access_seq),
    .mrw_valid(pending_q),
    .mrw_offer({mrw_b.valid, mrw_a.valid}),
    .mrw_done(done_in),
    .mrw_rank(rank_now),
    .mrw_addr(addr_q),
    .mrw_data(data_q),
    .freeze(replay_freeze),
    .settled(settled),
    .reset_level(reset_level_q),
    .wait_count(wait_q),
    .pointer(pointer_q)
);
