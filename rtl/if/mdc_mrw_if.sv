// Mode-register write requests from the sequencer to one sub-channel

interface mdc_mrw_if;
  import mdc_pkg::*;

  logic valid;
  logic [RANK_W-1:0] rank;
  logic rcd;
  logic [7:0] addr;
  logic [7:0] data;
  logic done;

  // Ranks that a run-time write still owes an MRW on this sub-channel
  logic [NUM_RANKS-1:0] owed;

  modport src(
      output valid,
      output rank,
      output rcd,
      output addr,
      output data,
      output owed,
      input done
  );

  modport dst(input valid, input rank, input rcd, input addr, input data, input owed, output done);
endinterface
