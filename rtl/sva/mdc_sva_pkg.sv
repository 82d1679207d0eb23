// Checker bounds

package mdc_sva_pkg;
  import mdc_pkg::*;

  localparam int BOUND_W = 20;
  localparam int COMMAND_PIPELINE = 10;
  localparam int REFRESH_STEP = 8;
  localparam int LIMITER_SUBS = 9;

  // Region checks after a REGIONn_CFG write
  // When the write is accepted, at most one check runs and at most one waits per region,
  // because a rewrite replaces the waiting check of its region. Checks run one after
  // another and none takes more than 41 cycles, so DIV_BUSY falls within
  // (NUM_REGIONS + 1) * 41 = 369 cycles after the last accepted write.
  localparam int REGION_CHECK_CYCLES = 41;
  localparam int REGION_CHECK_BOUND = (NUM_REGIONS + 1) * REGION_CHECK_CYCLES;

  // Each function reads only its own fields of the configuration and timing words.
  /* verilator lint_off UNUSEDSIGNAL */

  // Widen a timing value
  function automatic logic [BOUND_W-1:0] cycles(input logic [TCYC_W-1:0] value);
    return BOUND_W'(value);
  endfunction

  // Take the larger of two values
  function automatic logic [BOUND_W-1:0] larger(input logic [BOUND_W-1:0] first,
                                                input logic [BOUND_W-1:0] second);
    return first > second ? first : second;
  endfunction

  // Close a row
  function automatic logic [BOUND_W-1:0] close_cycles(input timing_cyc_t tcyc);
    return larger(larger(cycles(tcyc.act_to_pre), cycles(tcyc.rd_to_pre)), cycles(tcyc.wr_to_pre));
  endfunction

  // Open a row after closing the old one
  function automatic logic [BOUND_W-1:0] open_cycles(input timing_cyc_t tcyc);
    logic [BOUND_W-1:0] after_close;
    logic [BOUND_W-1:0] auto_precharge;
    after_close = close_cycles(tcyc) + cycles(tcyc.pre_to_act);
    after_close = larger(after_close, cycles(tcyc.act_to_act_bank));
    auto_precharge = larger(cycles(tcyc.rda_to_act), cycles(tcyc.wra_to_act));
    return larger(after_close, auto_precharge);
  endfunction

  // Turn the bus around
  function automatic logic [BOUND_W-1:0] turn_cycles(input timing_cyc_t tcyc);
    logic [BOUND_W-1:0] turn;
    turn = larger(cycles(tcyc.rd_to_wr), cycles(tcyc.wr_to_rd_l));
    turn = larger(turn, larger(cycles(tcyc.wr_to_rd_s), cycles(tcyc.wr_to_rd_rank)));
    return larger(turn, larger(cycles(tcyc.rd_to_rd_rank), cycles(tcyc.wr_to_wr_rank)));
  endfunction

  // Space columns in one bank group
  function automatic logic [BOUND_W-1:0] column_cycles(input timing_cyc_t tcyc);
    return larger(cycles(tcyc.rd_to_rd_l), cycles(tcyc.wr_to_wr_l));
  endfunction

  // Reopen a row closed by a refresh event
  function automatic logic [BOUND_W-1:0] reopen_cycles(input timing_cyc_t tcyc);
    logic [BOUND_W-1:0] reopen;
    reopen = close_cycles(tcyc) + cycles(tcyc.pre_to_act) + cycles(tcyc.faw);
    return reopen + cycles(tcyc.act_to_col) + BOUND_W'(COMMAND_PIPELINE);
  endfunction

  // Refresh one rank
  function automatic logic [BOUND_W-1:0] refresh_cycles(input sched_cfg_t cfg,
                                                        input timing_cyc_t tcyc);
    logic [BOUND_W-1:0] refresh;
    logic [BOUND_W-1:0] per_bank;
    if (cfg.refresh_same_bank) begin
      per_bank = close_cycles(tcyc) + cycles(tcyc.pre_to_act) + cycles(tcyc.refsb_to_other);
      per_bank = per_bank + BOUND_W'(REFRESH_STEP);
      refresh  = BOUND_W'(NUM_BANK) * per_bank;
      refresh  = refresh + larger(cycles(tcyc.refsb_to_any), cycles(tcyc.rfmsb_to_any));
    end else begin
      refresh = larger(cycles(tcyc.refab_to_any), cycles(tcyc.rfmab_to_any));
    end
    return refresh;
  endfunction

  // Find which maintenance terms count
  function automatic logic refresh_on(input sched_cfg_t cfg);
    return cfg.refresh_enable || cfg.raa_manage != '0 || cfg.raa_block != '0;
  endfunction

  function automatic logic limiter_on(input sched_cfg_t cfg);
    return cfg.hammer_sub_cycles != '0 && cfg.hammer_limit != '0;
  endfunction

  // Open, turn and issue with the bus otherwise quiet
  function automatic logic [BOUND_W-1:0] quiet_cycles(input timing_cyc_t tcyc);
    logic [BOUND_W-1:0] quiet;
    quiet = open_cycles(tcyc) + cycles(tcyc.faw) + cycles(tcyc.act_to_col);
    quiet = quiet + BOUND_W'(2) * (turn_cycles(tcyc) + column_cycles(tcyc));
    return quiet + BOUND_W'(COMMAND_PIPELINE);
  endfunction

  // Wait of a starved request for its column command (W)
  function automatic logic [BOUND_W-1:0] starved_issue_bound(input sched_cfg_t cfg,
                                                             input timing_cyc_t tcyc);
    logic [BOUND_W-1:0] bound;
    bound = quiet_cycles(tcyc) + BOUND_W'(cfg.batch_cycles_max);
    if (refresh_on(cfg)) begin
      bound = bound + BOUND_W'(2 * NUM_RANKS) * (reopen_cycles(tcyc) + refresh_cycles(cfg, tcyc));
    end
    if (limiter_on(cfg)) begin
      bound = bound + BOUND_W'((1 + 2 * NUM_RANKS) * LIMITER_SUBS) * BOUND_W'(cfg.hammer_sub_cycles);
    end
    return bound;
  endfunction

  // Silent bus while a starved request waits (S)
  function automatic logic [BOUND_W-1:0] starved_stall_bound(input sched_cfg_t cfg,
                                                             input timing_cyc_t tcyc);
    logic [BOUND_W-1:0] bound;
    bound = quiet_cycles(tcyc) + cycles(tcyc.sr_exit);
    if (refresh_on(cfg)) begin
      bound = bound + refresh_cycles(cfg, tcyc);
    end
    return bound;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
