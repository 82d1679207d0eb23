// Refresh and row-hammer requests to the scheduler

interface mdc_refresh_if;
  import mdc_pkg::*;

  // All-bank refresh per rank
  logic [NUM_RANKS-1:0] ref_due;
  logic [NUM_RANKS-1:0] ref_pullin;
  logic [NUM_RANKS-1:0] ref_force;

  // Same-bank refresh per rank and bank index
  logic [NUM_RANKS-1:0][NUM_BANK-1:0] sb_pullin;
  logic [NUM_RANKS-1:0][NUM_BANK-1:0] sb_force;

  // Row-hammer management per bank and bank group
  logic [NUM_RANKS-1:0][BANKS_PER_RANK-1:0] rfm_req;
  logic [NUM_RANKS-1:0][BANKS_PER_RANK-1:0] bank_act_block;
  logic [NUM_RANKS-1:0][NUM_BG-1:0] bg_act_block;

  // Blocked banks summed per rank and per rank and bank index
  logic [NUM_RANKS-1:0] rank_act_block;
  logic [NUM_RANKS-1:0][NUM_BANK-1:0] index_act_block;

  modport manager(
      output ref_due,
      output ref_pullin,
      output ref_force,
      output sb_pullin,
      output sb_force,
      output rfm_req,
      output bank_act_block,
      output bg_act_block,
      output rank_act_block,
      output index_act_block
  );

  modport sched(
      input ref_due,
      input ref_pullin,
      input ref_force,
      input sb_pullin,
      input sb_force,
      input rfm_req,
      input bank_act_block,
      input bg_act_block,
      input rank_act_block,
      input index_act_block
  );
endinterface
