// Staged line offered to one sub-channel's admission arbiter

interface mdc_admit_if;
  import mdc_pkg::*;

  logic valid;
  line_req_t line;
  logic [LINE_W-1:0] wdata;
  logic [LINE_MASK_W-1:0] wmask;
  // Age in this cycle of the line offered in the next one
  logic [ADMIT_AGE_W-1:0] age;
  logic grant;
  logic [NUM_RANKS-1:0][NUM_BG-1:0] bg_block;

  modport src(
      output valid,
      output line,
      output wdata,
      output wmask,
      output age,
      input grant,
      input bg_block
  );

  modport dst(
      input valid,
      input line,
      input wdata,
      input wmask,
      input age,
      output grant,
      output bg_block
  );
endinterface
