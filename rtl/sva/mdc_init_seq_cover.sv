// Command list cover points

module mdc_init_seq_cover
  import mdc_reg_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [2:0] state,
    input logic [31:0] entry,
    input logic replay_freeze
);

  // Sequencer state of an entry being run
  localparam logic [2:0] STATE_EXEC = 3'd1;

  // Only the opcode and the WAIT and RESET fields are used here.
  /* verilator lint_off UNUSEDSIGNAL */
  seq_entry_done_layout_t any_entry;
  seq_entry_wait_layout_t wait_entry;
  seq_entry_reset_layout_t reset_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic taken;

  assign any_entry = entry;
  assign wait_entry = entry;
  assign reset_entry = entry;
  assign taken = state == STATE_EXEC && !replay_freeze;

  // Every entry kind of the list
  c_init_done :
  cover property (@(posedge clk) disable iff (!rst_n)
      taken && any_entry.opcode == OPCODE_SEQ_ENTRY_DONE);

  c_init_mrw :
  cover property (@(posedge clk) disable iff (!rst_n)
      taken && any_entry.opcode == OPCODE_SEQ_ENTRY_MRW);

  c_init_wait :
  cover property (@(posedge clk) disable iff (!rst_n)
      taken && any_entry.opcode == OPCODE_SEQ_ENTRY_WAIT && wait_entry.cycles != '0);

  c_init_wait_zero :
  cover property (@(posedge clk) disable iff (!rst_n)
      taken && any_entry.opcode == OPCODE_SEQ_ENTRY_WAIT && wait_entry.cycles == '0);

  c_init_reset_assert :
  cover property (@(posedge clk) disable iff (!rst_n)
      taken && any_entry.opcode == OPCODE_SEQ_ENTRY_RESET && !reset_entry.level);

  c_init_reset_release :
  cover property (@(posedge clk) disable iff (!rst_n)
      taken && any_entry.opcode == OPCODE_SEQ_ENTRY_RESET && reset_entry.level);

  c_init_illegal :
  cover property (@(posedge clk) disable iff (!rst_n)
      taken && any_entry.opcode > OPCODE_SEQ_ENTRY_RESET);

endmodule

bind mdc_init_seq mdc_init_seq_cover u_init_seq_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .state        (seq_q),
    .entry        (entry_q),
    .replay_freeze(replay_freeze)
);
