// Performance counters

module mdc_perf
  import mdc_pkg::*;
  import mdc_reg_pkg::*;
(
    input logic clk,
    input logic rst_n,
    mdc_csr_if.unit csr,

    // Sub-channel events
    input subch_events_t [NUM_SUBCH-1:0] subch_events,

    // Port events
    input logic [NUM_PORTS-1:0][NUM_SUBCH-1:0] read_lines,
    input logic [NUM_PORTS-1:0][NUM_SUBCH-1:0] write_lines,
    input logic [NUM_PORTS-1:0] ar_fire,
    input logic [NUM_PORTS-1:0] r_fire,
    input logic [NUM_PORTS-1:0] r_last
);

  localparam int SUBCH_COUNTERS = 16;
  localparam int PORT_COUNTERS = 3;
  localparam int OUTSTANDING_W = 7;
  localparam int LINES_W = 2;
  localparam logic [15:0] SUBCH_BASE = ADDR_SUBCH0_RD_LO;
  localparam logic [15:0] PORT_BASE = ADDR_PORT0_RD_LINES_LO;
  localparam int SUBCH_STRIDE_SHIFT = 7;
  localparam int PORT_SPAN_SHIFT = 7;
  localparam int PORT_STRIDE_SHIFT = 5;
  localparam logic [2:0] LAT_MAX_SLOT = 3'd6;
  localparam int COUNT_LOW_W = $bits(cycles_lo_layout_t);

  logic freeze_q;
  logic count;
  logic clear;
  logic snapshot;
  // Only the control bits of a written word are used.
  /* verilator lint_off UNUSEDSIGNAL */
  perf_ctrl_layout_t ctrl_word;
  perf_ctrl_layout_t ctrl_ones;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [PERF_W-1:0] cycles_snap;
  logic [NUM_SUBCH-1:0][SUBCH_COUNTERS-1:0][PERF_W-1:0] subch_snap;
  logic [NUM_PORTS-1:0][PORT_COUNTERS-1:0][PERF_W-1:0] port_snap;
  logic [NUM_PORTS-1:0][PERF_LAT_W-1:0] max_snap;
  logic [NUM_PORTS-1:0][OUTSTANDING_W-1:0] latency_inc;

  logic in_subch;
  logic in_port;
  logic [PERF_W-1:0] selected;
  logic aligned;
  logic [15:0] subch_offset;
  logic [PORT_STRIDE_SHIFT-3:0] port_slot;

  assign count = !freeze_q;

  // Apply control writes
  assign ctrl_word = csr.wdata;
  assign ctrl_ones = csr.written_ones;
  assign clear = csr.commit && csr.write && csr.access_addr == ADDR_PERF_CTRL && ctrl_ones.clear;
  assign snapshot = csr.commit && csr.write && csr.access_addr == ADDR_PERF_CTRL
      && ctrl_ones.snapshot;
  assign csr.refuse = 1'b0;
  assign csr.hit_static = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      freeze_q <= RESET_PERF_CTRL_FREEZE;
    end else if (csr.commit && csr.write && csr.access_addr == ADDR_PERF_CTRL) begin
      freeze_q <= ctrl_word.freeze;
    end
  end

  // Cycles
  mdc_perf_counter u_cycles (
      .clk     (clk),
      .rst_n   (rst_n),
      .count   (count),
      .inc     (1'b1),
      .clear   (clear),
      .snapshot(snapshot),
      .snap    (cycles_snap)
  );

  // Sub-channel counters in register order
  for (genvar s = 0; s < NUM_SUBCH; s++) begin : g_subch
    subch_events_t events;
    logic [SUBCH_COUNTERS-1:0][2:0] inc;

    assign events  = subch_events[s];
    assign inc[0]  = 3'(events.rd);
    assign inc[1]  = 3'(events.wr);
    assign inc[2]  = 3'(events.act);
    assign inc[3]  = 3'(events.pre);
    assign inc[4]  = 3'(events.row_hit);
    assign inc[5]  = 3'(events.row_miss);
    assign inc[6]  = 3'(events.turn);
    assign inc[7]  = 3'(events.refab);
    assign inc[8]  = 3'(events.refsb);
    assign inc[9]  = 3'(events.rfm);
    assign inc[10] = 3'(events.limit);
    assign inc[11] = 3'(events.replay);
    assign inc[12] = events.data_phases;
    assign inc[13] = 3'(events.pd_ranks);
    assign inc[14] = 3'(events.sr_ranks);
    assign inc[15] = 3'(events.mrw);

    for (genvar k = 0; k < SUBCH_COUNTERS; k++) begin : g_counter
      mdc_perf_counter #(
          .INC_W(3)
      ) u_counter (
          .clk     (clk),
          .rst_n   (rst_n),
          .count   (count),
          .inc     (inc[k]),
          .clear   (clear),
          .snapshot(snapshot),
          .snap    (subch_snap[s][k])
      );
    end
  end

  // Port counters: lines read, lines written, latency sum
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    logic [LINES_W-1:0] read_count;
    logic [LINES_W-1:0] write_count;

    assign read_count  = LINES_W'($countones(read_lines[p]));
    assign write_count = LINES_W'($countones(write_lines[p]));

    mdc_perf_counter #(
        .INC_W(LINES_W)
    ) u_read (
        .clk     (clk),
        .rst_n   (rst_n),
        .count   (count),
        .inc     (read_count),
        .clear   (clear),
        .snapshot(snapshot),
        .snap    (port_snap[p][0])
    );

    mdc_perf_counter #(
        .INC_W(LINES_W)
    ) u_write (
        .clk     (clk),
        .rst_n   (rst_n),
        .count   (count),
        .inc     (write_count),
        .clear   (clear),
        .snapshot(snapshot),
        .snap    (port_snap[p][1])
    );

    mdc_perf_latency #(
        .OUTSTANDING_W(OUTSTANDING_W)
    ) u_latency (
        .clk     (clk),
        .rst_n   (rst_n),
        .ar_fire (ar_fire[p]),
        .r_fire  (r_fire[p]),
        .r_last  (r_last[p]),
        .count   (count),
        .clear   (clear),
        .snapshot(snapshot),
        .sum_inc (latency_inc[p]),
        .max_snap(max_snap[p])
    );

    mdc_perf_counter #(
        .INC_W(OUTSTANDING_W)
    ) u_sum (
        .clk     (clk),
        .rst_n   (rst_n),
        .count   (count),
        .inc     (latency_inc[p]),
        .clear   (clear),
        .snapshot(snapshot),
        .snap    (port_snap[p][2])
    );
  end

  // Decode the setup-phase address and return the snapshot word
  assign aligned = csr.addr[1:0] == '0;
  assign subch_offset = csr.addr - SUBCH_BASE;
  assign in_subch = aligned && csr.addr >= SUBCH_BASE && csr.addr < PORT_BASE;
  assign in_port = aligned && (csr.addr >> PORT_SPAN_SHIFT) == (PORT_BASE >> PORT_SPAN_SHIFT);
  assign port_slot = csr.addr[PORT_STRIDE_SHIFT-1:2];

  always_comb begin
    selected = cycles_snap;
    if (in_subch) begin
      selected = subch_snap[subch_offset[SUBCH_STRIDE_SHIFT]][subch_offset[SUBCH_STRIDE_SHIFT-1:3]];
    end else if (in_port) begin
      unique case (port_slot[2:1])
        2'd0: selected = port_snap[csr.addr[PORT_SPAN_SHIFT-1:PORT_STRIDE_SHIFT]][0];
        2'd1: selected = port_snap[csr.addr[PORT_SPAN_SHIFT-1:PORT_STRIDE_SHIFT]][1];
        default: selected = port_snap[csr.addr[PORT_SPAN_SHIFT-1:PORT_STRIDE_SHIFT]][2];
      endcase
    end
  end

  always_comb begin
    perf_ctrl_layout_t ctrl_read;
    cycles_lo_layout_t low_read;
    cycles_hi_layout_t high_read;
    port_lat_max_layout_t max_read;

    ctrl_read = '0;
    ctrl_read.freeze = freeze_q;
    low_read.count = selected[COUNT_LOW_W-1:0];
    high_read = '0;
    high_read.count = selected[PERF_W-1:COUNT_LOW_W];
    max_read = '0;
    max_read.count = max_snap[csr.addr[PORT_SPAN_SHIFT-1:PORT_STRIDE_SHIFT]];

    csr.hit = 1'b0;
    csr.rdata = '0;
    if (csr.addr == ADDR_PERF_CTRL) begin
      csr.hit   = 1'b1;
      csr.rdata = ctrl_read;
    end else if (csr.addr == ADDR_CYCLES_LO || csr.addr == ADDR_CYCLES_HI || in_subch
                 || (in_port && port_slot < LAT_MAX_SLOT)) begin
      csr.hit   = 1'b1;
      csr.rdata = csr.addr[2] ? high_read : low_read;
    end else if (in_port && port_slot == LAT_MAX_SLOT) begin
      csr.hit   = 1'b1;
      csr.rdata = max_read;
    end
  end

endmodule
