// Firewall registers

module mdc_regs_firewall
  import mdc_pkg::*;
  import mdc_reg_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [NUM_PORTS-1:0][FW_ACCESS_W-1:0] reset_access,

    // Setup phase
    input logic [15:0] addr,
    output logic hit,
    output logic hit_locked,
    output logic [31:0] rdata,

    // Accepted write in the access phase
    input logic write,
    input logic [15:0] access_addr,
    input logic [31:0] wdata,
    input logic [31:0] written_ones,

    // Ports
    output fw_port_cfg_t [NUM_PORTS-1:0] shadow,
    output logic commit,
    input fw_refusal_t [NUM_PORTS-1:0][1:0] refusal,
    input logic [NUM_PORTS-1:0] settled,
    input logic [NUM_PORTS-1:0] quiet,

    output logic global_lock,
    output logic irq
);

  localparam int NUM_WINDOWS = NUM_PORTS * FW_WINDOWS;
  localparam int WINDOW_IDX_W = $clog2(NUM_WINDOWS);
  localparam int WINDOW_SEL_W = $clog2(FW_WINDOWS);
  localparam int COUNT_W = 16;
  localparam int EVENTS = 2 * NUM_PORTS;

  // Word positions inside the port and window series
  localparam int SERIES_SHIFT = 4;
  localparam logic [1:0] WORD_DEFAULT = 2'd0;
  localparam logic [1:0] WORD_REFUSED = 2'd1;
  localparam logic [1:0] WORD_BASE = 2'd0;
  localparam logic [1:0] WORD_LIMIT = 2'd1;
  localparam logic [1:0] WORD_CFG = 2'd2;
  localparam int PORT_SERIES_W = 6;
  localparam int WINDOW_SERIES_W = 9;

  typedef struct packed {
    logic global_reg;
    logic [NUM_PORTS-1:0] port_reg;
    logic window_reg;
    logic [1:0] word;
    logic [PORT_W-1:0] port;
    logic [WINDOW_IDX_W-1:0] window;
  } decode_t;

  logic global_lock_q;
  logic [NUM_WINDOWS-1:0] window_lock_q;
  logic commit_q;
  logic int_status_q;
  logic int_enable_q;
  fw_refusal_t record_q;
  logic [PORT_W-1:0] record_port_q;
  logic record_overflow_q;
  logic [NUM_PORTS-1:0][COUNT_W-1:0] count_q;

  decode_t setup;
  // Writes use only the series and word fields, and reserved bits of each layout are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  decode_t written;
  logic [PORT_W-1:0] written_port;
  logic [WINDOW_SEL_W-1:0] written_window;
  logic aligned;

  fw_ctrl_layout_t ctrl_ones;
  fw_lock_layout_t lock_ones;
  fw_int_status_layout_t int_status_ones;
  fw_int_enable_layout_t int_enable_word;
  fw_clear_layout_t clear_ones;
  fwport_default_layout_t default_word;
  window_base_layout_t base_word;
  window_limit_layout_t limit_word;
  window_cfg_layout_t cfg_word;
  /* verilator lint_on UNUSEDSIGNAL */

  fw_refusal_t [NUM_PORTS-1:0][1:0] refusal_q;
  logic [EVENTS-1:0] event_valid;
  fw_refusal_t [EVENTS-1:0] event_refusal;
  logic clear_record;
  logic clear_counts;
  logic first_found;
  logic [$clog2(EVENTS)-1:0] first_index;
  logic [$clog2(EVENTS+1)-1:0] event_count;

  // Split an address into its series and word
  function automatic decode_t decode(input logic [15:0] address);
    decode = '0;
    decode.word = address[3:2];
    decode.port = address[SERIES_SHIFT+:PORT_W];
    decode.window = address[SERIES_SHIFT+:WINDOW_IDX_W];
    decode.global_reg = address[15:6] == ADDR_FW_CTRL[15:6] && address[5:2] <= 4'd8;
    if ((address >> PORT_SERIES_W) == (ADDR_FWPORT0_DEFAULT >> PORT_SERIES_W)) begin
      decode.port_reg[address[SERIES_SHIFT+:PORT_W]] = 1'b1;
    end
    decode.window_reg = (address >> WINDOW_SERIES_W) == (ADDR_WINDOW0_BASE >> WINDOW_SERIES_W);
  endfunction

  // Decode the setup phase
  assign setup = decode(addr);
  assign aligned = addr[1:0] == 2'b00;
  assign hit = aligned && (setup.global_reg ||
      (setup.port_reg != '0 && (setup.word == WORD_DEFAULT || setup.word == WORD_REFUSED)) ||
      (setup.window_reg && setup.word != 2'd3));
  assign hit_locked = (global_lock_q && (setup.window_reg ||
      (setup.port_reg != '0 && setup.word == WORD_DEFAULT))) ||
      (setup.window_reg && window_lock_q[setup.window]);

  // Assemble the addressed word
  always_comb begin
    fw_ctrl_layout_t ctrl_read;
    fw_lock_layout_t lock_read;
    fw_status_layout_t status_read;
    fw_int_status_layout_t int_status_read;
    fw_int_enable_layout_t int_enable_read;
    fw_record_layout_t record_read;
    fw_record_addr_lo_layout_t addr_lo_read;
    fw_record_addr_hi_layout_t addr_hi_read;
    fwport_default_layout_t default_read;
    fwport_refused_layout_t refused_read;
    window_base_layout_t base_read;
    window_limit_layout_t limit_read;
    window_cfg_layout_t cfg_read;
    fw_window_t window;
    logic [FW_ACCESS_W-1:0] access;

    ctrl_read = '0;
    ctrl_read.lock = global_lock_q;
    lock_read.windows = window_lock_q;
    status_read = '0;
    // A port copies the commit at the end of this cycle, so every burst it holds is older.
    status_read.settled = commit_q ? quiet : settled;
    int_status_read = '0;
    int_status_read.refused = int_status_q;
    int_enable_read = '0;
    int_enable_read.refused = int_enable_q;
    record_read = '0;
    record_read.valid = record_q.valid;
    record_read.overflow = record_overflow_q;
    record_read.write = record_q.write;
    record_read.nonsecure = record_q.nonsecure;
    record_read.port = record_port_q;
    record_read.id = record_q.id;
    addr_lo_read.addr = record_q.addr[31:0];
    addr_hi_read = '0;
    addr_hi_read.addr = record_q.addr[AXI_ADDR_W-1:32];

    access = shadow[setup.port].default_access;
    default_read = '0;
    default_read.s_rd = access[FW_SECURE_READ];
    default_read.s_wr = access[FW_SECURE_WRITE];
    default_read.ns_rd = access[FW_NONSECURE_READ];
    default_read.ns_wr = access[FW_NONSECURE_WRITE];
    refused_read = '0;
    refused_read.count = count_q[setup.port];

    window = shadow[setup.window[WINDOW_IDX_W-1:WINDOW_SEL_W]].window[setup.window[WINDOW_SEL_W-1:0]];
    base_read = '0;
    base_read.page = window.base;
    limit_read = '0;
    limit_read.page = window.limit;
    cfg_read = '0;
    cfg_read.enable = window.enable;
    cfg_read.s_rd = window.access[FW_SECURE_READ];
    cfg_read.s_wr = window.access[FW_SECURE_WRITE];
    cfg_read.ns_rd = window.access[FW_NONSECURE_READ];
    cfg_read.ns_wr = window.access[FW_NONSECURE_WRITE];

    rdata = '0;
    case (addr)
      ADDR_FW_CTRL: rdata = ctrl_read;
      ADDR_FW_LOCK: rdata = lock_read;
      ADDR_FW_STATUS: rdata = status_read;
      ADDR_FW_INT_STATUS: rdata = int_status_read;
      ADDR_FW_INT_ENABLE: rdata = int_enable_read;
      ADDR_FW_RECORD: rdata = record_read;
      ADDR_FW_RECORD_ADDR_LO: rdata = addr_lo_read;
      ADDR_FW_RECORD_ADDR_HI: rdata = addr_hi_read;
      default: begin
        if (setup.port_reg != '0 && setup.word == WORD_DEFAULT) rdata = default_read;
        if (setup.port_reg != '0 && setup.word == WORD_REFUSED) rdata = refused_read;
        if (setup.window_reg && setup.word == WORD_BASE) rdata = base_read;
        if (setup.window_reg && setup.word == WORD_LIMIT) rdata = limit_read;
        if (setup.window_reg && setup.word == WORD_CFG) rdata = cfg_read;
      end
    endcase
  end

  // See the written word through each layout
  assign written = decode(access_addr);
  assign written_port = written.window[WINDOW_IDX_W-1:WINDOW_SEL_W];
  assign written_window = written.window[WINDOW_SEL_W-1:0];
  assign ctrl_ones = written_ones;
  assign lock_ones = written_ones;
  assign int_status_ones = written_ones;
  assign int_enable_word = wdata;
  assign clear_ones = written_ones;
  assign default_word = wdata;
  assign base_word = wdata;
  assign limit_word = wdata;
  assign cfg_word = wdata;

  // Write the shadows
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        shadow[port].window <= '0;
        shadow[port].default_access <= reset_access[port];
      end
    end else if (write) begin
      if (written.port_reg != '0 && written.word == WORD_DEFAULT) begin
        shadow[written.port].default_access <= {
          default_word.ns_wr, default_word.ns_rd, default_word.s_wr, default_word.s_rd
        };
      end
      if (written.window_reg && written.word == WORD_BASE) begin
        shadow[written_port].window[written_window].base <= base_word.page;
      end
      if (written.window_reg && written.word == WORD_LIMIT) begin
        shadow[written_port].window[written_window].limit <= limit_word.page;
      end
      if (written.window_reg && written.word == WORD_CFG) begin
        shadow[written_port].window[written_window].enable <= cfg_word.enable;
        shadow[written_port].window[written_window].access <= {
          cfg_word.ns_wr, cfg_word.ns_rd, cfg_word.s_wr, cfg_word.s_rd
        };
      end
    end
  end

  // Commit, locks and interrupt enable
  // The commit leaves here registered, because it fans out to the active copy in every port.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_q <= 1'b0;
      global_lock_q <= 1'b0;
      window_lock_q <= '0;
      int_enable_q <= 1'b0;
    end else begin
      commit_q <= write && access_addr == ADDR_FW_CTRL && ctrl_ones.commit;
      if (write && access_addr == ADDR_FW_CTRL && ctrl_ones.lock) begin
        global_lock_q <= 1'b1;
      end
      if (write && access_addr == ADDR_FW_LOCK) begin
        window_lock_q <= window_lock_q | lock_ones.windows;
      end
      if (write && access_addr == ADDR_FW_INT_ENABLE) begin
        int_enable_q <= int_enable_word.refused;
      end
    end
  end

  // Register the refusals where they arrive
  // They come from flops in the four ports, and the count and record logic behind them would not
  // fit the cycle together with the wires from the farthest port.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refusal_q <= '0;
    end else begin
      refusal_q <= refusal;
    end
  end

  // Gather the refusals of every port, reads first
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      event_refusal[2*port] = refusal_q[port][0];
      event_refusal[2*port+1] = refusal_q[port][1];
      event_valid[2*port] = refusal_q[port][0].valid;
      event_valid[2*port+1] = refusal_q[port][1].valid;
    end
  end

  always_comb begin
    first_found = 1'b0;
    first_index = '0;
    event_count = '0;
    for (int index = EVENTS - 1; index >= 0; index--) begin
      if (event_valid[index]) begin
        first_found = 1'b1;
        first_index = $clog2(EVENTS)'(index);
      end
    end
    for (int index = 0; index < EVENTS; index++) begin
      event_count = event_count + $clog2(EVENTS + 1)'(event_valid[index]);
    end
  end

  assign clear_record = write && access_addr == ADDR_FW_CLEAR && clear_ones.record;
  assign clear_counts = write && access_addr == ADDR_FW_CLEAR && clear_ones.counts;

  // Keep the first refusal since the last clear
  // A refusal in the cycle of the clear is applied after it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_q <= '0;
      record_port_q <= '0;
      record_overflow_q <= 1'b0;
    end else begin
      if (first_found && (clear_record || !record_q.valid)) begin
        record_q <= event_refusal[first_index];
        record_port_q <= first_index[$clog2(EVENTS)-1:1];
        record_overflow_q <= event_count > 1;
      end else if (clear_record) begin
        record_q.valid <= 1'b0;
        record_overflow_q <= 1'b0;
      end else if (first_found) begin
        record_overflow_q <= 1'b1;
      end
    end
  end

  // Count refusals per port, stopping at the top
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        logic [COUNT_W:0] sum;
        sum = (clear_counts ? (COUNT_W + 1)'(0) : {1'b0, count_q[port]}) +
            (COUNT_W + 1)'(refusal_q[port][0].valid) + (COUNT_W + 1)'(refusal_q[port][1].valid);
        count_q[port] <= sum[COUNT_W] ? '1 : sum[COUNT_W-1:0];
      end
    end
  end

  // Raise the secure interrupt, letting a new refusal win over a clear
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      int_status_q <= 1'b0;
    end else begin
      int_status_q <= (int_status_q && !(write && access_addr == ADDR_FW_INT_STATUS &&
          int_status_ones.refused)) || first_found;
    end
  end

  assign commit = commit_q;
  assign global_lock = global_lock_q;
  assign irq = int_status_q && int_enable_q;

endmodule
