// Sub-channel engine to error manager

interface mdc_err_if;
  import mdc_pkg::*;

  // Line address of every admitted line, kept for the log
  logic adm_valid;
  logic [QIDX_W-1:0] adm_qidx;
  logic [LINE_ADDR_W-1:0] adm_line_addr;

  // Decoded line that is not a final replay error
  logic line_valid;
  err_line_t line;
  dram_loc_t line_loc;

  // Completed scrub walk
  logic walk_done;

  // Retired device per rank, for the decoder
  logic [NUM_RANKS-1:0] erase_valid;
  logic [NUM_RANKS-1:0][DEVICE_IDX_W-1:0] erase_device;

  // Scrub settings
  logic [SCRUB_CREDIT_W-1:0] scrub_interval;
  logic [SCRUB_CREDIT_W-1:0] scrub_promote;
  logic [ROW_W-1:0] scrub_row_last;

  modport subch(
      output adm_valid,
      output adm_qidx,
      output adm_line_addr,
      output line_valid,
      output line,
      output line_loc,
      output walk_done,
      input erase_valid,
      input erase_device,
      input scrub_interval,
      input scrub_promote,
      input scrub_row_last
  );

  modport mgr(
      input adm_valid,
      input adm_qidx,
      input adm_line_addr,
      input line_valid,
      input line,
      input line_loc,
      input walk_done,
      output erase_valid,
      output erase_device,
      output scrub_interval,
      output scrub_promote,
      output scrub_row_last
  );
endinterface
