// Port read reorder buffer and R channel

module mdc_port_rob
  import mdc_pkg::*;
#(
    parameter int AXI_ID_W   = 8,
    parameter int PORT_INDEX = 0,
    parameter int RD_BURSTS  = 32
) (
    input logic clk,
    input logic rst_n,

    // Slot allocation at the mapper output
    input logic alloc_valid,
    input logic [SUBCH_SEL_W-1:0] alloc_bank,
    input logic alloc_last,
    output logic [ROB_IDX_W-1:0] alloc_slot,
    output logic [NUM_SUBCH-1:0] bank_room,

    // Bursts from the splitter, in AR order
    input logic burst_push,
    input logic [AXI_ID_W-1:0] burst_id,
    input logic [LINE_OFFSET_W-1:0] burst_offset,
    input logic [2:0] burst_size,
    input logic [7:0] burst_len,
    input logic [1:0] burst_resp,
    output logic burst_room,

    // Decoded lines from the sub-channels
    input logic [NUM_SUBCH-1:0] rdret_valid,
    input logic [NUM_SUBCH-1:0][PORT_W-1:0] rdret_port,
    input logic [NUM_SUBCH-1:0][ROB_IDX_W-1:0] rdret_slot,
    input logic [NUM_SUBCH-1:0][LINE_W-1:0] rdret_data,
    input logic [NUM_SUBCH-1:0] rdret_error,

    // AXI read data
    output logic [AXI_ID_W-1:0] axi_rid,
    output logic [AXI_DATA_W-1:0] axi_rdata,
    output logic [1:0] axi_rresp,
    output logic axi_rlast,
    output logic axi_rvalid,
    input logic axi_rready,

    output logic busy
);

  localparam int ORDER_DEPTH = NUM_SUBCH * ROB_DEPTH;
  localparam int ORDER_COUNT_W = $clog2(ORDER_DEPTH) + 1;
  localparam int USED_W = ROB_IDX_W + 1;
  localparam int STEP_W = LINE_OFFSET_W + 1;
  localparam int BURST_COUNT_W = $clog2(RD_BURSTS) + 1;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [LINE_OFFSET_W-1:0] offset;
    logic [2:0] size;
    logic [7:0] len;
    logic [1:0] resp;
  } burst_entry_t;

  typedef struct packed {
    logic [SUBCH_SEL_W-1:0] bank;
    logic last;
  } order_entry_t;

  typedef enum logic [1:0] {
    SRC_WAIT,
    SRC_RAM,
    SRC_HOLD
  } line_src_e;

  // Slot bookkeeping per bank
  logic [NUM_SUBCH-1:0][ROB_IDX_W-1:0] alloc_ptr_q;
  logic [NUM_SUBCH-1:0][ROB_IDX_W-1:0] fetch_ptr_q;
  logic [NUM_SUBCH-1:0][USED_W-1:0] used_q;
  logic [NUM_SUBCH-1:0][ROB_DEPTH-1:0] filled_q;
  logic [NUM_SUBCH-1:0][ROB_DEPTH-1:0] error_q;
  logic [ORDER_COUNT_W-1:0] last_count_q;

  // Skid line per bank
  logic [NUM_SUBCH-1:0] skid_valid_q;
  logic [NUM_SUBCH-1:0][ROB_IDX_W-1:0] skid_slot_q;
  logic [NUM_SUBCH-1:0][LINE_W-1:0] skid_data_q;
  logic [NUM_SUBCH-1:0] skid_error_q;

  // Line being sent
  logic cur_valid_q;
  logic [SUBCH_SEL_W-1:0] cur_bank_q;
  logic [ROB_IDX_W-1:0] cur_slot_q;
  logic cur_last_q;
  line_src_e cur_src_q;
  logic [LINE_W-1:0] hold_q;
  logic hold_error_q;
  logic ram_error_q;

  // Beat position in the head burst
  logic started_q;
  logic [LINE_OFFSET_W-1:0] beat_offset_q;
  logic [7:0] beat_count_q;

  // Spare R beat behind the R register
  logic spare_valid_q;
  logic [AXI_ID_W-1:0] spare_id_q;
  logic [AXI_DATA_W-1:0] spare_data_q;
  logic [1:0] spare_resp_q;
  logic spare_last_q;

  burst_entry_t burst_in;
  burst_entry_t head;
  logic burst_empty;
  logic burst_full;
  logic burst_pop;
  logic [BURST_COUNT_W-1:0] burst_count_q;

  order_entry_t order_in;
  order_entry_t order_head;
  logic order_empty;
  logic order_full;

  logic [NUM_SUBCH-1:0] mine;
  logic [NUM_SUBCH-1:0][LINE_W-1:0] ram_rdata;
  logic [NUM_SUBCH-1:0] ram_ce;
  logic [NUM_SUBCH-1:0] ram_we;
  logic [NUM_SUBCH-1:0][ROB_IDX_W-1:0] ram_addr;
  logic [NUM_SUBCH-1:0][LINE_W-1:0] ram_wdata;
  logic [NUM_SUBCH-1:0] ram_write;
  logic [NUM_SUBCH-1:0][ROB_IDX_W-1:0] write_slot;
  logic [NUM_SUBCH-1:0] write_error;
  logic [NUM_SUBCH-1:0] read_go;
  logic [NUM_SUBCH-1:0] skid_load;

  logic head_error;
  logic cur_rdret_hit;
  logic cur_avail;
  logic [LINE_W-1:0] cur_data;
  logic cur_error;

  logic [LINE_OFFSET_W-1:0] beat_offset;
  logic [STEP_W-1:0] step;
  logic [LINE_OFFSET_W-1:0] aligned_offset;
  logic [STEP_W-1:0] next_sum;
  logic beat_last;
  logic line_end;
  logic r_free;
  logic r_open;
  logic [AXI_DATA_W-1:0] beat_data;
  logic [1:0] beat_resp;
  logic emit;
  logic line_done;

  logic [SUBCH_SEL_W-1:0] fetch_bank;
  logic [ROB_IDX_W-1:0] fetch_slot;
  logic starts_burst;
  logic fetch;
  logic new_rdret_hit;
  logic new_skid_hit;
  logic read_want;
  logic [SUBCH_SEL_W-1:0] read_bank;
  logic [ROB_IDX_W-1:0] read_slot;

  // Queue bursts in AR order
  assign burst_in = '{
          id: burst_id,
          offset: burst_offset,
          size: burst_size,
          len: burst_len,
          resp: burst_resp
      };
  // Keep a spare entry
  // The splitter pushes a burst one cycle after it checks the room, so one more burst can be on its
  // way.
  assign burst_room = (burst_count_q < BURST_COUNT_W'(RD_BURSTS - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_count_q <= '0;
    end else begin
      burst_count_q <= burst_count_q + BURST_COUNT_W'(burst_push) - BURST_COUNT_W'(burst_pop);
    end
  end

  mdc_port_fifo_head #(
      .WIDTH($bits(burst_entry_t)),
      .DEPTH(RD_BURSTS)
  ) u_bursts (
      .clk(clk),
      .rst_n(rst_n),
      .push(burst_push),
      .push_data(burst_in),
      .pop(burst_pop),
      .pop_data(head),
      .empty(burst_empty),
      .full(burst_full)
  );

  // Queue slotted lines in mapper order
  // Slots of a bank are taken and freed in the same order, so the bank alone names the slot.
  assign order_in   = '{bank: alloc_bank, last: alloc_last};
  assign alloc_slot = alloc_ptr_q[alloc_bank];

  mdc_port_fifo_head #(
      .WIDTH($bits(order_entry_t)),
      .DEPTH(ORDER_DEPTH)
  ) u_order (
      .clk(clk),
      .rst_n(rst_n),
      .push(alloc_valid),
      .push_data(order_in),
      .pop(fetch),
      .pop_data(order_head),
      .empty(order_empty),
      .full(order_full)
  );

  always_comb begin
    for (int bank = 0; bank < NUM_SUBCH; bank++) begin
      bank_room[bank] = (used_q[bank] != USED_W'(ROB_DEPTH));
      mine[bank] = rdret_valid[bank] && (rdret_port[bank] == PORT_W'(PORT_INDEX));
    end
  end

  // Locate the data of the current line
  // A waiting line is never in the skid register. A returned line waits there only while its bank
  // is read for another line, and that line becomes the current one.
  assign head_error = (head.resp != RESP_OKAY);
  assign cur_rdret_hit = cur_valid_q && (cur_src_q == SRC_WAIT) && mine[cur_bank_q] &&
      (rdret_slot[cur_bank_q] == cur_slot_q);
  assign cur_avail = cur_valid_q && ((cur_src_q != SRC_WAIT) || cur_rdret_hit);

  always_comb begin
    if (cur_src_q == SRC_HOLD) begin
      cur_data  = hold_q;
      cur_error = hold_error_q;
    end else if (cur_src_q == SRC_RAM) begin
      cur_data  = ram_rdata[cur_bank_q];
      cur_error = ram_error_q;
    end else begin
      cur_data  = rdret_data[cur_bank_q];
      cur_error = rdret_error[cur_bank_q];
    end
  end

  // Place the beat
  assign beat_offset = started_q ? beat_offset_q : head.offset;
  assign step = STEP_W'(1) << head.size;
  assign aligned_offset = beat_offset & ~LINE_OFFSET_W'(step - 1'b1);
  assign next_sum = {1'b0, aligned_offset} + step;
  assign beat_last = (beat_count_q == head.len);
  assign line_end = beat_last || next_sum[LINE_OFFSET_W];

  // Send a beat when its data is here
  // A beat is sent while the spare register is empty, so RREADY only steers the R register and the
  // spare and stays off the reorder logic. The spare holds the beat sent in the cycle that RREADY
  // falls, and the R register takes it back in the cycle that RREADY returns.
  assign r_free = !spare_valid_q;
  assign r_open = !axi_rvalid || axi_rready;
  assign emit = rst_n && !burst_empty && r_free && (head_error || cur_avail);
  assign line_done = emit && !head_error && line_end;
  assign burst_pop = emit && beat_last;

  // Fetch the next line
  // The first line of a burst waits until the last one holds a slot, so a started burst never waits for one.
  assign fetch_bank = order_head.bank;
  assign fetch_slot = fetch_ptr_q[fetch_bank];
  assign starts_burst = !cur_valid_q || cur_last_q;
  assign fetch = rst_n && !order_empty && (!cur_valid_q || line_done) &&
      (!starts_burst || last_count_q != '0);
  assign new_rdret_hit = mine[fetch_bank] && (rdret_slot[fetch_bank] == fetch_slot);
  assign new_skid_hit = skid_valid_q[fetch_bank] && (skid_slot_q[fetch_bank] == fetch_slot);

  // Read a stored line
  always_comb begin
    if (fetch) begin
      read_want = !new_rdret_hit && !new_skid_hit && filled_q[fetch_bank][fetch_slot];
      read_bank = fetch_bank;
      read_slot = fetch_slot;
    end else begin
      read_want = cur_valid_q && (cur_src_q == SRC_WAIT) && !cur_rdret_hit &&
          filled_q[cur_bank_q][cur_slot_q];
      read_bank = cur_bank_q;
      read_slot = cur_slot_q;
    end
  end

  // Share each bank between the read and the returned line
  // A read outranks the returned line, which waits one cycle in the skid register.
  always_comb begin
    for (int bank = 0; bank < NUM_SUBCH; bank++) begin
      read_go[bank] = read_want && (read_bank == SUBCH_SEL_W'(bank)) && !skid_valid_q[bank];
      skid_load[bank] = mine[bank] && read_go[bank];
      ram_write[bank] = skid_valid_q[bank] || (mine[bank] && !read_go[bank]);
      write_slot[bank] = skid_valid_q[bank] ? skid_slot_q[bank] : rdret_slot[bank];
      write_error[bank] = skid_valid_q[bank] ? skid_error_q[bank] : rdret_error[bank];
      ram_ce[bank] = ram_write[bank] || read_go[bank];
      ram_we[bank] = ram_write[bank];
      ram_addr[bank] = ram_write[bank] ? write_slot[bank] : read_slot;
      ram_wdata[bank] = skid_valid_q[bank] ? skid_data_q[bank] : rdret_data[bank];
    end
  end

  for (genvar bank = 0; bank < NUM_SUBCH; bank++) begin : g_bank
    mdc_ram_1p #(
        .DEPTH(ROB_DEPTH),
        .WIDTH(LINE_W)
    ) u_ram (
        .clk(clk),
        .ce(ram_ce[bank]),
        .we(ram_we[bank]),
        .addr(ram_addr[bank]),
        .wdata(ram_wdata[bank]),
        .rdata(ram_rdata[bank])
    );
  end

  // Hold a returned line for one cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      skid_valid_q <= '0;
      skid_slot_q  <= '0;
      skid_error_q <= '0;
    end else begin
      for (int bank = 0; bank < NUM_SUBCH; bank++) begin
        skid_valid_q[bank] <= skid_load[bank];
        if (skid_load[bank]) begin
          skid_slot_q[bank]  <= rdret_slot[bank];
          skid_error_q[bank] <= rdret_error[bank];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int bank = 0; bank < NUM_SUBCH; bank++) begin
      if (skid_load[bank]) begin
        skid_data_q[bank] <= rdret_data[bank];
      end
    end
  end

  // Track slots
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_ptr_q <= '0;
      fetch_ptr_q <= '0;
      used_q <= '0;
      filled_q <= '0;
      error_q <= '0;
      last_count_q <= '0;
    end else begin
      for (int bank = 0; bank < NUM_SUBCH; bank++) begin
        if (ram_write[bank]) begin
          filled_q[bank][write_slot[bank]] <= 1'b1;
          error_q[bank][write_slot[bank]]  <= write_error[bank];
        end
        if (alloc_valid && alloc_bank == SUBCH_SEL_W'(bank)) begin
          filled_q[bank][alloc_ptr_q[bank]] <= 1'b0;
          alloc_ptr_q[bank] <= alloc_ptr_q[bank] + 1'b1;
        end
        if (fetch && fetch_bank == SUBCH_SEL_W'(bank)) begin
          fetch_ptr_q[bank] <= fetch_ptr_q[bank] + 1'b1;
        end
        used_q[bank] <= used_q[bank] +
            USED_W'(alloc_valid && alloc_bank == SUBCH_SEL_W'(bank)) -
            USED_W'(line_done && cur_bank_q == SUBCH_SEL_W'(bank));
      end
      last_count_q <= last_count_q + ORDER_COUNT_W'(alloc_valid && alloc_last) -
          ORDER_COUNT_W'(fetch && order_head.last);
    end
  end

  // Move the current line along
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cur_valid_q <= 1'b0;
      cur_bank_q <= '0;
      cur_slot_q <= '0;
      cur_last_q <= 1'b0;
      cur_src_q <= SRC_WAIT;
      hold_error_q <= 1'b0;
      ram_error_q <= 1'b0;
    end else if (fetch) begin
      cur_valid_q <= 1'b1;
      cur_bank_q  <= fetch_bank;
      cur_slot_q  <= fetch_slot;
      cur_last_q  <= order_head.last;
      if (new_rdret_hit) begin
        cur_src_q <= SRC_HOLD;
        hold_error_q <= rdret_error[fetch_bank];
      end else if (new_skid_hit) begin
        cur_src_q <= SRC_HOLD;
        hold_error_q <= skid_error_q[fetch_bank];
      end else if (read_go[fetch_bank]) begin
        cur_src_q   <= SRC_RAM;
        ram_error_q <= error_q[fetch_bank][fetch_slot];
      end else begin
        cur_src_q <= SRC_WAIT;
      end
    end else if (line_done) begin
      cur_valid_q <= 1'b0;
    end else if (cur_valid_q) begin
      if (cur_avail) begin
        cur_src_q <= SRC_HOLD;
        hold_error_q <= cur_error;
      end else if (read_go[cur_bank_q]) begin
        cur_src_q   <= SRC_RAM;
        ram_error_q <= error_q[cur_bank_q][cur_slot_q];
      end
    end
  end

  // Capture the line for its later beats
  always_ff @(posedge clk) begin
    if (fetch && new_rdret_hit) begin
      hold_q <= rdret_data[fetch_bank];
    end else if (fetch && new_skid_hit) begin
      hold_q <= skid_data_q[fetch_bank];
    end else if (!fetch && cur_avail && cur_src_q != SRC_HOLD) begin
      hold_q <= cur_data;
    end
  end

  // Step the beat position
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started_q <= 1'b0;
      beat_offset_q <= '0;
      beat_count_q <= '0;
    end else if (emit) begin
      started_q <= !beat_last;
      beat_offset_q <= next_sum[LINE_OFFSET_W-1:0];
      beat_count_q <= beat_last ? 8'd0 : beat_count_q + 1'b1;
    end
  end

  // Build the beat
  always_comb begin
    if (head_error) begin
      beat_data = '0;
      beat_resp = head.resp;
    end else begin
      beat_data = cur_data[beat_offset[LINE_OFFSET_W-1]*AXI_DATA_W+:AXI_DATA_W];
      beat_resp = cur_error ? RESP_SLVERR : RESP_OKAY;
    end
  end

  // Load the R register, from the spare first
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      axi_rvalid <= 1'b0;
      axi_rid <= '0;
      axi_rdata <= '0;
      axi_rresp <= RESP_OKAY;
      axi_rlast <= 1'b0;
    end else if (r_open) begin
      if (spare_valid_q) begin
        axi_rvalid <= 1'b1;
        axi_rid <= spare_id_q;
        axi_rdata <= spare_data_q;
        axi_rresp <= spare_resp_q;
        axi_rlast <= spare_last_q;
      end else if (emit) begin
        axi_rvalid <= 1'b1;
        axi_rid <= head.id;
        axi_rdata <= beat_data;
        axi_rresp <= beat_resp;
        axi_rlast <= beat_last;
      end else begin
        axi_rvalid <= 1'b0;
      end
    end
  end

  // Park a beat that finds the R register held
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spare_valid_q <= 1'b0;
      spare_id_q <= '0;
      spare_resp_q <= RESP_OKAY;
      spare_last_q <= 1'b0;
    end else if (r_open) begin
      spare_valid_q <= 1'b0;
    end else if (emit) begin
      spare_valid_q <= 1'b1;
      spare_id_q <= head.id;
      spare_resp_q <= beat_resp;
      spare_last_q <= beat_last;
    end
  end

  always_ff @(posedge clk) begin
    if (!r_open && emit) begin
      spare_data_q <= beat_data;
    end
  end

  assign busy = !burst_empty || !order_empty || cur_valid_q || (used_q != '0) || axi_rvalid ||
      spare_valid_q || (skid_valid_q != '0);

endmodule
