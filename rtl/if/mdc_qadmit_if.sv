// Admission arbiter to transaction queue

interface mdc_qadmit_if;
  import mdc_pkg::*;

  // Line taken this cycle
  logic grant;

  // Granted line, one cycle after its grant
  logic valid;
  line_req_t line;
  logic [LINE_W-1:0] wdata;
  logic [LINE_MASK_W-1:0] wmask;
  logic [QIDX_W-1:0] qidx;

  // Room in the queue
  logic free_valid;
  logic [QIDX_W-1:0] free_idx;
  logic wdb_ready;
  logic [NUM_RANKS-1:0][NUM_BG-1:0] bg_full;

  modport admit(
      output grant,
      output valid,
      output line,
      output wdata,
      output wmask,
      output qidx,
      input free_valid,
      input free_idx,
      input wdb_ready,
      input bg_full
  );

  modport queue(
      input grant,
      input valid,
      input line,
      input wdata,
      input wmask,
      input qidx,
      output free_valid,
      output free_idx,
      output wdb_ready,
      output bg_full
  );
endinterface
