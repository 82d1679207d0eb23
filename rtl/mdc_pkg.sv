// Mordent-DMC shared definitions

package mdc_pkg;

  // Block geometry
  localparam int NUM_PORTS = 4;
  localparam int PORT_W = 2;
  localparam int NUM_SOURCES = NUM_PORTS + 1;
  localparam int SCRUB_SOURCE = NUM_PORTS;
  localparam int NUM_SUBCH = 2;
  localparam int NUM_RANKS = 2;
  localparam int RANK_W = 1;
  localparam int NUM_PHASES = 4;
  localparam int PHASE_W = 2;

  // AXI side
  localparam int AXI_ADDR_W = 40;
  localparam int AXI_DATA_W = 256;
  localparam int AXI_STRB_W = AXI_DATA_W / 8;
  localparam int LINE_BYTES = 64;
  localparam int LINE_OFFSET_W = 6;
  localparam int LINE_W = LINE_BYTES * 8;
  localparam int LINE_MASK_W = LINE_BYTES;
  localparam int LINE_ADDR_W = AXI_ADDR_W - LINE_OFFSET_W;

  // DRAM organization of one sub-channel
  localparam int NUM_BG = 8;
  localparam int BG_W = 3;
  localparam int NUM_BANK = 4;
  localparam int BANK_W = 2;
  localparam int BANKS_PER_RANK = NUM_BG * NUM_BANK;
  localparam int NUM_BANKS_TOTAL = NUM_RANKS * BANKS_PER_RANK;
  localparam int BANK_ID_W = RANK_W + BG_W + BANK_W;
  localparam int ROW_W = 18;
  localparam int MIN_ROW_BITS = 14;
  localparam int COL_W = 7;
  localparam int DFI_COL_W = 11;
  localparam int COL_SHIFT = DFI_COL_W - COL_W;
  localparam int SUBCH_SEL_W = 1;

  // Line index cut, from bit 0: sub-channel, bank group, column, bank, rank, row
  localparam int IDX_SUBCH_LSB = 0;
  localparam int IDX_BG_LSB = IDX_SUBCH_LSB + SUBCH_SEL_W;
  localparam int IDX_COL_LSB = IDX_BG_LSB + BG_W;
  localparam int IDX_BANK_LSB = IDX_COL_LSB + COL_W;
  localparam int IDX_RANK_LSB = IDX_BANK_LSB + BANK_W;
  localparam int FOLD_SRC_W = ROW_W + RANK_W;
  localparam int NUM_FOLD_OUT = SUBCH_SEL_W + BG_W + BANK_W;

  // Address regions
  localparam int NUM_REGIONS = 8;
  localparam int REGION_W = 3;
  localparam int REGION_SIZE_W = 26;
  localparam int PITCH_W = 11;
  localparam int TILE_LOG_W = 3;
  localparam int TILE_POS_W = 11;
  localparam int RECIP_SHIFT = 37;
  localparam int RECIP_W = RECIP_SHIFT + 1;

  // Queues and buffers
  localparam int QDEPTH = 64;
  localparam int QIDX_W = 6;
  localparam int ROB_DEPTH = 64;
  localparam int ROB_IDX_W = 6;
  localparam int MERGE_DEPTH = 8;
  localparam int MERGE_IDX_W = 3;
  localparam int STAGE_DEPTH = 8;

  // DFI data of one sub-channel
  localparam int NUM_DEVICES = 10;
  localparam int NUM_DATA_DEVICES = 8;
  localparam int DEVICE_W = 4;
  localparam int DEVICE_IDX_W = 4;
  localparam int BEAT_W = NUM_DEVICES * DEVICE_W;
  localparam int BURST_BEATS = 16;
  localparam int BEATS_PER_PHASE = 2;
  localparam int PHASE_DATA_W = BEAT_W * BEATS_PER_PHASE;
  localparam int BURST_W = BEAT_W * BURST_BEATS;
  localparam int BURST_PHASES = BURST_BEATS / BEATS_PER_PHASE;
  localparam int BURST_CYCLES = BURST_PHASES / NUM_PHASES;
  localparam int CODEWORDS = 8;
  localparam int SYMBOL_W = 8;
  localparam int SYNDROME_W = 2 * SYMBOL_W;

  // Pipeline depths fixed between units
  localparam int MAP_LATENCY = 7;
  localparam int TIMING_LOOKAHEAD = 2;
  localparam int WDB_READ_LATENCY = 2;
  localparam int WDB_ADMIT_WAIT = 8;
  localparam int WDB_ADMIT_BOUND = 16;
  localparam int WDB_LOAD_MAX = 15;
  localparam int ENC_LATENCY = 1;
  localparam int DEC_LATENCY = 2;

  // ALERT replay limits
  localparam int REPLAY_MAX_LATENCY = 64;
  localparam int REPLAY_HISTORY = 24;
  localparam int REPLAY_HISTORY_W = 5;
  localparam int REPLAY_TAU_W = 8;

  // Register windows of the units, in address order
  localparam int NUM_CSR_WINDOWS = 4;
  localparam int CSR_WINDOW_REPLAY = 0;
  localparam int CSR_WINDOW_ERROR = 1;
  localparam int CSR_WINDOW_POWER = 2;
  localparam int CSR_WINDOW_PERF = 3;

  // Cycles a line has waited for admission, saturating
  localparam int ADMIT_AGE_W = 16;

  // Check-symbol pattern that marks a poisoned line, alpha^k in codeword k
  // A pattern that changes between codewords keeps a constant single-device
  // error from turning every codeword of a poisoned line into a correction.
  localparam logic [CODEWORDS-1:0][SYMBOL_W-1:0] POISON_CHECK_XOR = {
    8'h80, 8'h40, 8'h20, 8'h10, 8'h08, 8'h04, 8'h02, 8'h01
  };

  // Fixed command phases
  localparam int COL_PHASE = 0;
  localparam int ROW_PHASE = 2;

  // Derived timing widths (controller cycles)
  localparam int TCYC_W = 10;
  localparam int REFI_W = 14;
  localparam int TCK_W = 16;

  // Row-hammer counter widths
  localparam int RAA_W = 10;
  localparam int HAMMER_W = 16;

  // Power management
  localparam int IDLE_COUNT_W = 24;
  localparam int PD_IDLE_W = 16;

  typedef enum logic [1:0] {
    POWER_ACTIVE = 2'd0,
    POWER_DOWN = 2'd1,
    POWER_SELF_REFRESH = 2'd2
  } power_state_e;

  // Initialization command list
  localparam int SEQ_DEPTH = 64;
  localparam int SEQ_IDX_W = 6;
  localparam int SEQ_WAIT_W = 24;

  // Performance counters
  localparam int PERF_W = 48;
  localparam int PERF_LOW_W = 24;
  localparam int PERF_LAT_W = 16;

  // Events of one sub-channel in one cycle
  typedef struct packed {
    logic rd;
    logic wr;
    logic act;
    logic pre;
    logic row_hit;
    logic row_miss;
    logic turn;
    logic refab;
    logic refsb;
    logic rfm;
    logic limit;
    logic replay;
    logic [2:0] data_phases;
    logic [1:0] pd_ranks;
    logic [1:0] sr_ranks;
    logic mrw;
  } subch_events_t;

  // Interrupt status bits
  localparam int NUM_INTERRUPTS = 9;
  localparam int INT_CFG_ERR = 0;
  localparam int INT_CORR = 1;
  localparam int INT_UNCORR = 2;
  localparam int INT_POISON = 3;
  localparam int INT_DEV_MARKED = 4;
  localparam int INT_DEV_RETIRED = 5;
  localparam int INT_LOG_OVF = 6;
  localparam int INT_REPLAY_FAIL = 7;
  localparam int INT_DEV_CANDIDATE = 8;

  // AXI responses
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_EXOKAY = 2'b01;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;
  localparam logic [1:0] BURST_FIXED = 2'b00;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [1:0] BURST_WRAP = 2'b10;

  // DFI command kinds
  typedef enum logic [3:0] {
    CMD_NOP   = 4'd0,
    CMD_ACT   = 4'd1,
    CMD_RD    = 4'd2,
    CMD_WR    = 4'd3,
    CMD_PRE   = 4'd4,
    CMD_PRESB = 4'd5,
    CMD_PREAB = 4'd6,
    CMD_REFAB = 4'd7,
    CMD_REFSB = 4'd8,
    CMD_RFMAB = 4'd9,
    CMD_RFMSB = 4'd10,
    CMD_MRW   = 4'd11,
    CMD_PDE   = 4'd12,
    CMD_PDX   = 4'd13,
    CMD_SRE   = 4'd14,
    CMD_SRX   = 4'd15
  } cmd_kind_e;

  // One decoded command on one DFI phase
  typedef struct packed {
    cmd_kind_e kind;
    logic [RANK_W-1:0] rank;
    logic [BG_W-1:0] bg;
    logic [BANK_W-1:0] bank;
    logic [ROW_W-1:0] row;
    logic [DFI_COL_W-1:0] col;
    logic ap;
    logic mr_rcd;
    logic [7:0] mr_addr;
    logic [7:0] mr_data;
  } dfi_cmd_t;

  // DRAM location of one line
  typedef struct packed {
    logic [SUBCH_SEL_W-1:0] subch;
    logic [RANK_W-1:0] rank;
    logic [BG_W-1:0] bg;
    logic [BANK_W-1:0] bank;
    logic [ROW_W-1:0] row;
    logic [COL_W-1:0] col;
  } dram_loc_t;

  // Line kinds at admission
  typedef enum logic [1:0] {
    LINE_READ  = 2'd0,
    LINE_WRITE = 2'd1,
    LINE_RMW   = 2'd2,
    LINE_SCRUB = 2'd3
  } line_kind_e;

  // A mapped line offered for admission
  typedef struct packed {
    line_kind_e kind;
    dram_loc_t loc;
    logic [PORT_W-1:0] port;
    logic [ROB_IDX_W-1:0] slot;
    logic urgent;
    logic starved;
    logic [LINE_ADDR_W-1:0] line_addr;
  } line_req_t;

  // Column command tag, carried from issue to the data path
  typedef enum logic [1:0] {
    TAG_READ     = 2'd0,
    TAG_RMW_READ = 2'd1,
    TAG_WRITE    = 2'd2,
    TAG_SCRUB    = 2'd3
  } tag_kind_e;

  typedef struct packed {
    tag_kind_e kind;
    logic [QIDX_W-1:0] qidx;
    logic [PORT_W-1:0] port;
    logic [ROB_IDX_W-1:0] slot;
    logic merge;
    logic [MERGE_IDX_W-1:0] merge_idx;
    logic retry;
  } col_tag_t;

  // Decoder verdict for one line
  // A read completed after a failed ALERT replay is aborted, a final error that is never retried.
  typedef enum logic [1:0] {
    DEC_CLEAN   = 2'd0,
    DEC_CORR    = 2'd1,
    DEC_UNCORR  = 2'd2,
    DEC_ABORTED = 2'd3
  } dec_status_e;

  // Error manager sizes
  localparam int FAULT_COUNT_W = 8;
  localparam int ERR_COUNT_W = 32;
  localparam int LOG_DEPTH = 16;
  localparam int LOG_PTR_W = 4;
  localparam int CODEWORD_IDX_W = 3;
  localparam int SCRUB_CREDIT_W = 16;
  localparam int WALK_COUNT_W = 16;
  localparam int NUM_ERR_SLOTS = NUM_SUBCH * NUM_RANKS;
  localparam int ERR_SLOT_W = SUBCH_SEL_W + RANK_W;

  // What a decoded line does to its queue entry
  typedef enum logic [1:0] {
    ACTION_FREE       = 2'd0,
    ACTION_WRITE_BACK = 2'd1,
    ACTION_MERGE      = 2'd2,
    ACTION_RETRY      = 2'd3
  } line_action_e;

  // Decoded line reported to the error manager
  typedef struct packed {
    tag_kind_e kind;
    logic retry;
    dec_status_e status;
    logic localized;
    logic [DEVICE_IDX_W-1:0] device;
    logic [CODEWORD_IDX_W-1:0] codeword;
    logic [SYNDROME_W-1:0] syndrome;
    logic [QIDX_W-1:0] qidx;
  } err_line_t;

  // Source of a log entry
  typedef enum logic [1:0] {
    LOG_SOURCE_READ  = 2'd0,
    LOG_SOURCE_RMW   = 2'd1,
    LOG_SOURCE_SCRUB = 2'd2
  } log_source_e;

  // One error log entry
  typedef struct packed {
    log_source_e source;
    dec_status_e verdict;
    logic retried;
    logic localized;
    logic addr_valid;
    logic [DEVICE_IDX_W-1:0] device;
    logic [CODEWORD_IDX_W-1:0] codeword;
    logic [SYNDROME_W-1:0] syndrome;
    dram_loc_t loc;
    logic [LINE_ADDR_W-1:0] line_addr;
  } err_log_entry_t;

  // Derived timing values in controller cycles
  typedef struct packed {
    logic [TCYC_W-1:0] act_to_col;
    logic [TCYC_W-1:0] act_to_pre;
    logic [TCYC_W-1:0] act_to_act_bank;
    logic [TCYC_W-1:0] pre_to_act;
    logic [TCYC_W-1:0] act_to_act_s;
    logic [TCYC_W-1:0] act_to_act_l;
    logic [TCYC_W-1:0] faw;
    logic [TCYC_W-1:0] rd_to_rd_s;
    logic [TCYC_W-1:0] rd_to_rd_l;
    logic [TCYC_W-1:0] wr_to_wr_s;
    logic [TCYC_W-1:0] wr_to_wr_l;
    logic [TCYC_W-1:0] rd_to_wr;
    logic [TCYC_W-1:0] wr_to_rd_s;
    logic [TCYC_W-1:0] wr_to_rd_l;
    logic [TCYC_W-1:0] rd_to_rd_rank;
    logic [TCYC_W-1:0] wr_to_wr_rank;
    logic [TCYC_W-1:0] wr_to_rd_rank;
    logic [TCYC_W-1:0] rd_to_pre;
    logic [TCYC_W-1:0] wr_to_pre;
    logic [TCYC_W-1:0] rda_to_act;
    logic [TCYC_W-1:0] wra_to_act;
    logic [TCYC_W-1:0] refab_to_any;
    logic [TCYC_W-1:0] refsb_to_any;
    logic [TCYC_W-1:0] rfmab_to_any;
    logic [TCYC_W-1:0] rfmsb_to_any;
    logic [TCYC_W-1:0] refsb_to_other;
    logic [TCYC_W-1:0] mrw_to_any;
    logic [TCYC_W-1:0] pd_exit;
    logic [TCYC_W-1:0] sr_exit;
    logic [TCYC_W-1:0] pd_min;
    logic [TCYC_W-1:0] sr_min;
    logic [REFI_W-1:0] refi;
    logic [TCK_W-1:0] rl_tck;
    logic [TCK_W-1:0] wl_tck;
  } timing_cyc_t;

  // One address region
  typedef struct packed {
    logic enable;
    logic tiled;
    logic [LINE_ADDR_W-1:0] base;
    logic [REGION_SIZE_W-1:0] size;
    logic [TILE_LOG_W-1:0] tile_w_log2;
    logic [TILE_LOG_W-1:0] tile_h_log2;
    logic [PITCH_W-1:0] pitch;
    logic [RECIP_W-1:0] recip;
  } region_cfg_t;

  // Mapping configuration shared by the four mappers
  typedef struct packed {
    region_cfg_t [NUM_REGIONS-1:0] region;
    logic [NUM_REGIONS-1:0][LINE_ADDR_W:0] region_end;
    logic [NUM_FOLD_OUT-1:0][FOLD_SRC_W-1:0] fold_mask;
    logic two_ranks;
    logic [4:0] row_bits;
  } map_cfg_t;

  // Firewall windows, one set per port
  localparam int FW_WINDOWS = 8;
  localparam int FW_PAGE_LSB = 12;
  localparam int FW_PAGE_W = AXI_ADDR_W - FW_PAGE_LSB;
  localparam int FW_ACCESS_W = 4;
  localparam int FW_OUTSTANDING_W = 8;

  // Access bits, indexed by {non-secure, write}
  localparam int FW_SECURE_READ = 0;
  localparam int FW_SECURE_WRITE = 1;
  localparam int FW_NONSECURE_READ = 2;
  localparam int FW_NONSECURE_WRITE = 3;

  typedef struct packed {
    logic enable;
    logic [FW_PAGE_W-1:0] base;
    logic [FW_PAGE_W-1:0] limit;
    logic [FW_ACCESS_W-1:0] access;
  } fw_window_t;

  typedef struct packed {
    fw_window_t [FW_WINDOWS-1:0] window;
    logic [FW_ACCESS_W-1:0] default_access;
  } fw_port_cfg_t;

  // One refused burst, as the record keeps it
  typedef struct packed {
    logic valid;
    logic write;
    logic nonsecure;
    logic [7:0] id;
    logic [AXI_ADDR_W-1:0] addr;
  } fw_refusal_t;

  // Scheduling and queue configuration of both sub-channels
  typedef struct packed {
    logic enable;
    logic two_ranks;
    logic auto_precharge;
    logic [15:0] age_cap;
    logic [QIDX_W:0] wr_high;
    logic [QIDX_W:0] wr_low;
    logic [7:0] rd_batch_max;
    logic [7:0] wr_batch_max;
    logic [7:0] batch_min;
    logic [11:0] batch_cycles_max;
    logic [QIDX_W:0] occ_cap;
    logic [NUM_PORTS-1:0][7:0] port_weight;
    logic refresh_enable;
    logic refresh_same_bank;
    logic [3:0] ref_postpone_max;
    logic [3:0] ref_pullin_max;
    logic [RAA_W-1:0] raa_manage;
    logic [RAA_W-1:0] raa_block;
    logic [RAA_W-1:0] raa_decrement;
    logic [HAMMER_W-1:0] hammer_sub_cycles;
    logic [HAMMER_W-1:0] hammer_limit;
  } sched_cfg_t;

endpackage
