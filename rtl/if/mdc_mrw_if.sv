// Mode-register write requests from the sequencer to one sub-channel

interface mdc_mrw_if;
  import mdc_pkg::*;

  logic valid;
  logic [RANK_W-1:0] rank;
  logic rcd;
  logic [7:0] addr;
  logic [7:0] data;
  logic done;

  modport src(output valid, output rank, output rcd, output addr, output data, input done);

  modport dst(input valid, input rank, input rcd, input addr, input data, output done);
endinterface
