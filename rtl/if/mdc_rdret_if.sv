// Decoded read line returned to the owning port

interface mdc_rdret_if;
  import mdc_pkg::*;

  logic valid;
  logic [PORT_W-1:0] port;
  logic [ROB_IDX_W-1:0] slot;
  logic [LINE_W-1:0] data;
  logic error;

  modport src(
      output valid,
      output port,
      output slot,
      output data,
      output error
  );

  modport dst(
      input valid,
      input port,
      input slot,
      input data,
      input error
  );
endinterface
