// Replay control of one sub-channel

interface mdc_replay_if;
  import mdc_pkg::*;

  // Scheduler and timing engine hold
  logic freeze;

  // Freeze and ALERT gate of the next cycle, for the scheduler's own copies
  logic freeze_next;
  logic alert_next;

  // Write acknowledgement to the transaction queue
  logic wr_ack_valid;
  logic [QIDX_W-1:0] wr_ack_qidx;

  // Data path controls
  logic cmd_gate;
  logic failed;
  logic rollback_valid;
  logic [REPLAY_HISTORY_W-1:0] rollback_depth;

  // Start of each replay, for the performance counters
  logic started;

  modport replay(
      output freeze,
      output freeze_next,
      output alert_next,
      output wr_ack_valid,
      output wr_ack_qidx,
      output cmd_gate,
      output failed,
      output rollback_valid,
      output rollback_depth,
      output started
  );

  modport subch(
      input freeze,
      input freeze_next,
      input alert_next,
      input wr_ack_valid,
      input wr_ack_qidx,
      input cmd_gate,
      input failed,
      input rollback_valid,
      input rollback_depth,
      input started
  );
endinterface
