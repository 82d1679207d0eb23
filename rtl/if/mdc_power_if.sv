// Power and mode-register commands into the scheduler's row slot

interface mdc_power_if;
  import mdc_pkg::*;

  // Ranks taken out of scheduling
  logic [NUM_RANKS-1:0] rank_hold;

  // Command for the row slot of the next command register
  logic inject_valid;
  dfi_cmd_t inject_cmd;

  // Ranks are being put into self-refresh after the block was disabled
  logic parking;

  // Power command kept by the scheduler through a replay, from the cycle it is withdrawn
  logic inject_held;

  modport unit(
      output rank_hold,
      output inject_valid,
      output inject_cmd,
      output parking,
      input inject_held
  );

  modport sched(
      input rank_hold,
      input inject_valid,
      input inject_cmd,
      input parking,
      output inject_held
  );
endinterface
