// DFI data path checks

module mdc_dfi_subch_sva
  import mdc_pkg::*;
#(
    parameter int WRITE_TAG_SLOTS = 16,
    parameter int WRITE_TAG_W = 11,
    parameter int WINDOW_CYCLES = 3,
    parameter int READ_EN_SLOTS = 32,
    parameter int READ_TAG_DEPTH = 32,
    parameter int READ_TAG_PTR_W = 5
) (
    input logic clk,
    input logic rst_n,
    input logic col_valid,
    input logic write_cmd,
    input logic read_cmd,
    input logic [TCK_W-1:0] wl_tck,
    input logic [TCK_W-1:0] rl_tck,
    input logic [TCK_W-1:0] write_delay,
    input logic [WRITE_TAG_SLOTS-1:0][WRITE_TAG_W-1:0] write_tag,
    input logic egr_valid,
    input logic enc_valid,
    input logic [WINDOW_CYCLES*NUM_PHASES-1:0] write_window_en,
    input logic [WINDOW_CYCLES*NUM_PHASES-1:0] write_en,
    input logic [READ_TAG_PTR_W:0] read_tag_count,
    input logic read_tag_pop,
    input logic failed,
    input logic [NUM_PHASES-1:0][3:0] dfi_cmd_kind,
    input logic [NUM_PHASES-1:0] dfi_wrdata_en,
    input logic [NUM_PHASES-1:0] dfi_rddata_en,
    input logic [NUM_PHASES-1:0] dfi_rddata_valid
);

  localparam int PIPE_CYCLES = WDB_READ_LATENCY + ENC_LATENCY + 1;
  localparam int MIN_WRITE_LATENCY = NUM_PHASES * PIPE_CYCLES;
  localparam int MAX_WRITE_LATENCY = NUM_PHASES * (PIPE_CYCLES + WRITE_TAG_SLOTS + 1) - 1;
  localparam int MAX_READ_LATENCY = NUM_PHASES * (READ_EN_SLOTS - WINDOW_CYCLES + 2) - 1;

  localparam int SLOT_INDEX_W = $clog2(WRITE_TAG_SLOTS + 1);

  logic [WRITE_TAG_SLOTS:0] write_tag_valid;
  logic [SLOT_INDEX_W-1:0] delay_slot;
  logic [WINDOW_CYCLES*NUM_PHASES-1:0] write_en_shifted;

  always_comb begin
    write_tag_valid = '0;
    for (int i = 0; i < WRITE_TAG_SLOTS; i++) begin
      write_tag_valid[i] = write_tag[i][WRITE_TAG_W-1];
    end
  end

  assign delay_slot = write_delay[SLOT_INDEX_W-1:0];
  assign write_en_shifted = write_en >> NUM_PHASES;

  // Idle the interface in reset
  a_idle_in_reset :
  assert property (@(posedge clk) !rst_n |-> dfi_cmd_kind == '0 && dfi_wrdata_en == '0 &&
      dfi_rddata_en == '0);

  // Use only the command phases
  a_free_phases_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      dfi_cmd_kind[1] == CMD_NOP && dfi_cmd_kind[3] == CMD_NOP);

  // Space column commands by a burst
  a_column_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) col_valid |=> !col_valid);

  // Keep latencies within the pipeline
  a_write_latency_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_cmd |-> wl_tck >= TCK_W'(MIN_WRITE_LATENCY) && wl_tck <= TCK_W'(MAX_WRITE_LATENCY));

  a_read_latency_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_cmd |-> rl_tck >= TCK_W'(NUM_PHASES) && rl_tck <= TCK_W'(MAX_READ_LATENCY));

  // Never overwrite a waiting write tag
  // A tag enters the slot before its delay, where the tag of that slot would shift in.
  a_write_tag_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_cmd && write_delay != '0 && write_delay <= TCK_W'(WRITE_TAG_SLOTS) |->
      !write_tag_valid[delay_slot]);

  // Encode each write burst on time
  a_burst_on_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      egr_valid |-> ##(WDB_READ_LATENCY + ENC_LATENCY) enc_valid);

  // Never lay a burst over another
  a_write_phases_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      enc_valid |-> (write_window_en & write_en_shifted) == '0);

  // Keep the read tag queue within bounds
  a_read_tag_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_cmd |-> read_tag_count < (READ_TAG_PTR_W + 1)'(READ_TAG_DEPTH));

  a_read_tag_present :
  assert property (@(posedge clk) disable iff (!rst_n) read_tag_pop |-> read_tag_count != '0);

  // Take read tags at most every other cycle
  // The port's reorder buffer takes a returned line of one sub-channel at most every
  // other cycle, so a tag popped right after another can lose its line.
  a_read_tag_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) read_tag_pop |=> !read_tag_pop);

  // Expect no read data without an outstanding read
  // Data is taken in the cycle after it arrives unless the replay has failed by then.
  // After a failed replay the PHY still returns data of shown reads whose tags were popped
  // without it.
  a_read_data_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      dfi_rddata_valid != '0 && read_tag_count == '0 |=> failed);

  a_rddata_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(dfi_rddata_valid));

endmodule

bind mdc_dfi_subch mdc_dfi_subch_sva #(
    .WRITE_TAG_SLOTS(WRITE_TAG_SLOTS),
    .WRITE_TAG_W    ($bits(write_tag_t)),
    .WINDOW_CYCLES  (WINDOW_CYCLES),
    .READ_EN_SLOTS  (READ_EN_SLOTS),
    .READ_TAG_DEPTH (READ_TAG_DEPTH),
    .READ_TAG_PTR_W (READ_TAG_PTR_W)
) u_dfi_subch_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .col_valid       (issue.col_valid),
    .write_cmd       (write_cmd),
    .read_cmd        (read_cmd),
    .wl_tck          (tcyc.wl_tck),
    .rl_tck          (tcyc.rl_tck),
    .write_delay     (write_delay_q),
    .write_tag       (write_tag_q),
    .egr_valid       (wdb.egr_valid),
    .enc_valid       (enc_valid),
    .write_window_en (write_window_en),
    .write_en        (write_en_q),
    .read_tag_count  (read_tag_count_q),
    .read_tag_pop    (read_tag_pop),
    .failed          (failed),
    .dfi_cmd_kind    (dfi_cmd_kind),
    .dfi_wrdata_en   (dfi_wrdata_en),
    .dfi_rddata_en   (dfi_rddata_en),
    .dfi_rddata_valid(dfi_rddata_valid)
);
