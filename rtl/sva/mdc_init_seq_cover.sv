// Command list cover points

module mdc_init_seq_cover (
    input logic clk,
    input logic rst_n,
    input logic [2:0] state,
    // Only the opcode and the WAIT and RESET fields are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [31:0] entry,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic replay_freeze
);

  // Sequencer state and opcode encodings
  localparam logic [2:0] STATE_EXEC = 3'd1;
  localparam logic [2:0] OP_DONE = 3'd0;
  localparam logic [2:0] OP_MRW = 3'd1;
  localparam logic [2:0] OP_WAIT = 3'd2;
  localparam logic [2:0] OP_RESET = 3'd3;

  logic taken;
  logic [2:0] opcode;

  assign taken = state == STATE_EXEC && !replay_freeze;
  assign opcode = entry[31:29];

  // Every entry kind of the list
  c_init_done :
  cover property (@(posedge clk) disable iff (!rst_n) taken && opcode == OP_DONE);

  c_init_mrw :
  cover property (@(posedge clk) disable iff (!rst_n) taken && opcode == OP_MRW);

  c_init_wait :
  cover property (@(posedge clk) disable iff (!rst_n)
      taken && opcode == OP_WAIT && entry[23:0] != '0);

  c_init_wait_zero :
  cover property (@(posedge clk) disable iff (!rst_n)
      taken && opcode == OP_WAIT && entry[23:0] == '0);

  c_init_reset_assert :
  cover property (@(posedge clk) disable iff (!rst_n) taken && opcode == OP_RESET && !entry[0]);

  c_init_reset_release :
  cover property (@(posedge clk) disable iff (!rst_n) taken && opcode == OP_RESET && entry[0]);

  c_init_illegal :
  cover property (@(posedge clk) disable iff (!rst_n) taken && opcode > OP_RESET);

endmodule

bind mdc_init_seq mdc_init_seq_cover u_init_seq_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .state        (seq_q),
    .entry        (entry_q),
    .replay_freeze(replay_freeze)
);
