// Region and fold registers

module mdc_regs_map_file
  import mdc_pkg::*;
  import mdc_reg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Setup address and the write of the access phase
    input  logic [15:0] addr,
    output logic        hit,
    output logic        hit_static,
    output logic [31:0] rdata,
    input  logic        write,
    input  logic [31:0] wdata,
    input  logic [ 3:0] strobe,

    // Geometry from the main block
    input logic two_ranks,
    input logic [4:0] row_bits,

    output map_cfg_t map_cfg,
    output logic busy,
    output logic refused
);

  localparam int WORD_SHIFT = 2;
  localparam int REGION_STRIDE = int'(ADDR_REGION1_BASE_LO) - int'(ADDR_REGION0_BASE_LO);
  localparam int NUM_FOLD = NUM_FOLD_OUT;
  localparam int BASE_LOW_W = 26;
  localparam int BASE_HIGH_W = LINE_ADDR_W - BASE_LOW_W;

  typedef struct packed {
    logic [NUM_REGIONS-1:0] base_low;
    logic [NUM_REGIONS-1:0] base_high;
    logic [NUM_REGIONS-1:0] size;
    logic [NUM_REGIONS-1:0] region_cfg;
    logic [NUM_FOLD-1:0] fold;
  } select_t;

  // Stored fields
  logic [NUM_REGIONS-1:0][BASE_LOW_W-1:0] region_base_low;
  logic [NUM_REGIONS-1:0][BASE_HIGH_W-1:0] region_base_high;
  logic [NUM_REGIONS-1:0][REGION_SIZE_W-1:0] region_size;
  logic [NUM_REGIONS-1:0] region_enable;
  logic [NUM_REGIONS-1:0] region_tiled;
  logic [NUM_REGIONS-1:0][TILE_LOG_W-1:0] region_tile_w;
  logic [NUM_REGIONS-1:0][TILE_LOG_W-1:0] region_tile_h;
  logic [NUM_REGIONS-1:0][PITCH_W-1:0] region_pitch;
  logic [NUM_FOLD-1:0][FOLD_SRC_W-1:0] fold_mask;

  // Address decode
  select_t sel;
  select_t selected;
  logic [NUM_REGIONS-1:0] sel_status;

  // Written word seen through each layout, reserved bits are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  region_base_lo_layout_t write_base_low;
  region_base_hi_layout_t write_base_high;
  region_size_layout_t write_size;
  region_cfg_layout_t write_region_cfg;
  fold_subch_layout_t write_fold;
  /* verilator lint_on UNUSEDSIGNAL */

  // Region checker
  logic [NUM_REGIONS-1:0] check_request;
  logic [NUM_REGIONS-1:0] region_ready;
  logic [NUM_REGIONS-1:0] region_accepted;
  logic [NUM_REGIONS-1:0] region_cfg_err;
  logic [NUM_REGIONS-1:0][RECIP_W-1:0] region_recip;
  logic [NUM_REGIONS-1:0][LINE_ADDR_W-1:0] region_base;
  logic [NUM_REGIONS-1:0][LINE_ADDR_W:0] region_end;

  function automatic logic [15:0] region_address(input logic [15:0] first, input int region);
    return first + 16'(region * REGION_STRIDE);
  endfunction

  // Decode the setup address
  always_comb begin
    for (int r = 0; r < NUM_REGIONS; r++) begin
      sel.base_low[r] = addr == region_address(ADDR_REGION0_BASE_LO, r);
      sel.base_high[r] = addr == region_address(ADDR_REGION0_BASE_HI, r);
      sel.size[r] = addr == region_address(ADDR_REGION0_SIZE, r);
      sel.region_cfg[r] = addr == region_address(ADDR_REGION0_CFG, r);
      sel_status[r] = addr == region_address(ADDR_REGION0_STATUS, r);
    end
    for (int k = 0; k < NUM_FOLD; k++) begin
      sel.fold[k] = addr == ADDR_FOLD_SUBCH + 16'(k << WORD_SHIFT);
    end
  end

  assign hit_static = sel.base_low != '0 || sel.base_high != '0 || sel.size != '0
      || sel.region_cfg != '0 || sel.fold != '0;
  assign hit = hit_static || sel_status != '0;

  // Assemble the addressed word
  always_comb begin
    region_base_lo_layout_t base_low_word;
    region_base_hi_layout_t base_high_word;
    region_size_layout_t size_word;
    region_cfg_layout_t region_cfg_word;
    region_status_layout_t region_status_word;
    fold_subch_layout_t fold_word;

    rdata = '0;
    for (int r = 0; r < NUM_REGIONS; r++) begin
      base_low_word = '0;
      base_low_word.addr = region_base_low[r];
      base_high_word = '0;
      base_high_word.addr = region_base_high[r];
      size_word = '0;
      size_word.lines = region_size[r];
      region_cfg_word = '0;
      region_cfg_word.enable = region_enable[r];
      region_cfg_word.tiled = region_tiled[r];
      region_cfg_word.tile_w_log2 = region_tile_w[r];
      region_cfg_word.tile_h_log2 = region_tile_h[r];
      region_cfg_word.pitch = region_pitch[r];
      region_status_word = '0;
      region_status_word.ready = region_ready[r];
      region_status_word.cfg_err = region_cfg_err[r];
      if (sel.base_low[r]) rdata |= base_low_word;
      if (sel.base_high[r]) rdata |= base_high_word;
      if (sel.size[r]) rdata |= size_word;
      if (sel.region_cfg[r]) rdata |= region_cfg_word;
      if (sel_status[r]) rdata |= region_status_word;
    end
    for (int k = 0; k < NUM_FOLD; k++) begin
      fold_word = '0;
      fold_word.mask = fold_mask[k];
      if (sel.fold[k]) rdata |= fold_word;
    end
  end

  // Hold the decode into the access phase, where the APB address is unchanged
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      selected <= '0;
    end else begin
      selected <= sel;
    end
  end

  // Store the written values
  assign write_base_low = wdata;
  assign write_base_high = wdata;
  assign write_size = wdata;
  assign write_region_cfg = wdata;
  assign write_fold = wdata;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int r = 0; r < NUM_REGIONS; r++) begin
        region_base_low[r] <= RESET_REGION0_BASE_LO_ADDR;
        region_base_high[r] <= RESET_REGION0_BASE_HI_ADDR;
        region_size[r] <= RESET_REGION0_SIZE_LINES;
        region_enable[r] <= RESET_REGION0_CFG_ENABLE;
        region_tiled[r] <= RESET_REGION0_CFG_TILED;
        region_tile_w[r] <= RESET_REGION0_CFG_TILE_W_LOG2;
        region_tile_h[r] <= RESET_REGION0_CFG_TILE_H_LOG2;
        region_pitch[r] <= RESET_REGION0_CFG_PITCH;
      end
      fold_mask[0] <= RESET_FOLD_SUBCH_MASK;
      fold_mask[1] <= RESET_FOLD_BG0_MASK;
      fold_mask[2] <= RESET_FOLD_BG1_MASK;
      fold_mask[3] <= RESET_FOLD_BG2_MASK;
      fold_mask[4] <= RESET_FOLD_BANK0_MASK;
      fold_mask[5] <= RESET_FOLD_BANK1_MASK;
    end else begin
      for (int r = 0; r < NUM_REGIONS; r++) begin
        if (write && selected.base_low[r]) begin
          region_base_low[r] <= write_base_low.addr;
        end
        if (write && selected.base_high[r]) begin
          region_base_high[r] <= write_base_high.addr;
        end
        if (write && selected.size[r]) begin
          region_size[r] <= write_size.lines;
        end
        if (write && selected.region_cfg[r]) begin
          region_enable[r] <= write_region_cfg.enable;
          region_tiled[r]  <= write_region_cfg.tiled;
          region_tile_w[r] <= write_region_cfg.tile_w_log2;
          region_tile_h[r] <= write_region_cfg.tile_h_log2;
          region_pitch[r]  <= write_region_cfg.pitch;
        end
      end
      for (int k = 0; k < NUM_FOLD; k++) begin
        if (write && selected.fold[k]) begin
          fold_mask[k] <= write_fold.mask;
        end
      end
    end
  end

  // Check a region when a lane of its mode is written
  always_comb begin
    for (int r = 0; r < NUM_REGIONS; r++) begin
      check_request[r] = write && selected.region_cfg[r] && (strobe & LANES_REGION0_CFG) != '0;
      region_base[r]   = {region_base_high[r], region_base_low[r]};
    end
  end

  mdc_regs_region_check u_region_check (
      .clk          (clk),
      .rst_n        (rst_n),
      .check_request(check_request),
      .enable       (region_enable),
      .tiled        (region_tiled),
      .base         (region_base),
      .size         (region_size),
      .tile_w_log2  (region_tile_w),
      .tile_h_log2  (region_tile_h),
      .pitch        (region_pitch),
      .ready        (region_ready),
      .accepted     (region_accepted),
      .cfg_err      (region_cfg_err),
      .recip        (region_recip),
      .busy         (busy),
      .refused      (refused)
  );

  // Register each region end for the mapper compare
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      region_end <= '0;
    end else begin
      for (int r = 0; r < NUM_REGIONS; r++) begin
        region_end[r] <= (LINE_ADDR_W + 1)'(region_base[r]) + (LINE_ADDR_W + 1)'(region_size[r]);
      end
    end
  end

  // Drive the mapping configuration
  always_comb begin
    for (int r = 0; r < NUM_REGIONS; r++) begin
      map_cfg.region[r].enable = region_enable[r] && region_accepted[r] && region_ready[r];
      map_cfg.region[r].tiled = region_tiled[r];
      map_cfg.region[r].base = region_base[r];
      map_cfg.region[r].size = region_size[r];
      map_cfg.region[r].tile_w_log2 = region_tile_w[r];
      map_cfg.region[r].tile_h_log2 = region_tile_h[r];
      map_cfg.region[r].pitch = region_pitch[r];
      map_cfg.region[r].recip = region_recip[r];
    end
    map_cfg.region_end = region_end;
    map_cfg.fold_mask  = fold_mask;
    map_cfg.two_ranks  = two_ranks;
    map_cfg.row_bits   = row_bits;
  end

endmodule
