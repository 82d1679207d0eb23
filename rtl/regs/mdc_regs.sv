// APB register block

module mdc_regs
  import mdc_pkg::*;
  import mdc_reg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4 slave
    input logic [15:0] paddr,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    // Only the security bit of the protection attributes restricts a register.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [2:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [31:0] prdata,
    output logic pready,
    output logic pslverr,

    // Configuration of the units
    output map_cfg_t map_cfg,
    output sched_cfg_t sched_cfg,
    output timing_cyc_t tcyc,

    // DFI control and block status
    output logic dfi_init_start,
    output logic dfi_reset_n,
    input  logic dfi_init_complete,
    input  logic idle,
    input  logic stopped,

    // Interrupts
    input logic [NUM_INTERRUPTS-1:0] int_set,
    output logic irq,
    output logic cfg_refused,

    // Firewalls
    input logic [NUM_PORTS-1:0][FW_ACCESS_W-1:0] fw_default,
    output fw_port_cfg_t [NUM_PORTS-1:0] fw_shadow,
    output logic fw_commit,
    input fw_refusal_t [NUM_PORTS-1:0][1:0] fw_refusal,
    input logic [NUM_PORTS-1:0] fw_settled,
    input logic [NUM_PORTS-1:0] fw_quiet,
    output logic fw_irq,

    // Register windows of the units
    mdc_csr_if.host csr[NUM_CSR_WINDOWS]
);

  localparam int DATA_W = 32;
  localparam int STRB_W = DATA_W / 8;
  localparam int WEIGHT_W = 8;
  localparam int ROW_BITS_W = 5;
  localparam int AGE_W = 16;
  localparam int WATERMARK_W = QIDX_W + 1;
  localparam int BATCH_W = 8;
  localparam int BATCH_CYCLES_W = 12;
  localparam int REFRESH_COUNT_W = 4;
  localparam int NUM_WINDOWS = NUM_CSR_WINDOWS;
  localparam int WINDOW_SHIFT = 9;
  localparam logic [NUM_WINDOWS-1:0][15:0] WINDOW_BASE = {
    16'h0c00, 16'h0a00, 16'h0800, 16'h0600
  };

  // Interrupt bits in their register positions
  function automatic int_status_layout_t interrupt_word(input logic [NUM_INTERRUPTS-1:0] events);
    interrupt_word = '0;
    interrupt_word.cfg_err = events[INT_CFG_ERR];
    interrupt_word.corr = events[INT_CORR];
    interrupt_word.uncorr = events[INT_UNCORR];
    interrupt_word.poison = events[INT_POISON];
    interrupt_word.dev_marked = events[INT_DEV_MARKED];
    interrupt_word.dev_retired = events[INT_DEV_RETIRED];
    interrupt_word.log_ovf = events[INT_LOG_OVF];
    interrupt_word.replay_fail = events[INT_REPLAY_FAIL];
    interrupt_word.dev_candidate = events[INT_DEV_CANDIDATE];
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [NUM_INTERRUPTS-1:0] interrupt_events(input int_status_layout_t word);
    interrupt_events = '0;
    interrupt_events[INT_CFG_ERR] = word.cfg_err;
    interrupt_events[INT_CORR] = word.corr;
    interrupt_events[INT_UNCORR] = word.uncorr;
    interrupt_events[INT_POISON] = word.poison;
    interrupt_events[INT_DEV_MARKED] = word.dev_marked;
    interrupt_events[INT_DEV_RETIRED] = word.dev_retired;
    interrupt_events[INT_LOG_OVF] = word.log_ovf;
    interrupt_events[INT_REPLAY_FAIL] = word.replay_fail;
    interrupt_events[INT_DEV_CANDIDATE] = word.dev_candidate;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Stored fields
  logic ctrl_enable;
  logic ctrl_init_start;
  logic ctrl_dram_reset_n;
  logic [NUM_INTERRUPTS-1:0] int_status;
  logic [NUM_INTERRUPTS-1:0] int_enable;
  logic two_ranks;
  logic [ROW_BITS_W-1:0] row_bits;
  logic auto_precharge;
  logic [AGE_W-1:0] age_cap;
  logic [WATERMARK_W-1:0] wr_high;
  logic [WATERMARK_W-1:0] wr_low;
  logic [BATCH_W-1:0] batch_min;
  logic [BATCH_W-1:0] rd_batch_max;
  logic [BATCH_W-1:0] wr_batch_max;
  logic [BATCH_CYCLES_W-1:0] batch_cycles_max;
  logic [WATERMARK_W-1:0] occ_cap;
  logic [NUM_PORTS-1:0][WEIGHT_W-1:0] port_weight;
  logic refresh_enable;
  logic refresh_same_bank;
  logic [REFRESH_COUNT_W-1:0] ref_postpone_max;
  logic [REFRESH_COUNT_W-1:0] ref_pullin_max;
  logic [RAA_W-1:0] raa_manage;
  logic [RAA_W-1:0] raa_block;
  logic [RAA_W-1:0] raa_decrement;
  logic [HAMMER_W-1:0] hammer_sub_cycles;
  logic [HAMMER_W-1:0] hammer_limit;

  // Address decode
  logic sel_ctrl;
  logic sel_status;
  logic sel_int_status;
  logic sel_int_enable;
  logic sel_geometry;
  logic sel_sched;
  logic sel_batch;
  logic sel_batch_limit;
  logic sel_admit;
  logic sel_port_weight;
  logic sel_refresh;
  logic sel_timing;
  logic sel_map;
  logic sel_map_static;
  logic sel_raa;
  logic sel_raa_decrement;
  logic sel_hammer_window;
  logic sel_hammer_limit;
  logic sel_version;
  logic sel_id;
  logic sel_firewall;
  logic sel_secure_unit;
  logic [NUM_WINDOWS-1:0] sel_window;
  logic [NUM_WINDOWS-1:0] window_hit;
  logic [NUM_WINDOWS-1:0][DATA_W-1:0] window_rdata;
  logic [NUM_WINDOWS-1:0] window_refuse;
  logic [NUM_WINDOWS-1:0] window_static;

  // Hold the selects for the access phase
  typedef struct packed {
    logic ctrl;
    logic int_status;
    logic int_enable;
    logic geometry;
    logic sched;
    logic batch;
    logic batch_limit;
    logic admit;
    logic port_weight;
    logic refresh;
    logic timing;
    logic map;
    logic raa;
    logic raa_decrement;
    logic hammer_window;
    logic hammer_limit;
    logic firewall;
    logic [NUM_WINDOWS-1:0] window;
  } select_t;

  select_t selected;

  logic addr_mapped;
  logic addr_static;
  logic addr_secure;
  logic addr_locked;
  logic [DATA_W-1:0] read_word;

  // Transfer state
  logic ready_q;
  logic [15:0] addr_q;
  logic mapped_q;
  logic static_q;
  logic secure_q;
  logic locked_q;
  logic write_q;
  logic [DATA_W-1:0] wdata_q;
  logic [STRB_W-1:0] strobe_q;
  logic nonsecure_q;
  logic stopping;
  logic [DATA_W-1:0] held_word;
  logic access;
  logic enable_request;
  logic write_commit;
  logic [DATA_W-1:0] byte_mask;
  logic [DATA_W-1:0] write_word;
  logic [DATA_W-1:0] written_ones;

  // Written word seen through each layout, reserved bits are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  ctrl_layout_t write_ctrl;
  geometry_layout_t write_geometry;
  sched_layout_t write_sched;
  batch_layout_t write_batch;
  batch_limit_layout_t write_batch_limit;
  admit_layout_t write_admit;
  port_weight_layout_t write_port_weight;
  refresh_layout_t write_refresh;
  raa_layout_t write_raa;
  raa_decrement_layout_t write_raa_decrement;
  hammer_window_layout_t write_hammer_window;
  hammer_limit_layout_t write_hammer_limit;
  /* verilator lint_on UNUSEDSIGNAL */

  // Timing, region and fold register units
  logic [DATA_W-1:0] timing_rdata;
  logic [DATA_W-1:0] map_rdata;
  logic timing_write;
  logic map_write;
  logic div_busy;
  logic region_refused;
  logic running;

  // Firewall registers
  logic [DATA_W-1:0] firewall_rdata;
  logic firewall_locked;
  logic firewall_write;
  logic global_lock;

  // Decode the address
  always_comb begin
    sel_ctrl = paddr == ADDR_CTRL;
    sel_status = paddr == ADDR_STATUS;
    sel_int_status = paddr == ADDR_INT_STATUS;
    sel_int_enable = paddr == ADDR_INT_ENABLE;
    sel_geometry = paddr == ADDR_GEOMETRY;
    sel_sched = paddr == ADDR_SCHED;
    sel_batch = paddr == ADDR_BATCH;
    sel_batch_limit = paddr == ADDR_BATCH_LIMIT;
    sel_admit = paddr == ADDR_ADMIT;
    sel_port_weight = paddr == ADDR_PORT_WEIGHT;
    sel_refresh = paddr == ADDR_REFRESH;
    sel_raa = paddr == ADDR_RAA;
    sel_raa_decrement = paddr == ADDR_RAA_DECREMENT;
    sel_hammer_window = paddr == ADDR_HAMMER_WINDOW;
    sel_hammer_limit = paddr == ADDR_HAMMER_LIMIT;
    sel_version = paddr == ADDR_VERSION;
    sel_id = paddr == ADDR_ID;
    sel_secure_unit = paddr == ADDR_ERR_CTRL || paddr == ADDR_RETIRE || paddr == ADDR_INIT_CTRL ||
        paddr == ADDR_MRW_CMD || paddr[15:8] == ADDR_SEQ0_ENTRY[15:8];
    for (int w = 0; w < NUM_WINDOWS; w++) begin
      sel_window[w] = (paddr >> WINDOW_SHIFT) == (WINDOW_BASE[w] >> WINDOW_SHIFT);
    end
  end

  // Offer the address to the unit windows
  for (genvar w = 0; w < NUM_WINDOWS; w++) begin : g_window_setup
    assign csr[w].addr = paddr;
    assign window_hit[w] = sel_window[w] && csr[w].hit;
    assign window_rdata[w] = csr[w].rdata;
    assign window_refuse[w] = csr[w].refuse;
    assign window_static[w] = sel_window[w] && csr[w].hit_static;
  end

  assign addr_static = sel_geometry || sel_refresh || sel_timing || sel_map_static || sel_raa
      || sel_raa_decrement || sel_hammer_window || sel_hammer_limit || window_static != '0;
  assign addr_mapped = addr_static || sel_ctrl || sel_status || sel_int_status || sel_int_enable
      || sel_sched || sel_batch || sel_batch_limit || sel_admit || sel_port_weight || sel_map
      || sel_version || sel_id || sel_firewall || window_hit != '0;

  // Keep non-secure software off the mapping, timing, DRAM control and firewall registers
  assign addr_secure = addr_static || sel_ctrl || sel_firewall || sel_secure_unit;
  assign addr_locked = firewall_locked || (global_lock && (sel_geometry || sel_map_static));

  // Assemble the addressed word
  always_comb begin
    ctrl_layout_t ctrl_word;
    status_layout_t status_word;
    int_status_layout_t int_status_word;
    int_enable_layout_t int_enable_word;
    geometry_layout_t geometry_word;
    sched_layout_t sched_word;
    batch_layout_t batch_word;
    batch_limit_layout_t batch_limit_word;
    admit_layout_t admit_word;
    port_weight_layout_t port_weight_word;
    refresh_layout_t refresh_word;
    raa_layout_t raa_word;
    raa_decrement_layout_t raa_decrement_word;
    hammer_window_layout_t hammer_window_word;
    hammer_limit_layout_t hammer_limit_word;

    ctrl_word = '0;
    ctrl_word.enable = ctrl_enable;
    ctrl_word.init_start = ctrl_init_start;
    ctrl_word.dram_reset_n = ctrl_dram_reset_n;
    status_word = '0;
    status_word.init_complete = dfi_init_complete;
    status_word.running = ctrl_enable && dfi_init_complete;
    status_word.div_busy = div_busy;
    status_word.idle = idle;
    status_word.stopping = stopping;
    int_status_word = interrupt_word(int_status);
    int_enable_word = interrupt_word(int_enable);
    geometry_word = '0;
    geometry_word.two_ranks = two_ranks;
    geometry_word.row_bits = row_bits;
    sched_word = '0;
    sched_word.auto_precharge = auto_precharge;
    sched_word.age_cap = age_cap;
    batch_word = '0;
    batch_word.wr_high = wr_high;
    batch_word.wr_low = wr_low;
    batch_word.batch_min = batch_min;
    batch_limit_word = '0;
    batch_limit_word.rd_max = rd_batch_max;
    batch_limit_word.wr_max = wr_batch_max;
    batch_limit_word.cycles_max = batch_cycles_max;
    admit_word = '0;
    admit_word.occ_cap = occ_cap;
    port_weight_word.w0 = port_weight[0];
    port_weight_word.w1 = port_weight[1];
    port_weight_word.w2 = port_weight[2];
    port_weight_word.w3 = port_weight[3];
    refresh_word = '0;
    refresh_word.enable = refresh_enable;
    refresh_word.same_bank = refresh_same_bank;
    refresh_word.postpone_max = ref_postpone_max;
    refresh_word.pullin_max = ref_pullin_max;
    raa_word = '0;
    raa_word.manage = raa_manage;
    raa_word.block = raa_block;
    raa_decrement_word = '0;
    raa_decrement_word.value = raa_decrement;
    hammer_window_word = '0;
    hammer_window_word.sub_cycles = hammer_sub_cycles;
    hammer_limit_word = '0;
    hammer_limit_word.acts = hammer_limit;

    read_word = '0;
    if (sel_ctrl) read_word |= ctrl_word;
    if (sel_status) read_word |= status_word;
    if (sel_int_status) read_word |= int_status_word;
    if (sel_int_enable) read_word |= int_enable_word;
    if (sel_geometry) read_word |= geometry_word;
    if (sel_sched) read_word |= sched_word;
    if (sel_batch) read_word |= batch_word;
    if (sel_batch_limit) read_word |= batch_limit_word;
    if (sel_admit) read_word |= admit_word;
    if (sel_port_weight) read_word |= port_weight_word;
    if (sel_refresh) read_word |= refresh_word;
    if (sel_raa) read_word |= raa_word;
    if (sel_raa_decrement) read_word |= raa_decrement_word;
    if (sel_hammer_window) read_word |= hammer_window_word;
    if (sel_hammer_limit) read_word |= hammer_limit_word;
    if (sel_timing) read_word |= timing_rdata;
    if (sel_map) read_word |= map_rdata;
    if (sel_version) read_word |= RESET_VERSION;
    if (sel_id) read_word |= RESET_ID;
    if (sel_firewall) read_word |= firewall_rdata;
    for (int w = 0; w < NUM_WINDOWS; w++) begin
      if (window_hit[w]) read_word |= window_rdata[w];
    end
  end

  // Capture read data and decode during the setup phase
  // Registering here keeps the APB outputs off the address decode. Fields
  // that software writes cannot change between setup and access. The write
  // controls and data are taken here as well, because APB4 holds them through
  // the access phase. This keeps the APB inputs off the path that runs through
  // the refusals of the units to pslverr and the commits.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q     <= 1'b0;
      addr_q      <= '0;
      mapped_q    <= 1'b0;
      static_q    <= 1'b0;
      secure_q    <= 1'b0;
      locked_q    <= 1'b0;
      write_q     <= 1'b0;
      wdata_q     <= '0;
      strobe_q    <= '0;
      nonsecure_q <= 1'b0;
      selected    <= '0;
      held_word   <= '0;
    end else begin
      ready_q <= 1'b1;
      if (psel && !(penable && ready_q)) begin
        addr_q <= paddr;
        mapped_q <= addr_mapped;
        static_q <= addr_static;
        secure_q <= addr_secure;
        locked_q <= addr_locked;
        write_q <= pwrite;
        wdata_q <= pwdata;
        strobe_q <= pstrb;
        nonsecure_q <= pprot[1];
        selected.ctrl <= sel_ctrl;
        selected.int_status <= sel_int_status;
        selected.int_enable <= sel_int_enable;
        selected.geometry <= sel_geometry;
        selected.sched <= sel_sched;
        selected.batch <= sel_batch;
        selected.batch_limit <= sel_batch_limit;
        selected.admit <= sel_admit;
        selected.port_weight <= sel_port_weight;
        selected.refresh <= sel_refresh;
        selected.timing <= sel_timing;
        selected.map <= sel_map;
        selected.raa <= sel_raa;
        selected.raa_decrement <= sel_raa_decrement;
        selected.hammer_window <= sel_hammer_window;
        selected.hammer_limit <= sel_hammer_limit;
        selected.firewall <= sel_firewall;
        selected.window <= window_hit;
        held_word <= read_word;
      end
    end
  end

  assign pready = ready_q && rst_n;
  assign prdata = held_word;

  // Refuse bad accesses with no effect
  assign access = psel && penable && ready_q;
  assign enable_request = write_ctrl.enable;

  always_comb begin
    pslverr = 1'b0;
    if (access) begin
      if (!mapped_q) pslverr = 1'b1;
      if (write_q && static_q && (ctrl_enable || stopping)) pslverr = 1'b1;
      if (write_q && selected.ctrl && enable_request && div_busy) pslverr = 1'b1;
      if ((selected.window & window_refuse) != '0) pslverr = 1'b1;
      if (write_q && secure_q && nonsecure_q) pslverr = 1'b1;
      if (write_q && locked_q) pslverr = 1'b1;
    end
  end

  // Merge written bytes into the held word
  always_comb begin
    for (int b = 0; b < STRB_W; b++) begin
      byte_mask[b*8+:8] = {8{strobe_q[b]}};
    end
  end

  // Give the units the written ones apart from the merged word, because an
  // unstrobed lane of the merged word holds the read value, which can be 1
  assign written_ones = wdata_q & byte_mask;
  assign write_word = written_ones | (held_word & ~byte_mask);
  assign write_ctrl = write_word;
  assign write_geometry = write_word;
  assign write_sched = write_word;
  assign write_batch = write_word;
  assign write_batch_limit = write_word;
  assign write_admit = write_word;
  assign write_port_weight = write_word;
  assign write_refresh = write_word;
  assign write_raa = write_word;
  assign write_raa_decrement = write_word;
  assign write_hammer_window = write_word;
  assign write_hammer_limit = write_word;
  assign write_commit = access && write_q && !pslverr;

  // Carry the access phase to the addressed window
  for (genvar w = 0; w < NUM_WINDOWS; w++) begin : g_window_access
    assign csr[w].access = access && selected.window[w];
    assign csr[w].commit = access && selected.window[w] && !pslverr;
    assign csr[w].write = write_q;
    assign csr[w].access_addr = addr_q;
    assign csr[w].wdata = write_word;
    assign csr[w].strobe = strobe_q;
    assign csr[w].written_ones = written_ones;
    assign csr[w].enabled = ctrl_enable;
  end

  // Control, interrupts and policy registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl_enable <= RESET_CTRL_ENABLE;
      ctrl_init_start <= RESET_CTRL_INIT_START;
      ctrl_dram_reset_n <= RESET_CTRL_DRAM_RESET_N;
      int_status <= NUM_INTERRUPTS'(RESET_INT_STATUS);
      int_enable <= NUM_INTERRUPTS'(RESET_INT_ENABLE);
      two_ranks <= RESET_GEOMETRY_TWO_RANKS;
      row_bits <= RESET_GEOMETRY_ROW_BITS;
      auto_precharge <= RESET_SCHED_AUTO_PRECHARGE;
      age_cap <= RESET_SCHED_AGE_CAP;
      wr_high <= RESET_BATCH_WR_HIGH;
      wr_low <= RESET_BATCH_WR_LOW;
      batch_min <= RESET_BATCH_BATCH_MIN;
      rd_batch_max <= RESET_BATCH_LIMIT_RD_MAX;
      wr_batch_max <= RESET_BATCH_LIMIT_WR_MAX;
      batch_cycles_max <= RESET_BATCH_LIMIT_CYCLES_MAX;
      occ_cap <= RESET_ADMIT_OCC_CAP;
      port_weight <= RESET_PORT_WEIGHT;
      refresh_enable <= RESET_REFRESH_ENABLE;
      refresh_same_bank <= RESET_REFRESH_SAME_BANK;
      ref_postpone_max <= RESET_REFRESH_POSTPONE_MAX;
      ref_pullin_max <= RESET_REFRESH_PULLIN_MAX;
      raa_manage <= RESET_RAA_MANAGE;
      raa_block <= RESET_RAA_BLOCK;
      raa_decrement <= RESET_RAA_DECREMENT_VALUE;
      hammer_sub_cycles <= RESET_HAMMER_WINDOW_SUB_CYCLES;
      hammer_limit <= RESET_HAMMER_LIMIT_ACTS;
    end else begin
      if (write_commit && selected.ctrl) begin
        ctrl_enable <= write_ctrl.enable;
        ctrl_init_start <= write_ctrl.init_start;
        ctrl_dram_reset_n <= write_ctrl.dram_reset_n;
      end
      if (write_commit && selected.int_enable) begin
        int_enable <= interrupt_events(write_word);
      end
      if (write_commit && selected.geometry) begin
        two_ranks <= write_geometry.two_ranks;
        row_bits  <= write_geometry.row_bits;
      end
      if (write_commit && selected.sched) begin
        auto_precharge <= write_sched.auto_precharge;
        age_cap <= write_sched.age_cap;
      end
      if (write_commit && selected.batch) begin
        wr_high <= write_batch.wr_high;
        wr_low <= write_batch.wr_low;
        batch_min <= write_batch.batch_min;
      end
      if (write_commit && selected.batch_limit) begin
        rd_batch_max <= write_batch_limit.rd_max;
        wr_batch_max <= write_batch_limit.wr_max;
        batch_cycles_max <= write_batch_limit.cycles_max;
      end
      if (write_commit && selected.admit) begin
        occ_cap <= write_admit.occ_cap;
      end
      if (write_commit && selected.port_weight) begin
        port_weight[0] <= write_port_weight.w0;
        port_weight[1] <= write_port_weight.w1;
        port_weight[2] <= write_port_weight.w2;
        port_weight[3] <= write_port_weight.w3;
      end
      if (write_commit && selected.refresh) begin
        refresh_enable <= write_refresh.enable;
        refresh_same_bank <= write_refresh.same_bank;
        ref_postpone_max <= write_refresh.postpone_max;
        ref_pullin_max <= write_refresh.pullin_max;
      end
      if (write_commit && selected.raa) begin
        raa_manage <= write_raa.manage;
        raa_block  <= write_raa.block;
      end
      if (write_commit && selected.raa_decrement) begin
        raa_decrement <= write_raa_decrement.value;
      end
      if (write_commit && selected.hammer_window) begin
        hammer_sub_cycles <= write_hammer_window.sub_cycles;
      end
      if (write_commit && selected.hammer_limit) begin
        hammer_limit <= write_hammer_limit.acts;
      end

      // Clear on write one, but let a new event win
      begin
        logic [NUM_INTERRUPTS-1:0] clear;
        clear = (write_commit && selected.int_status) ? interrupt_events(written_ones) : '0;
        int_status <= (int_status & ~clear) | int_set;
      end
    end
  end

  // DDR5 timing registers
  assign timing_write = write_commit && selected.timing;

  mdc_regs_timing_file u_timing (
      .clk  (clk),
      .rst_n(rst_n),
      .addr (paddr),
      .hit  (sel_timing),
      .rdata(timing_rdata),
      .write(timing_write),
      .wdata(write_word),
      .tcyc (tcyc)
  );

  // Region and fold registers
  assign map_write = write_commit && selected.map;

  mdc_regs_map_file u_map (
      .clk       (clk),
      .rst_n     (rst_n),
      .addr      (paddr),
      .hit       (sel_map),
      .hit_static(sel_map_static),
      .rdata     (map_rdata),
      .write     (map_write),
      .wdata     (write_word),
      .strobe    (strobe_q),
      .two_ranks (two_ranks),
      .row_bits  (row_bits),
      .map_cfg   (map_cfg),
      .busy      (div_busy),
      .refused   (region_refused)
  );

  // Firewall registers
  assign firewall_write = write_commit && selected.firewall;

  mdc_regs_firewall u_firewall (
      .clk         (clk),
      .rst_n       (rst_n),
      .reset_access(fw_default),
      .addr        (paddr),
      .hit         (sel_firewall),
      .hit_locked  (firewall_locked),
      .rdata       (firewall_rdata),
      .write       (firewall_write),
      .access_addr (addr_q),
      .wdata       (write_word),
      .written_ones(written_ones),
      .shadow      (fw_shadow),
      .commit      (fw_commit),
      .refusal     (fw_refusal),
      .settled     (fw_settled),
      .quiet       (fw_quiet),
      .global_lock (global_lock),
      .irq         (fw_irq)
  );

  // Refuse static writes until every rank has reached self-refresh after a disable
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stopping <= 1'b0;
    end else if (write_commit && selected.ctrl) begin
      stopping <= (stopping || ctrl_enable) && !write_ctrl.enable;
    end else if (stopped) begin
      stopping <= 1'b0;
    end
  end

  // Drive the configuration outputs
  // Register the run bit, because it fans out to every scheduler and limiter
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= ctrl_enable && dfi_init_complete;
    end
  end

  always_comb begin
    sched_cfg.enable = running;
    sched_cfg.two_ranks = two_ranks;
    sched_cfg.auto_precharge = auto_precharge;
    sched_cfg.age_cap = age_cap;
    sched_cfg.wr_high = wr_high;
    sched_cfg.wr_low = wr_low;
    sched_cfg.rd_batch_max = rd_batch_max;
    sched_cfg.wr_batch_max = wr_batch_max;
    sched_cfg.batch_min = batch_min;
    sched_cfg.batch_cycles_max = batch_cycles_max;
    sched_cfg.occ_cap = occ_cap;
    sched_cfg.port_weight = port_weight;
    sched_cfg.refresh_enable = refresh_enable;
    sched_cfg.refresh_same_bank = refresh_same_bank;
    sched_cfg.ref_postpone_max = ref_postpone_max;
    sched_cfg.ref_pullin_max = ref_pullin_max;
    sched_cfg.raa_manage = raa_manage;
    sched_cfg.raa_block = raa_block;
    sched_cfg.raa_decrement = raa_decrement;
    sched_cfg.hammer_sub_cycles = hammer_sub_cycles;
    sched_cfg.hammer_limit = hammer_limit;
  end

  // Drop the DFI controls in the cycle that reset starts
  assign dfi_init_start = ctrl_init_start && rst_n;
  assign dfi_reset_n = ctrl_dram_reset_n && rst_n;
  assign irq = (int_status & int_enable) != '0;
  assign cfg_refused = region_refused;

endmodule
