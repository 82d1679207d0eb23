// Port staging buffer and admission offers

module mdc_port_stage
  import mdc_pkg::*;
#(
    parameter int WBUF_DEPTH = 8,
    localparam int WBUF_IDX_W = $clog2(WBUF_DEPTH),
    localparam int AGE_W = 16
) (
    input logic clk,
    input logic rst_n,

    // Mapped lines in
    input logic insert_valid,
    input line_kind_e insert_kind,
    input dram_loc_t insert_loc,
    input logic [ROB_IDX_W-1:0] insert_slot,
    input logic [LINE_ADDR_W-1:0] insert_line_addr,
    input logic [WBUF_IDX_W-1:0] insert_wbuf_index,
    output logic room,

    // Admission control
    input logic enable,
    input logic [AGE_W-1:0] age_cap,
    input logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][NUM_BG-1:0] bg_block,

    // One offer per sub-channel
    output logic [NUM_SUBCH-1:0] offer_valid,
    output line_kind_e [NUM_SUBCH-1:0] offer_kind,
    output dram_loc_t [NUM_SUBCH-1:0] offer_loc,
    output logic [NUM_SUBCH-1:0][ROB_IDX_W-1:0] offer_slot,
    output logic [NUM_SUBCH-1:0] offer_starved,
    output logic [NUM_SUBCH-1:0][AGE_W-1:0] next_age,
    output logic [NUM_SUBCH-1:0][LINE_ADDR_W-1:0] offer_line_addr,
    output logic [NUM_SUBCH-1:0][WBUF_IDX_W-1:0] offer_wbuf_index,
    input logic [NUM_SUBCH-1:0] grant,

    output logic busy
);

  localparam int STAGE_IDX_W = $clog2(STAGE_DEPTH);

  logic [STAGE_DEPTH-1:0] valid_q;
  line_kind_e kind_q[STAGE_DEPTH];
  dram_loc_t loc_q[STAGE_DEPTH];
  logic [ROB_IDX_W-1:0] slot_q[STAGE_DEPTH];
  logic [LINE_ADDR_W-1:0] line_addr_q[STAGE_DEPTH];
  logic [WBUF_IDX_W-1:0] wbuf_index_q[STAGE_DEPTH];
  logic [AGE_W-1:0] age_q[STAGE_DEPTH];
  logic [STAGE_DEPTH-1:0] starved_q;
  // Rank and bank group one-hot, so the block check needs no select
  logic [NUM_RANKS-1:0][NUM_BG-1:0] group_q[STAGE_DEPTH];
  // Older staged lines to the same address
  logic [STAGE_DEPTH-1:0] wait_on_q[STAGE_DEPTH];
  // Bit j of entry i is set when entry j is older than entry i
  logic [STAGE_DEPTH-1:0] older_q[STAGE_DEPTH];

  logic enable_q;
  logic [STAGE_IDX_W-1:0] insert_index;
  logic [NUM_RANKS-1:0][NUM_BG-1:0] insert_group;
  logic [STAGE_DEPTH-1:0] same_addr;
  logic [AGE_W-1:0] aged[STAGE_DEPTH];
  logic [STAGE_DEPTH-1:0] insert_hot;
  logic [STAGE_DEPTH-1:0] older_next[STAGE_DEPTH];
  logic [NUM_SUBCH-1:0][STAGE_DEPTH-1:0] staged;
  logic [NUM_SUBCH-1:0][STAGE_DEPTH-1:0] candidate;
  logic [NUM_SUBCH-1:0][STAGE_DEPTH-1:0] pick_kept;
  logic [NUM_SUBCH-1:0][STAGE_DEPTH-1:0] pick_granted;
  logic [NUM_SUBCH-1:0][STAGE_DEPTH-1:0] pick_q;
  logic [STAGE_DEPTH-1:0] granted;
  logic [STAGE_DEPTH-1:0] leave_q;

  // Find a free entry
  always_comb begin
    room = 1'b0;
    insert_index = '0;
    for (int index = STAGE_DEPTH - 1; index >= 0; index--) begin
      if (!valid_q[index]) begin
        room = 1'b1;
        insert_index = STAGE_IDX_W'(index);
      end
    end
  end

  // Compare the new line with staged lines
  // A line granted in this cycle still counts here and is dropped from every wait in the next one.
  always_comb begin
    for (int index = 0; index < STAGE_DEPTH; index++) begin
      same_addr[index] = valid_q[index] && !leave_q[index] && (line_addr_q[index] == insert_line_addr);
    end
  end

  // Age the staged lines
  always_comb begin
    for (int index = 0; index < STAGE_DEPTH; index++) begin
      aged[index] = age_q[index];
      if (valid_q[index] && age_q[index] != '1) begin
        aged[index] = age_q[index] + 1'b1;
      end
    end
  end

  // Decode the bank group of the new line
  always_comb begin
    insert_group = '0;
    insert_group[insert_loc.rank][insert_loc.bg] = 1'b1;
  end

  // Register the enable
  // The enable follows the DFI init-complete input in the same cycle, so it is registered to keep
  // that input off the admission path. Offers start and stop one cycle later.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= enable;
    end
  end

  // Find the lines that can be offered next cycle, the inserted one included
  // Offers are chosen a cycle ahead, so the admission arbiter sees them straight from registers. The
  // bank-group block is then a cycle old, which costs at most a refused offer because the arbiter
  // checks the cap again.
  assign insert_hot = insert_valid ? (STAGE_DEPTH'(1) << insert_index) : '0;

  always_comb begin
    for (int index = 0; index < STAGE_DEPTH; index++) begin
      older_next[index] = insert_hot[index] ? (valid_q & ~leave_q) : older_q[index];
    end
    for (int subch = 0; subch < NUM_SUBCH; subch++) begin
      for (int index = 0; index < STAGE_DEPTH; index++) begin
        staged[subch][index] = valid_q[index] && !leave_q[index] && enable_q &&
            (loc_q[index].subch == SUBCH_SEL_W'(subch)) &&
            ((group_q[index] & bg_block[subch]) == '0) &&
            ((wait_on_q[index] & ~leave_q) == '0);
        if (insert_hot[index]) begin
          candidate[subch][index] = enable_q && (insert_loc.subch == SUBCH_SEL_W'(subch)) &&
              ((insert_group & bg_block[subch]) == '0) && (same_addr == '0);
        end else begin
          candidate[subch][index] = staged[subch][index];
        end
      end
    end
  end

  // Pick the oldest, both for a kept offer and for a granted one
  always_comb begin
    for (int subch = 0; subch < NUM_SUBCH; subch++) begin
      logic [STAGE_DEPTH-1:0] remaining;
      remaining = candidate[subch] & ~pick_q[subch];
      for (int index = 0; index < STAGE_DEPTH; index++) begin
        pick_kept[subch][index] = candidate[subch][index] &&
            ((candidate[subch] & older_next[index]) == '0);
        pick_granted[subch][index] = remaining[index] && ((remaining & older_next[index]) == '0);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_q <= '0;
    end else begin
      for (int subch = 0; subch < NUM_SUBCH; subch++) begin
        pick_q[subch] <= grant[subch] ? pick_granted[subch] : pick_kept[subch];
      end
    end
  end

  // Report the age of the line kept for the next cycle
  // The arbiter ranks next cycle's offers by this cycle's ages, so a line blocked now but offered
  // next shows its own age rather than zero. A new line is kept only when no staged line is a
  // candidate, and then shows zero, which keeps the address compare off this path.
  always_comb begin
    for (int subch = 0; subch < NUM_SUBCH; subch++) begin
      next_age[subch] = '0;
      for (int index = 0; index < STAGE_DEPTH; index++) begin
        next_age[subch] |= age_q[index] &
            {AGE_W{staged[subch][index] && ((staged[subch] & older_q[index]) == '0)}};
      end
    end
  end

  // Drive the offers
  // The pick is one-hot, so the fields are an AND-OR select rather than a priority chain.
  always_comb begin
    for (int subch = 0; subch < NUM_SUBCH; subch++) begin
      logic [$bits(line_kind_e)-1:0] kind;
      kind = '0;
      offer_valid[subch] = |pick_q[subch];
      offer_loc[subch] = '0;
      offer_slot[subch] = '0;
      offer_starved[subch] = 1'b0;
      offer_line_addr[subch] = '0;
      offer_wbuf_index[subch] = '0;
      for (int index = 0; index < STAGE_DEPTH; index++) begin
        kind |= kind_q[index] & {$bits(line_kind_e){pick_q[subch][index]}};
        offer_loc[subch] |= loc_q[index] & {$bits(dram_loc_t){pick_q[subch][index]}};
        offer_slot[subch] |= slot_q[index] & {ROB_IDX_W{pick_q[subch][index]}};
        offer_starved[subch] |= starved_q[index] && pick_q[subch][index];
        offer_line_addr[subch] |= line_addr_q[index] & {LINE_ADDR_W{pick_q[subch][index]}};
        offer_wbuf_index[subch] |= wbuf_index_q[index] & {WBUF_IDX_W{pick_q[subch][index]}};
      end
      offer_kind[subch] = line_kind_e'(kind);
    end
  end

  // Retire granted lines a cycle later
  // The grant comes late in the cycle, so a granted line leaves the buffer in the next cycle and is
  // kept out of the offers and the waits meanwhile.
  always_comb begin
    granted = '0;
    for (int subch = 0; subch < NUM_SUBCH; subch++) begin
      if (grant[subch]) begin
        granted = granted | pick_q[subch];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      leave_q <= '0;
    end else begin
      leave_q <= granted;
    end
  end

  // Update the entries
  // The starved flag is compared with the age cap a cycle ahead, to keep the configuration off the
  // offered line. A new cap therefore applies to offers from the second cycle after it changes.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q   <= '0;
      starved_q <= '0;
      for (int index = 0; index < STAGE_DEPTH; index++) begin
        kind_q[index] <= LINE_READ;
        loc_q[index] <= '0;
        slot_q[index] <= '0;
        line_addr_q[index] <= '0;
        wbuf_index_q[index] <= '0;
        age_q[index] <= '0;
        group_q[index] <= '0;
        wait_on_q[index] <= '0;
        older_q[index] <= '0;
      end
    end else begin
      for (int index = 0; index < STAGE_DEPTH; index++) begin
        if (leave_q[index]) begin
          valid_q[index] <= 1'b0;
        end
        if (insert_valid && insert_index == STAGE_IDX_W'(index)) begin
          valid_q[index] <= 1'b1;
          kind_q[index] <= insert_kind;
          loc_q[index] <= insert_loc;
          slot_q[index] <= insert_slot;
          line_addr_q[index] <= insert_line_addr;
          wbuf_index_q[index] <= insert_wbuf_index;
          age_q[index] <= '0;
          starved_q[index] <= 1'b0;
          group_q[index] <= insert_group;
          wait_on_q[index] <= same_addr;
          older_q[index] <= valid_q & ~leave_q;
        end else begin
          wait_on_q[index] <= wait_on_q[index] & ~leave_q;
          older_q[index]   <= older_q[index] & ~leave_q;
          age_q[index]     <= aged[index];
          starved_q[index] <= (aged[index] > age_cap);
        end
      end
    end
  end

  assign busy = |valid_q;

endmodule
