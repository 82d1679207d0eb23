// Error log checks

module mdc_err_mgr_log_sva
  import mdc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [NUM_SUBCH-1:0] push,
    input logic [NUM_SUBCH-1:0] accept,
    input logic pop,
    input logic [LOG_PTR_W:0] count,
    input logic head_valid,
    input err_log_entry_t head,
    input logic dropped
);

  logic [LOG_PTR_W+1:0] wanted;

  assign wanted = (LOG_PTR_W + 2)'(count) - (LOG_PTR_W + 2)'(pop && count != '0)
      + (LOG_PTR_W + 2)'(push[0]) + (LOG_PTR_W + 2)'(push[1]);

  // Never hold more than the log depth
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= (LOG_PTR_W + 1)'(LOG_DEPTH));

  // Take every entry that fits and drop the rest
  a_accept_when_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      wanted <= (LOG_PTR_W + 2)'(LOG_DEPTH) |-> accept == push);

  a_drop_when_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      wanted > (LOG_PTR_W + 2)'(LOG_DEPTH) |=> dropped);

  a_drop_reason :
  assert property (@(posedge clk) disable iff (!rst_n) dropped |-> $past(
      wanted > (LOG_PTR_W + 2)'(LOG_DEPTH)
  ));

  // Accept sub-channel B only behind A
  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) accept[1] && push[0] |-> accept[0]);

  // Keep the head until it is popped
  a_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid && !pop |=> head == $past(head));

  a_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop && !head_valid && push == '0 |=> !head_valid);

  // Observe a full log
  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) dropped);

endmodule

bind mdc_err_mgr_log mdc_err_mgr_log_sva u_err_mgr_log_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .push      (push),
    .accept    (accept),
    .pop       (pop),
    .count     (count),
    .head_valid(head_valid),
    .head      (head),
    .dropped   (dropped)
);
