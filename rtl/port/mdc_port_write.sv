// Port write assembly and response

module mdc_port_write
  import mdc_pkg::*;
#(
    parameter int AXI_ID_W = 8,
    parameter int WR_BURSTS = 8,
    parameter int WBUF_DEPTH = 8,
    localparam int WBUF_IDX_W = $clog2(WBUF_DEPTH),
    localparam int PAGE_OFFSET_W = 12
) (
    input logic clk,
    input logic rst_n,

    // AXI write address
    input logic [AXI_ID_W-1:0] axi_awid,
    input logic [AXI_ADDR_W-1:0] axi_awaddr,
    input logic [7:0] axi_awlen,
    input logic [2:0] axi_awsize,
    input logic [1:0] axi_awburst,
    input logic axi_aw_nonsecure,
    input logic axi_awvalid,
    output logic axi_awready,

    // AXI write data
    input logic [AXI_DATA_W-1:0] axi_wdata,
    input logic [AXI_STRB_W-1:0] axi_wstrb,
    input logic axi_wvalid,
    output logic axi_wready,

    // AXI write response
    output logic [AXI_ID_W-1:0] axi_bid,
    output logic [1:0] axi_bresp,
    output logic axi_bvalid,
    input logic axi_bready,

    // Capacity
    input logic two_ranks,
    input logic [4:0] row_bits,

    // Firewall verdict of the AW accepted in the previous cycle
    input logic fw_refuse,
    output fw_refusal_t refused,

    // Read progress, to keep older reads ahead of a write
    input logic read_accepted,
    input logic read_split_done,

    // Complete lines toward the mapper
    output logic line_valid,
    output logic [LINE_ADDR_W-1:0] line_addr,
    output logic [WBUF_IDX_W-1:0] line_index,
    input logic line_accept,
    output logic [WBUF_DEPTH-1:0] line_full,

    // Lines leaving at admission
    input logic [NUM_SUBCH-1:0] free_valid,
    input logic [NUM_SUBCH-1:0][WBUF_IDX_W-1:0] free_index,
    input logic [NUM_SUBCH-1:0][WBUF_IDX_W-1:0] read_index,
    output logic [NUM_SUBCH-1:0][LINE_W-1:0] read_data,
    output logic [NUM_SUBCH-1:0][LINE_MASK_W-1:0] read_mask,

    output logic busy
);

  localparam int BURST_IDX_W = $clog2(WR_BURSTS);
  localparam int BURST_COUNT_W = BURST_IDX_W + 1;
  localparam int PENDING_W = 4;
  localparam int STEP_W = LINE_OFFSET_W + 1;
  localparam int LANE_W = $clog2(AXI_STRB_W);
  localparam int PAGE_LINE_W = PAGE_OFFSET_W - LINE_OFFSET_W;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] resp;
  } aw_entry_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic nonsecure;
  } aw_request_t;

  typedef struct packed {
    logic [WBUF_IDX_W-1:0]  index;
    logic [BURST_IDX_W-1:0] burst;
    logic [LINE_ADDR_W-1:0] addr;
  } map_entry_t;

  // Burst ring, in AW order
  aw_entry_t burst_q[WR_BURSTS];
  logic [WR_BURSTS-1:0] w_done_q;
  logic [WR_BURSTS-1:0][PENDING_W-1:0] reads_pending_q;
  logic [BURST_IDX_W-1:0] alloc_ptr_q;
  logic [BURST_IDX_W-1:0] w_ptr_q;
  logic [BURST_IDX_W-1:0] b_ptr_q;
  logic [BURST_COUNT_W-1:0] burst_count_q;
  logic [BURST_COUNT_W-1:0] w_count_q;
  logic [PENDING_W-1:0] reads_unsplit_q;

  // Beat position in the burst being written
  logic started_q;
  logic [PAGE_OFFSET_W-1:0] beat_offset_q;
  logic [7:0] beat_count_q;
  logic line_open_q;
  logic [WBUF_IDX_W-1:0] line_index_q;

  // Write staging lines
  logic [WBUF_DEPTH-1:0] wbuf_valid_q;
  logic [WBUF_DEPTH-1:0][BURST_IDX_W-1:0] wbuf_burst_q;
  logic [LINE_W-1:0] wbuf_data_q[WBUF_DEPTH];
  logic [LINE_MASK_W-1:0] wbuf_mask_q[WBUF_DEPTH];

  aw_entry_t incoming;
  logic [1:0] decode_resp;
  logic incoming_refused;
  logic [1:0] incoming_resp;
  logic aw_fire;
  logic aw_pending_q;
  logic [BURST_IDX_W-1:0] aw_index_q;
  aw_request_t aw_q;
  logic [PENDING_W-1:0] reads_before;

  // The ID of a burst is read at the B pointer, not here.
  /* verilator lint_off UNUSEDSIGNAL */
  aw_entry_t current;
  /* verilator lint_on UNUSEDSIGNAL */
  aw_entry_t current_kept;
  aw_entry_t current_next;
  logic [BURST_IDX_W-1:0] w_ptr_next;
  logic w_active;
  logic current_error;
  logic [PAGE_OFFSET_W-1:0] beat_offset;
  logic [STEP_W-1:0] step;
  logic [PAGE_OFFSET_W-1:0] aligned_offset;
  logic [PAGE_OFFSET_W-1:0] next_offset;
  logic beat_last;
  logic line_end;
  logic [LANE_W:0] lane_high;
  logic [AXI_STRB_W-1:0] beat_lanes;
  logic [LINE_MASK_W-1:0] line_lanes;
  logic have_free;
  logic [WBUF_IDX_W-1:0] free_slot;
  logic [WBUF_IDX_W-1:0] fill_index;
  logic w_fire;
  logic fill;

  map_entry_t map_push;
  map_entry_t map_head;
  logic map_empty;
  logic map_full;
  logic [PAGE_LINE_W-1:0] unused_last_line;

  logic head_held;
  logic b_owed;
  logic b_load;

  // Accept AW and decode it in the next cycle
  // The decode is too slow behind the AW input delay, so a burst enters the ring, and its W beats
  // are taken, from the cycle after AW.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_pending_q <= 1'b0;
      aw_index_q   <= '0;
    end else begin
      aw_pending_q <= aw_fire;
      if (aw_fire) begin
        aw_index_q <= alloc_ptr_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_fire) begin
      aw_q <= '{
          id: axi_awid,
          addr: axi_awaddr,
          len: axi_awlen,
          size: axi_awsize,
          burst: axi_awburst,
          nonsecure: axi_aw_nonsecure
      };
    end
  end

  mdc_port_decode u_decode (
      .addr(aw_q.addr),
      .len(aw_q.len),
      .size(aw_q.size),
      .burst(aw_q.burst),
      .two_ranks(two_ranks),
      .row_bits(row_bits),
      .resp(decode_resp),
      .last_line(unused_last_line)
  );

  // Answer DECERR for a refusal unless the burst is illegal
  assign incoming_refused = fw_refuse && (decode_resp != RESP_SLVERR);
  assign incoming_resp = incoming_refused ? RESP_DECERR : decode_resp;

  assign refused = '{
          valid: aw_pending_q && incoming_refused,
          write: 1'b1,
          nonsecure: aw_q.nonsecure,
          id: 8'(aw_q.id),
          addr: aw_q.addr
      };

  assign incoming = '{
          id: aw_q.id,
          addr: aw_q.addr,
          len: aw_q.len,
          size: aw_q.size,
          resp: incoming_resp
      };
  assign axi_awready = rst_n && (burst_count_q != BURST_COUNT_W'(WR_BURSTS));
  assign aw_fire = axi_awvalid && axi_awready;

  // Count reads accepted before each AW
  // A read split in this cycle was accepted earlier unless none were waiting.
  assign reads_before = reads_unsplit_q - PENDING_W'(read_split_done && (reads_unsplit_q != '0));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_unsplit_q <= '0;
    end else begin
      reads_unsplit_q <= reads_unsplit_q + PENDING_W'(read_accepted) - PENDING_W'(read_split_done);
    end
  end

  // Keep the burst under W in a register
  // Both the burst at the W pointer and the one after it are ready before the W handshake, which
  // then only picks between them. A burst decoded in this cycle is taken from the decode.
  assign w_ptr_next = w_ptr_q + 1'b1;
  assign current_kept = (aw_pending_q && aw_index_q == w_ptr_q) ? incoming : burst_q[w_ptr_q];
  assign current_next = (aw_pending_q && aw_index_q == w_ptr_next) ? incoming : burst_q[w_ptr_next];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      current <= '0;
    end else begin
      current <= (w_fire && beat_last) ? current_next : current_kept;
    end
  end

  // Locate the current beat
  assign w_active = (w_count_q != '0);
  assign current_error = (current.resp != RESP_OKAY);
  assign beat_offset = started_q ? beat_offset_q : current.addr[PAGE_OFFSET_W-1:0];
  assign step = STEP_W'(1) << current.size;
  assign aligned_offset = beat_offset & ~PAGE_OFFSET_W'(step - 1'b1);
  assign next_offset = aligned_offset + PAGE_OFFSET_W'(step);
  assign beat_last = (beat_count_q == current.len);
  assign line_end = beat_last ||
      (next_offset[PAGE_OFFSET_W-1:LINE_OFFSET_W] != beat_offset[PAGE_OFFSET_W-1:LINE_OFFSET_W]);

  // Keep only the lanes of the beat
  assign lane_high = (LANE_W + 1)'(aligned_offset[LANE_W-1:0]) + (LANE_W + 1)'(step);
  always_comb begin
    for (int lane = 0; lane < AXI_STRB_W; lane++) begin
      beat_lanes[lane] = axi_wstrb[lane] && ((LANE_W + 1)'(lane) >= {1'b0, beat_offset[LANE_W-1:0]}) &&
          ((LANE_W + 1)'(lane) < lane_high);
    end
  end
  assign line_lanes = beat_offset[LANE_W] ? {beat_lanes, AXI_STRB_W'(0)} : {AXI_STRB_W'(0), beat_lanes};

  // Find a free staging line
  always_comb begin
    have_free = 1'b0;
    free_slot = '0;
    for (int index = WBUF_DEPTH - 1; index >= 0; index--) begin
      if (!wbuf_valid_q[index]) begin
        have_free = 1'b1;
        free_slot = WBUF_IDX_W'(index);
      end
    end
  end

  // Accept W beats of accepted bursts
  assign axi_wready = rst_n && w_active && (current_error || line_open_q || have_free);
  assign w_fire = axi_wvalid && axi_wready;
  assign fill = w_fire && !current_error;
  assign fill_index = line_open_q ? line_index_q : free_slot;

  // Advance through the burst ring
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_ptr_q <= '0;
      w_ptr_q <= '0;
      b_ptr_q <= '0;
      burst_count_q <= '0;
      w_count_q <= '0;
      w_done_q <= '0;
      reads_pending_q <= '0;
      for (int index = 0; index < WR_BURSTS; index++) begin
        burst_q[index] <= '0;
      end
    end else begin
      for (int index = 0; index < WR_BURSTS; index++) begin
        if (read_split_done && reads_pending_q[index] != '0) begin
          reads_pending_q[index] <= reads_pending_q[index] - 1'b1;
        end
      end
      if (aw_pending_q) begin
        burst_q[aw_index_q] <= incoming;
      end
      if (aw_fire) begin
        w_done_q[alloc_ptr_q] <= 1'b0;
        reads_pending_q[alloc_ptr_q] <= reads_before;
        alloc_ptr_q <= alloc_ptr_q + 1'b1;
      end
      if (w_fire && beat_last) begin
        w_done_q[w_ptr_q] <= 1'b1;
        w_ptr_q <= w_ptr_q + 1'b1;
      end
      if (b_load) begin
        b_ptr_q <= b_ptr_q + 1'b1;
      end
      burst_count_q <= burst_count_q + BURST_COUNT_W'(aw_fire) - BURST_COUNT_W'(b_load);
      w_count_q <= w_count_q + BURST_COUNT_W'(aw_pending_q) - BURST_COUNT_W'(w_fire && beat_last);
    end
  end

  // Step the beat position
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started_q <= 1'b0;
      beat_offset_q <= '0;
      beat_count_q <= '0;
      line_open_q <= 1'b0;
      line_index_q <= '0;
    end else if (w_fire) begin
      started_q <= !beat_last;
      beat_offset_q <= next_offset;
      beat_count_q <= beat_last ? 8'd0 : beat_count_q + 1'b1;
      if (fill) begin
        line_open_q  <= !line_end;
        line_index_q <= fill_index;
      end
    end
  end

  // Track staging line ownership
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wbuf_valid_q <= '0;
      wbuf_burst_q <= '0;
    end else begin
      for (int subch = 0; subch < NUM_SUBCH; subch++) begin
        if (free_valid[subch]) begin
          wbuf_valid_q[free_index[subch]] <= 1'b0;
        end
      end
      if (fill && !line_open_q) begin
        wbuf_valid_q[free_slot] <= 1'b1;
        wbuf_burst_q[free_slot] <= w_ptr_q;
      end
    end
  end

  // Merge the beat into its line
  // Bytes that no strobe covers are cleared when the line opens, so they never carry unknown data.
  always_ff @(posedge clk) begin
    if (fill) begin
      for (int byte_index = 0; byte_index < LINE_BYTES; byte_index++) begin
        if (line_lanes[byte_index]) begin
          wbuf_data_q[fill_index][byte_index*8+:8] <= axi_wdata[(byte_index%AXI_STRB_W)*8+:8];
        end else if (!line_open_q) begin
          wbuf_data_q[fill_index][byte_index*8+:8] <= 8'h00;
        end
      end
      wbuf_mask_q[fill_index] <= line_lanes | (line_open_q ? wbuf_mask_q[fill_index] : '0);
    end
  end

  always_comb begin
    for (int index = 0; index < WBUF_DEPTH; index++) begin
      line_full[index] = &wbuf_mask_q[index];
    end
  end

  // Queue complete lines for mapping
  assign map_push = '{
          index: fill_index,
          burst: w_ptr_q,
          addr: {
            current.addr[AXI_ADDR_W-1:PAGE_OFFSET_W], beat_offset[PAGE_OFFSET_W-1:LINE_OFFSET_W]
          }
      };

  mdc_port_fifo #(
      .WIDTH($bits(map_entry_t)),
      .DEPTH(WBUF_DEPTH)
  ) u_map_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push(fill && line_end),
      .push_data(map_push),
      .pop(line_valid && line_accept),
      .pop_data(map_head),
      .empty(map_empty),
      .full(map_full)
  );

  assign line_valid = !map_empty && (reads_pending_q[map_head.burst] == '0);
  assign line_addr  = map_head.addr;
  assign line_index = map_head.index;

  // Read out lines at admission
  always_comb begin
    for (int subch = 0; subch < NUM_SUBCH; subch++) begin
      read_data[subch] = wbuf_data_q[read_index[subch]];
      read_mask[subch] = wbuf_mask_q[read_index[subch]];
    end
  end

  // Answer B once every line of the oldest burst is admitted
  always_comb begin
    head_held = 1'b0;
    for (int index = 0; index < WBUF_DEPTH; index++) begin
      if (wbuf_valid_q[index] && wbuf_burst_q[index] == b_ptr_q) begin
        head_held = 1'b1;
      end
    end
  end
  assign b_owed = (burst_count_q != '0) && w_done_q[b_ptr_q] && !head_held;
  assign b_load = b_owed && (!axi_bvalid || axi_bready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      axi_bvalid <= 1'b0;
      axi_bid <= '0;
      axi_bresp <= RESP_OKAY;
    end else if (b_load) begin
      axi_bvalid <= 1'b1;
      axi_bid <= burst_q[b_ptr_q].id;
      axi_bresp <= burst_q[b_ptr_q].resp;
    end else if (axi_bready) begin
      axi_bvalid <= 1'b0;
    end
  end

  assign busy = (burst_count_q != '0) || axi_bvalid;

endmodule
