// AXI4 port front end

module mdc_axi_port
  import mdc_pkg::*;
#(
    parameter int AXI_ID_W   = 8,
    parameter int PORT_INDEX = 0
) (
    input logic clk,
    input logic rst_n,

    // AXI4 slave
    input logic [AXI_ID_W-1:0] axi_awid,
    input logic [AXI_ADDR_W-1:0] axi_awaddr,
    input logic [7:0] axi_awlen,
    input logic [2:0] axi_awsize,
    input logic [1:0] axi_awburst,
    input logic axi_awlock,
    input logic [3:0] axi_awcache,
    input logic [2:0] axi_awprot,
    input logic [3:0] axi_awqos,
    input logic axi_awvalid,
    output logic axi_awready,
    input logic [AXI_DATA_W-1:0] axi_wdata,
    input logic [AXI_STRB_W-1:0] axi_wstrb,
    input logic axi_wlast,
    input logic axi_wvalid,
    output logic axi_wready,
    output logic [AXI_ID_W-1:0] axi_bid,
    output logic [1:0] axi_bresp,
    output logic axi_bvalid,
    input logic axi_bready,
    input logic [AXI_ID_W-1:0] axi_arid,
    input logic [AXI_ADDR_W-1:0] axi_araddr,
    input logic [7:0] axi_arlen,
    input logic [2:0] axi_arsize,
    input logic [1:0] axi_arburst,
    input logic axi_arlock,
    input logic [3:0] axi_arcache,
    input logic [2:0] axi_arprot,
    input logic [3:0] axi_arqos,
    input logic axi_arvalid,
    output logic axi_arready,
    output logic [AXI_ID_W-1:0] axi_rid,
    output logic [AXI_DATA_W-1:0] axi_rdata,
    output logic [1:0] axi_rresp,
    output logic axi_rlast,
    output logic axi_rvalid,
    input logic axi_rready,

    input logic urgent,
    input map_cfg_t map_cfg,
    input sched_cfg_t sched_cfg,

    mdc_map_if.port  map,
    mdc_admit_if.src admit0,
    mdc_admit_if.src admit1,
    mdc_rdret_if.dst rdret0,
    mdc_rdret_if.dst rdret1,

    // Answer SLVERR to everything after a failed ALERT replay
    input logic replay_failed,

    // Firewall setting, refusals and settled status
    input fw_port_cfg_t fw_shadow,
    input logic fw_commit,
    input logic [FW_ACCESS_W-1:0] fw_reset_access,
    output fw_refusal_t [1:0] fw_refusal,
    output logic fw_settled,
    output logic fw_quiet,

    output logic idle
);

  logic urgent_q;
  logic bvalid_held;
  logic rvalid_held;
  logic [1:0] bresp_held;
  logic [AXI_DATA_W-1:0] rdata_held;
  logic [1:0] rresp_held;
  logic fail_b_q;
  logic fail_r_q;
  logic fail_b;
  logic fail_r;
  logic b_stalled_q;
  logic r_stalled_q;

  localparam int AR_DEPTH = 4;
  localparam int WR_BURSTS = 8;
  localparam int WBUF_DEPTH = 8;
  localparam int WBUF_IDX_W = $clog2(WBUF_DEPTH);
  localparam int RD_BURSTS = 32;
  localparam int SIDE_DEPTH = 8;
  localparam int TAG_W = 8;

  typedef struct packed {
    logic [LINE_ADDR_W-1:0] line_addr;
    logic write;
    logic [WBUF_IDX_W-1:0] wbuf_index;
    logic first;
    logic last;
  } side_entry_t;

  typedef struct packed {
    logic last;
    logic drop;
  } verdict_t;

  // Exclusives are plain accesses and the cache and QoS attributes are ignored. Of the protection
  // attributes only the security bit counts.
  // The mapper's region and tag outputs, the fold and the queue settings are not used by the port.
  // WLAST is only checked by the assertions, because the burst length counts the beats.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{
          axi_awlock,
          axi_awcache,
          axi_awprot[0],
          axi_awprot[2],
          axi_awqos,
          axi_arlock,
          axi_arcache,
          axi_arprot[0],
          axi_arprot[2],
          axi_arqos,
          axi_wlast,
          map_cfg,
          sched_cfg,
          map.rsp_tiled,
          map.rsp_region,
          map.rsp_tag
      };
  /* verilator lint_on UNUSEDSIGNAL */

  // Read splitter outputs
  logic read_line_valid;
  logic read_line_queued;
  logic [LINE_ADDR_W-1:0] read_line_addr;
  logic read_line_first;
  logic read_line_last;
  logic read_line_accept;
  logic verdict_push;
  verdict_t verdict_in;
  logic burst_push;
  logic [AXI_ID_W-1:0] burst_id;
  logic [LINE_OFFSET_W-1:0] burst_offset;
  logic [2:0] burst_size;
  logic [7:0] burst_len;
  logic [1:0] burst_resp;
  logic burst_room;
  logic read_accepted;
  logic read_split_done;
  logic read_busy;

  // Firewall verdicts
  logic write_accepted;
  logic read_done;
  logic write_done;
  logic fw_read_refuse;
  logic fw_write_refuse;
  fw_refusal_t read_refused;
  fw_refusal_t write_refused;
  // The decode stages take the verdicts from their own handshake registers, so only the checker
  // reads the check strobes.
  /* verilator lint_off UNUSEDSIGNAL */
  logic fw_read_check;
  logic fw_write_check;
  /* verilator lint_on UNUSEDSIGNAL */

  // Write side outputs
  logic write_line_valid;
  logic [LINE_ADDR_W-1:0] write_line_addr;
  logic [WBUF_IDX_W-1:0] write_line_index;
  logic write_line_accept;
  logic [WBUF_DEPTH-1:0] line_full;
  logic [NUM_SUBCH-1:0] free_valid;
  logic [NUM_SUBCH-1:0][WBUF_IDX_W-1:0] free_index;
  logic [NUM_SUBCH-1:0][LINE_W-1:0] offer_wdata;
  logic [NUM_SUBCH-1:0][LINE_MASK_W-1:0] offer_wmask;
  logic write_busy;

  // Mapper traffic
  logic prefer_write_q;
  logic choose_write;
  logic map_fire;
  logic [TAG_W-1:0] request_tag_q;
  logic [TAG_W-1:0] response_tag_q;
  side_entry_t side_in;
  side_entry_t side_head;
  logic side_empty;
  logic side_full;
  verdict_t verdict_head;
  logic verdict_empty;
  // The side FIFO bounds the verdicts, so full is never read.
  /* verilator lint_off UNUSEDSIGNAL */
  logic verdict_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic rsp_last;
  logic rsp_drop;
  logic rsp_fire;
  logic rsp_keep;
  line_kind_e rsp_kind;

  // Staging and reorder buffer
  logic stage_room;
  logic stage_busy;
  logic [NUM_SUBCH-1:0] offer_valid;
  line_kind_e [NUM_SUBCH-1:0] offer_kind;
  dram_loc_t [NUM_SUBCH-1:0] offer_loc;
  logic [NUM_SUBCH-1:0][ROB_IDX_W-1:0] offer_slot;
  logic [NUM_SUBCH-1:0] offer_starved;
  logic [NUM_SUBCH-1:0][ADMIT_AGE_W-1:0] next_age;
  logic [NUM_SUBCH-1:0][LINE_ADDR_W-1:0] offer_line_addr;
  logic [NUM_SUBCH-1:0][WBUF_IDX_W-1:0] offer_wbuf_index;
  logic [NUM_SUBCH-1:0] grant;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][NUM_BG-1:0] bg_block;
  logic [ROB_IDX_W-1:0] alloc_slot;
  logic [NUM_SUBCH-1:0] bank_room;
  logic rob_busy;
  line_req_t [NUM_SUBCH-1:0] offer_line;

  logic [NUM_SUBCH-1:0] rdret_valid;
  logic [NUM_SUBCH-1:0][PORT_W-1:0] rdret_port;
  logic [NUM_SUBCH-1:0][ROB_IDX_W-1:0] rdret_slot;
  logic [NUM_SUBCH-1:0][LINE_W-1:0] rdret_data;
  logic [NUM_SUBCH-1:0] rdret_error;

  // Split read bursts
  mdc_port_read_split #(
      .AXI_ID_W(AXI_ID_W),
      .AR_DEPTH(AR_DEPTH)
  ) u_read_split (
      .clk(clk),
      .rst_n(rst_n),
      .axi_arid(axi_arid),
      .axi_araddr(axi_araddr),
      .axi_arlen(axi_arlen),
      .axi_arsize(axi_arsize),
      .axi_arburst(axi_arburst),
      .axi_ar_nonsecure(axi_arprot[1]),
      .axi_arvalid(axi_arvalid),
      .axi_arready(axi_arready),
      .two_ranks(map_cfg.two_ranks),
      .row_bits(map_cfg.row_bits),
      .fw_refuse(fw_read_refuse),
      .refused(read_refused),
      .line_valid(read_line_valid),
      .line_queued(read_line_queued),
      .line_addr(read_line_addr),
      .line_first(read_line_first),
      .line_last(read_line_last),
      .line_accept(read_line_accept),
      .verdict_push(verdict_push),
      .verdict_last(verdict_in.last),
      .verdict_drop(verdict_in.drop),
      .burst_push(burst_push),
      .burst_id(burst_id),
      .burst_offset(burst_offset),
      .burst_size(burst_size),
      .burst_len(burst_len),
      .burst_resp(burst_resp),
      .burst_room(burst_room),
      .accepted(read_accepted),
      .split_done(read_split_done),
      .busy(read_busy)
  );

  // Assemble write lines and answer B
  mdc_port_write #(
      .AXI_ID_W  (AXI_ID_W),
      .WR_BURSTS (WR_BURSTS),
      .WBUF_DEPTH(WBUF_DEPTH)
  ) u_write (
      .clk(clk),
      .rst_n(rst_n),
      .axi_awid(axi_awid),
      .axi_awaddr(axi_awaddr),
      .axi_awlen(axi_awlen),
      .axi_awsize(axi_awsize),
      .axi_awburst(axi_awburst),
      .axi_aw_nonsecure(axi_awprot[1]),
      .axi_awvalid(axi_awvalid),
      .axi_awready(axi_awready),
      .axi_wdata(axi_wdata),
      .axi_wstrb(axi_wstrb),
      .axi_wvalid(axi_wvalid),
      .axi_wready(axi_wready),
      .axi_bid(axi_bid),
      .axi_bresp(bresp_held),
      .axi_bvalid(bvalid_held),
      .axi_bready(axi_bready),
      .two_ranks(map_cfg.two_ranks),
      .row_bits(map_cfg.row_bits),
      .fw_refuse(fw_write_refuse),
      .refused(write_refused),
      .read_accepted(read_accepted),
      .read_split_done(read_split_done),
      .line_valid(write_line_valid),
      .line_addr(write_line_addr),
      .line_index(write_line_index),
      .line_accept(write_line_accept),
      .line_full(line_full),
      .free_valid(free_valid),
      .free_index(free_index),
      .read_index(offer_wbuf_index),
      .read_data(offer_wdata),
      .read_mask(offer_wmask),
      .busy(write_busy)
  );

  // Check bursts against the port's windows
  assign write_accepted = axi_awvalid && axi_awready;
  assign read_done = axi_rvalid && axi_rready && axi_rlast;
  assign write_done = axi_bvalid && axi_bready;

  mdc_port_firewall u_firewall (
      .clk(clk),
      .rst_n(rst_n),
      .shadow(fw_shadow),
      .commit(fw_commit),
      .reset_access(fw_reset_access),
      .read_accept(read_accepted),
      .read_page(axi_araddr[AXI_ADDR_W-1:FW_PAGE_LSB]),
      .read_nonsecure(axi_arprot[1]),
      .write_accept(write_accepted),
      .write_page(axi_awaddr[AXI_ADDR_W-1:FW_PAGE_LSB]),
      .write_nonsecure(axi_awprot[1]),
      .read_check(fw_read_check),
      .read_refuse(fw_read_refuse),
      .write_check(fw_write_check),
      .write_refuse(fw_write_refuse),
      .read_refused(read_refused),
      .write_refused(write_refused),
      .read_done(read_done),
      .write_done(write_done),
      .refusal(fw_refusal),
      .settled(fw_settled),
      .quiet(fw_quiet)
  );

  // Share the mapper between reads and writes
  // The choice ignores an AR arriving in this cycle, to keep the AR valid off the address path. An
  // AR that loses to a write sends its first line from the splitter later.
  assign choose_write = write_line_valid && (!read_line_queued || prefer_write_q);
  assign map.req_valid = (read_line_valid || write_line_valid) && !side_full;
  assign map.req_addr = choose_write ? write_line_addr : read_line_addr;
  assign map.req_tag = request_tag_q;
  assign map_fire = map.req_valid && map.req_ready;
  assign read_line_accept = map_fire && !choose_write;
  assign write_line_accept = map_fire && choose_write;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prefer_write_q <= 1'b0;
      request_tag_q  <= '0;
      response_tag_q <= '0;
    end else begin
      if (map_fire) begin
        prefer_write_q <= !choose_write;
        request_tag_q  <= request_tag_q + 1'b1;
      end
      if (rsp_fire) begin
        response_tag_q <= response_tag_q + 1'b1;
      end
    end
  end

  // Keep line details beside the mapper
  assign side_in = '{
          line_addr: map.req_addr,
          write: choose_write,
          wbuf_index: write_line_index,
          first: !choose_write && read_line_first,
          last: read_line_last
      };

  mdc_port_fifo #(
      .WIDTH($bits(side_entry_t)),
      .DEPTH(SIDE_DEPTH)
  ) u_side (
      .clk(clk),
      .rst_n(rst_n),
      .push(map_fire),
      .push_data(side_in),
      .pop(rsp_fire),
      .pop_data(side_head),
      .empty(side_empty),
      .full(side_full)
  );

  // Keep the outcome of each first line
  // A verdict is pushed one cycle after its line entered the mapper, so it is always here by the
  // time that line leaves.
  mdc_port_fifo #(
      .WIDTH($bits(verdict_t)),
      .DEPTH(SIDE_DEPTH)
  ) u_verdict (
      .clk(clk),
      .rst_n(rst_n),
      .push(verdict_push),
      .push_data(verdict_in),
      .pop(rsp_fire && side_head.first),
      .pop_data(verdict_head),
      .empty(verdict_empty),
      .full(verdict_full)
  );

  assign rsp_last = side_head.first ? verdict_head.last : side_head.last;
  assign rsp_drop = side_head.first && verdict_head.drop;

  // Take a slot and stage the mapped line
  assign map.rsp_ready = stage_room && !side_empty &&
      (side_head.write || rsp_drop || bank_room[map.rsp_loc.subch]);
  assign rsp_fire = map.rsp_valid && map.rsp_ready;
  assign rsp_keep = rsp_fire && !rsp_drop;

  always_comb begin
    if (!side_head.write) begin
      rsp_kind = LINE_READ;
    end else if (line_full[side_head.wbuf_index]) begin
      rsp_kind = LINE_WRITE;
    end else begin
      rsp_kind = LINE_RMW;
    end
  end

  mdc_port_rob #(
      .AXI_ID_W  (AXI_ID_W),
      .PORT_INDEX(PORT_INDEX),
      .RD_BURSTS (RD_BURSTS)
  ) u_rob (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_valid(rsp_keep && !side_head.write),
      .alloc_bank(map.rsp_loc.subch),
      .alloc_last(rsp_last),
      .alloc_slot(alloc_slot),
      .bank_room(bank_room),
      .burst_push(burst_push),
      .burst_id(burst_id),
      .burst_offset(burst_offset),
      .burst_size(burst_size),
      .burst_len(burst_len),
      .burst_resp(burst_resp),
      .burst_room(burst_room),
      .rdret_valid(rdret_valid),
      .rdret_port(rdret_port),
      .rdret_slot(rdret_slot),
      .rdret_data(rdret_data),
      .rdret_error(rdret_error),
      .axi_rid(axi_rid),
      .axi_rdata(rdata_held),
      .axi_rresp(rresp_held),
      .axi_rlast(axi_rlast),
      .axi_rvalid(rvalid_held),
      .axi_rready(axi_rready),
      .busy(rob_busy)
  );

  mdc_port_stage #(
      .WBUF_DEPTH(WBUF_DEPTH)
  ) u_stage (
      .clk(clk),
      .rst_n(rst_n),
      .insert_valid(rsp_keep),
      .insert_kind(rsp_kind),
      .insert_loc(map.rsp_loc),
      .insert_slot(alloc_slot),
      .insert_line_addr(side_head.line_addr),
      .insert_wbuf_index(side_head.wbuf_index),
      .room(stage_room),
      .enable(sched_cfg.enable),
      .age_cap(sched_cfg.age_cap),
      .bg_block(bg_block),
      .offer_valid(offer_valid),
      .offer_kind(offer_kind),
      .offer_loc(offer_loc),
      .offer_slot(offer_slot),
      .offer_starved(offer_starved),
      .next_age(next_age),
      .offer_line_addr(offer_line_addr),
      .offer_wbuf_index(offer_wbuf_index),
      .grant(grant),
      .busy(stage_busy)
  );

  // Flatten the sub-channel interfaces
  assign rdret_valid = {rdret1.valid, rdret0.valid};
  assign rdret_port = {rdret1.port, rdret0.port};
  assign rdret_slot = {rdret1.slot, rdret0.slot};
  assign rdret_data = {rdret1.data, rdret0.data};
  assign rdret_error = {rdret1.error, rdret0.error};
  assign bg_block = {admit1.bg_block, admit0.bg_block};

  // Register urgency at the block boundary
  // The admission pick sits behind the offered line, too deep for a block input.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      urgent_q <= 1'b0;
    end else begin
      urgent_q <= urgent;
    end
  end

  // Offer staged lines for admission
  always_comb begin
    for (int subch = 0; subch < NUM_SUBCH; subch++) begin
      offer_line[subch] = '{
          kind: offer_kind[subch],
          loc: offer_loc[subch],
          port: PORT_W'(PORT_INDEX),
          slot: offer_slot[subch],
          urgent: urgent_q,
          starved: offer_starved[subch],
          line_addr: offer_line_addr[subch]
      };
    end
  end

  // Leave the offers and the mapper handshake unmasked by reset
  // They come from reset registers and the AR handshake, which reset closes, and a neighbour resets
  // at the same edge, so a transfer shown in the first cycle of reset is dropped. This keeps the
  // reset input off these late outputs.
  assign admit0.valid = offer_valid[0];
  assign admit0.line = offer_line[0];
  assign admit0.wdata = offer_wdata[0];
  assign admit0.wmask = offer_wmask[0];
  assign admit0.age = next_age[0];
  assign admit1.valid = offer_valid[1];
  assign admit1.line = offer_line[1];
  assign admit1.wdata = offer_wdata[1];
  assign admit1.wmask = offer_wmask[1];
  assign admit1.age = next_age[1];
  assign grant = {admit1.grant && admit1.valid, admit0.grant && admit0.valid};

  // Release write lines a cycle after admission
  // The admission register has taken the data by then, and the late grant stays off the buffer's
  // ownership flags.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_valid <= '0;
      free_index <= '0;
    end else begin
      for (int subch = 0; subch < NUM_SUBCH; subch++) begin
        free_valid[subch] <= grant[subch] && (offer_kind[subch] != LINE_READ);
        free_index[subch] <= offer_wbuf_index[subch];
      end
    end
  end

  assign idle = !(read_busy || write_busy || !side_empty || !verdict_empty || stage_busy || rob_busy);

  // Hide held responses in the cycle that reset starts
  assign axi_bvalid = bvalid_held && rst_n;
  assign axi_rvalid = rvalid_held && rst_n;

  // Note beats held from an earlier cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_stalled_q <= 1'b0;
      r_stalled_q <= 1'b0;
    end else begin
      b_stalled_q <= bvalid_held && !axi_bready;
      r_stalled_q <= rvalid_held && !axi_rready;
    end
  end

  // Override responses from the first failed cycle on
  // A beat that was presented before the failure keeps its response, because AXI holds
  // it stable, and the override starts with the next beat.
  assign fail_b = fail_b_q || (replay_failed && !(bvalid_held && b_stalled_q));
  assign fail_r = fail_r_q || (replay_failed && !(rvalid_held && r_stalled_q));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fail_b_q <= 1'b0;
      fail_r_q <= 1'b0;
    end else begin
      if (fail_b || (replay_failed && axi_bready)) begin
        fail_b_q <= 1'b1;
      end
      if (fail_r || (replay_failed && axi_rready)) begin
        fail_r_q <= 1'b1;
      end
    end
  end

  assign axi_bresp = fail_b ? RESP_SLVERR : bresp_held;
  assign axi_rresp = fail_r ? RESP_SLVERR : rresp_held;
  assign axi_rdata = fail_r ? '0 : rdata_held;

endmodule
