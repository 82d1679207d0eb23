// Power state cover points

module mdc_power_cover
  import mdc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic two_ranks,
    input logic [NUM_RANKS-1:0] rank_idle,
    input logic row_valid,
    input cmd_kind_e row_kind,
    input logic [RANK_W-1:0] row_rank
);

  logic other_busy;
  logic own_busy;

  // Traffic waiting on the other rank or on the rank itself
  assign other_busy = two_ranks && !rank_idle[~row_rank];
  assign own_busy = !rank_idle[row_rank];

  // Enter a state beside traffic to the other rank
  c_power_down_entry_under_traffic :
  cover property (@(posedge clk) disable iff (!rst_n)
      row_valid && row_kind == CMD_PDE && other_busy);

  c_self_refresh_entry_under_traffic :
  cover property (@(posedge clk) disable iff (!rst_n)
      row_valid && row_kind == CMD_SRE && other_busy);

  // Leave a state for traffic to the rank
  c_power_down_exit_under_traffic :
  cover property (@(posedge clk) disable iff (!rst_n)
      row_valid && row_kind == CMD_PDX && own_busy);

  c_self_refresh_exit_under_traffic :
  cover property (@(posedge clk) disable iff (!rst_n)
      row_valid && row_kind == CMD_SRX && own_busy);

endmodule

bind mdc_power mdc_power_cover u_power_cover (
    .clk      (clk),
    .rst_n    (rst_n),
    .two_ranks(two_ranks),
    .rank_idle(rank_idle),
    .row_valid(issue.row_valid),
    .row_kind (issue.row_cmd.kind),
    .row_rank (issue.row_cmd.rank)
);
