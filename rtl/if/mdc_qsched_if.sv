// Transaction queue state seen by the scheduler

interface mdc_qsched_if;
  import mdc_pkg::*;

  // Entry state, one bit per entry
  logic [QDEPTH-1:0] queued;
  logic [QDEPTH-1:0] col_read;
  logic [QDEPTH-1:0] col_write;
  logic [QDEPTH-1:0] rmw_read;
  logic [QDEPTH-1:0] hazard_clear;
  logic [QDEPTH-1:0] row_hit;
  logic [QDEPTH-1:0] bank_open;
  logic [QDEPTH-1:0] starved;
  logic [QDEPTH-1:0] urgent;

  // Relative age, older[i][j] when entry i arrived before entry j
  logic [QDEPTH-1:0][QDEPTH-1:0] older;

  // Entry fields for the command register
  logic [QDEPTH-1:0][RANK_W-1:0] rank;
  logic [QDEPTH-1:0][BG_W-1:0] bg;
  logic [QDEPTH-1:0][BANK_W-1:0] bank;
  logic [QDEPTH-1:0][ROW_W-1:0] row;
  logic [QDEPTH-1:0][COL_W-1:0] col;
  logic [QDEPTH-1:0][PORT_W-1:0] port;
  logic [QDEPTH-1:0][ROB_IDX_W-1:0] slot;
  tag_kind_e [QDEPTH-1:0] tag_kind;
  logic [QDEPTH-1:0] merge;
  logic [QDEPTH-1:0][MERGE_IDX_W-1:0] merge_idx;
  logic [QDEPTH-1:0] retry;

  // Entry locations as registered one-hot masks, indexed as the bank summaries
  logic [QDEPTH-1:0][NUM_BANKS_TOTAL-1:0] bank_hot;
  logic [QDEPTH-1:0][NUM_RANKS*NUM_BG-1:0] group_hot;
  logic [QDEPTH-1:0][NUM_RANKS-1:0] rank_hot;

  // Bank summaries, indexed rank * BANKS_PER_RANK + bg * NUM_BANK + bank
  logic [NUM_BANKS_TOTAL-1:0] bank_is_open;
  logic [NUM_BANKS_TOTAL-1:0] bank_read_hits;
  logic [NUM_BANKS_TOTAL-1:0] bank_write_hits;
  logic [NUM_BANKS_TOTAL-1:0] bank_hit_shared;
  logic [NUM_BANKS_TOTAL-1:0] bank_force_read;
  logic [NUM_BANKS_TOTAL-1:0] bank_force_write;

  // Batching inputs
  logic [QIDX_W:0] write_ready_count;
  logic read_waiting;
  logic read_pressing;
  logic write_pressing;
  logic merge_pressing;

  // Merge buffer line for the next read-modify-write read, and whether one is free next cycle
  logic merge_free_next;
  logic [MERGE_IDX_W-1:0] merge_free_idx;

  // Line in its first admission stage
  logic new_valid;
  logic [RANK_W-1:0] new_rank;
  logic [BG_W-1:0] new_bg;
  logic [BANK_W-1:0] new_bank;
  logic [ROW_W-1:0] new_row;

  // Ranks without queued entries
  logic [NUM_RANKS-1:0] rank_idle;

  modport queue(
      output queued,
      output col_read,
      output col_write,
      output rmw_read,
      output hazard_clear,
      output row_hit,
      output bank_open,
      output starved,
      output urgent,
      output older,
      output rank,
      output bg,
      output bank,
      output row,
      output col,
      output port,
      output slot,
      output tag_kind,
      output merge,
      output merge_idx,
      output retry,
      output bank_hot,
      output group_hot,
      output rank_hot,
      output bank_is_open,
      output bank_read_hits,
      output bank_write_hits,
      output bank_hit_shared,
      output bank_force_read,
      output bank_force_write,
      output write_ready_count,
      output read_waiting,
      output read_pressing,
      output write_pressing,
      output merge_pressing,
      output merge_free_next,
      output merge_free_idx,
      output new_valid,
      output new_rank,
      output new_bg,
      output new_bank,
      output new_row,
      output rank_idle
  );

  modport sched(
      input queued,
      input col_read,
      input col_write,
      input rmw_read,
      input hazard_clear,
      input row_hit,
      input bank_open,
      input starved,
      input urgent,
      input older,
      input rank,
      input bg,
      input bank,
      input row,
      input col,
      input port,
      input slot,
      input tag_kind,
      input merge,
      input merge_idx,
      input retry,
      input bank_hot,
      input group_hot,
      input rank_hot,
      input bank_is_open,
      input bank_read_hits,
      input bank_write_hits,
      input bank_hit_shared,
      input bank_force_read,
      input bank_force_write,
      input write_ready_count,
      input read_waiting,
      input read_pressing,
      input write_pressing,
      input merge_pressing,
      input merge_free_next,
      input merge_free_idx,
      input new_valid,
      input new_rank,
      input new_bg,
      input new_bank,
      input new_row,
      input rank_idle
  );
endinterface
