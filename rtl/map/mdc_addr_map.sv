// Address mapper

module mdc_addr_map
  import mdc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // The row count is used by the port's capacity check, not here.
    /* verilator lint_off UNUSEDSIGNAL */
    input map_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    mdc_map_if.mapper map
);

  localparam int TAG_W = map.TAG_W;
  localparam int RECIP_PART_W = 4;
  localparam int RECIP_PARTS = (RECIP_W + RECIP_PART_W - 1) / RECIP_PART_W;
  localparam int OFFSET_HALF_W = REGION_SIZE_W / 2;
  localparam int PRODUCT_PART_W = OFFSET_HALF_W + RECIP_PART_W;
  localparam int PRODUCT_W = REGION_SIZE_W + RECIP_W;
  localparam int TILES_SPLIT = 6;
  localparam int TILE_SHIFT_W = TILE_LOG_W + 1;
  localparam int INTRA_W = (1 << TILE_LOG_W) - 1;
  localparam int Y_LOW_W = IDX_COL_LSB;
  localparam int LINE_LOW_W = LINE_ADDR_W / 2;
  localparam int LINE_HIGH_W = LINE_ADDR_W - LINE_LOW_W;

  // Stage valids and the output register
  logic advance;
  logic s0_valid;
  logic s1_valid;
  logic s2_valid;
  logic s3_valid;
  logic s4_valid;
  logic s5_valid;
  logic rsp_valid_q;

  // Request register and local region bounds
  logic [TAG_W-1:0] s0_tag;
  logic [LINE_ADDR_W-1:0] s0_line;
  logic [NUM_REGIONS-1:0] bound_enable_q;
  logic [NUM_REGIONS-1:0][LINE_ADDR_W-1:0] bound_base_q;
  logic [NUM_REGIONS-1:0][LINE_ADDR_W:0] bound_end_q;

  // Region match stage
  logic [LINE_LOW_W-1:0] line_low;
  logic [LINE_HIGH_W-1:0] line_high;
  logic [NUM_REGIONS-1:0][REGION_SIZE_W-1:0] region_offset;
  logic [NUM_REGIONS-1:0] region_hit;
  logic [NUM_REGIONS-1:0] match_first;
  logic match_tiled;
  logic [REGION_SIZE_W-1:0] match_offset;
  logic [RECIP_W-1:0] match_recip;
  logic [REGION_W-1:0] match_region;
  logic [TAG_W-1:0] s1_tag;
  logic [LINE_ADDR_W-1:0] s1_line;
  logic [REGION_W-1:0] s1_region;
  logic s1_tiled;
  logic [REGION_SIZE_W-1:0] s1_offset;
  logic [RECIP_W-1:0] s1_recip;

  // Reciprocal multiply stages, giving the frame row
  // The low product bits are the fraction and are dropped.
  logic [RECIP_PARTS*RECIP_PART_W-1:0] recip_parts;
  logic [PRODUCT_W-1:0] product_sum;
  logic [REGION_SIZE_W-1:0] frame_y;
  logic [TAG_W-1:0] s2_tag;
  logic [LINE_ADDR_W-1:0] s2_line;
  logic [REGION_W-1:0] s2_region;
  logic s2_tiled;
  logic [PITCH_W-1:0] s2_offset_low;
  logic [1:0][RECIP_PARTS-1:0][PRODUCT_PART_W-1:0] s2_product;
  logic [PITCH_W-1:0] s2_pitch;
  logic [TILE_LOG_W-1:0] s2_tile_w;
  logic [TILE_LOG_W-1:0] s2_tile_h;
  logic [TAG_W-1:0] s3_tag;
  logic [LINE_ADDR_W-1:0] s3_line;
  logic [REGION_W-1:0] s3_region;
  logic s3_tiled;
  logic [PITCH_W-1:0] s3_offset_tiles;
  logic [PITCH_W-1:0] s3_tile_x_mask;
  logic [INTRA_W-1:0] s3_x_in_tile;
  logic [PITCH_W-1:0] s3_frame_y_low;
  logic [REGION_SIZE_W-1:0] s3_tile_y;
  logic [PITCH_W-1:0] s3_tiles_per_row;
  logic [TILE_LOG_W-1:0] s3_tile_w;
  logic [TILE_LOG_W-1:0] s3_tile_h;

  // Frame column stage, with the first tile of the tile row
  logic [PITCH_W-1:0] y_times_tiles;
  logic [TAG_W-1:0] s4_tag;
  logic [LINE_ADDR_W-1:0] s4_line;
  logic [REGION_W-1:0] s4_region;
  logic s4_tiled;
  logic [PITCH_W-1:0] s4_tile_x;
  logic [INTRA_W-1:0] s4_x_in_tile;
  logic [REGION_SIZE_W-1:0] s4_row_tiles_low;
  logic [REGION_SIZE_W-TILES_SPLIT-1:0] s4_row_tiles_high;
  logic [INTRA_W-1:0] s4_y_in_tile;
  logic [TILE_LOG_W-1:0] s4_tile_w;
  logic [TILE_LOG_W-1:0] s4_tile_h;
  logic [LINE_ADDR_W-1:0] s4_base_tiles;

  // Tile number stage, with the region base added
  logic [TAG_W-1:0] s5_tag;
  logic [LINE_ADDR_W-1:0] s5_line;
  logic [REGION_W-1:0] s5_region;
  logic s5_tiled;
  logic [LINE_ADDR_W-1:0] s5_tile;
  logic [INTRA_W-1:0] s5_y_in_tile;
  logic [INTRA_W-1:0] s5_x_in_tile;
  logic [TILE_LOG_W-1:0] s5_tile_w;
  logic [TILE_LOG_W-1:0] s5_tile_h;

  // Placement, field cut and fold stage
  logic [TILE_SHIFT_W-1:0] tile_shift;
  logic [TILE_SHIFT_W-1:0] split;
  logic [LINE_ADDR_W-1:0] tile_high;
  logic [LINE_ADDR_W-1:0] tile_low;
  logic [LINE_ADDR_W-1:0] placed;
  // Index bits above the largest row are beyond the capacity, which the port refuses.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LINE_ADDR_W-1:0] line_index;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [RANK_W-1:0] cut_rank;
  logic [ROW_W-1:0] cut_row;
  logic [FOLD_SRC_W-1:0] fold_source;
  logic [NUM_FOLD_OUT-1:0] fold_bit;
  dram_loc_t mapped;
  logic [TAG_W-1:0] rsp_tag_q;
  dram_loc_t rsp_loc_q;
  logic rsp_tiled_q;
  logic [REGION_W-1:0] rsp_region_q;

  // Stall the whole pipeline on a held response
  assign advance = !(rsp_valid_q && !map.rsp_ready);
  assign map.req_ready = advance;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s0_valid <= 1'b0;
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
      s3_valid <= 1'b0;
      s4_valid <= 1'b0;
      s5_valid <= 1'b0;
      rsp_valid_q <= 1'b0;
    end else if (advance) begin
      s0_valid <= map.req_valid;
      s1_valid <= s0_valid;
      s2_valid <= s1_valid;
      s3_valid <= s2_valid;
      s4_valid <= s3_valid;
      s5_valid <= s4_valid;
      rsp_valid_q <= s5_valid;
    end
  end

  // Register the request
  // The port's address comes from a mux behind its queues and the AR input, and the region compare
  // is too deep to follow it in the same cycle.
  always_ff @(posedge clk) begin
    if (advance) begin
      s0_tag  <= map.req_tag;
      s0_line <= map.req_addr;
    end
  end

  // Copy the region bounds next to the compare
  // The register block drives every mapper from one set of registers, and its long wires would
  // otherwise start the region compare late. Region settings change only while the region is
  // disabled and being checked, which takes far longer than the copy's one cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bound_enable_q <= '0;
    end else begin
      for (int r = 0; r < NUM_REGIONS; r++) begin
        bound_enable_q[r] <= cfg.region[r].enable;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int r = 0; r < NUM_REGIONS; r++) begin
      bound_base_q[r] <= cfg.region[r].base;
      bound_end_q[r]  <= cfg.region_end[r];
    end
  end

  // Compare the line with every region
  // Every compare and difference is split into halves, with the upper half of the offset formed
  // for both borrows. Synthesis of the whole block built the full-width operators as ripple
  // chains, which missed the clock here although the mapper alone met it.
  assign line_low  = s0_line[LINE_LOW_W-1:0];
  assign line_high = s0_line[LINE_ADDR_W-1:LINE_LOW_W];

  always_comb begin
    for (int r = 0; r < NUM_REGIONS; r++) begin
      logic [LINE_LOW_W-1:0] base_low;
      logic [LINE_HIGH_W-1:0] base_high;
      logic [LINE_LOW_W-1:0] end_low;
      logic [LINE_HIGH_W:0] end_high;
      logic from_base;
      logic before_end;
      logic [OFFSET_HALF_W:0] offset_low;
      logic [REGION_SIZE_W-OFFSET_HALF_W-1:0] offset_high;
      logic [REGION_SIZE_W-OFFSET_HALF_W-1:0] offset_high_borrow;
      base_low = bound_base_q[r][LINE_LOW_W-1:0];
      base_high = bound_base_q[r][LINE_ADDR_W-1:LINE_LOW_W];
      end_low = bound_end_q[r][LINE_LOW_W-1:0];
      end_high = bound_end_q[r][LINE_ADDR_W:LINE_LOW_W];
      from_base = line_high > base_high || (line_high == base_high && line_low >= base_low);
      before_end = {1'b0, line_high} < end_high
          || ({1'b0, line_high} == end_high && line_low < end_low);
      region_hit[r] = bound_enable_q[r] && from_base && before_end;

      // Take the offset modulo the region size, which is exact for the region that matches
      offset_low = {1'b0, s0_line[OFFSET_HALF_W-1:0]} - {1'b0, bound_base_q[r][OFFSET_HALF_W-1:0]};
      offset_high = s0_line[REGION_SIZE_W-1:OFFSET_HALF_W]
          - bound_base_q[r][REGION_SIZE_W-1:OFFSET_HALF_W];
      offset_high_borrow = s0_line[REGION_SIZE_W-1:OFFSET_HALF_W]
          + ~bound_base_q[r][REGION_SIZE_W-1:OFFSET_HALF_W];
      region_offset[r][OFFSET_HALF_W-1:0] = offset_low[OFFSET_HALF_W-1:0];
      region_offset[r][REGION_SIZE_W-1:OFFSET_HALF_W] = offset_low[OFFSET_HALF_W]
          ? offset_high_borrow : offset_high;
    end
  end

  // Pick the lowest matching region as one-hot and as a number
  always_comb begin
    logic lower_hit;
    lower_hit = 1'b0;
    match_region = '0;
    match_tiled = 1'b0;
    match_offset = '0;
    match_recip = '0;
    for (int r = 0; r < NUM_REGIONS; r++) begin
      match_first[r] = region_hit[r] && !lower_hit;
      lower_hit = lower_hit || region_hit[r];
      match_region |= match_first[r] ? REGION_W'(r) : '0;
      match_tiled |= match_first[r] && cfg.region[r].tiled;
      match_offset |= {REGION_SIZE_W{match_first[r]}} & region_offset[r];
      match_recip |= {RECIP_W{match_first[r]}} & cfg.region[r].recip;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      s1_tag <= s0_tag;
      s1_line <= s0_line;
      s1_region <= match_region;
      s1_tiled <= match_tiled;
      s1_offset <= match_offset;
      s1_recip <= match_recip;
    end
  end

  // Multiply the offset by the reciprocal in narrow parts
  // Parts of four by thirteen bits keep each product's tree and carry chain short enough for one
  // cycle, and the next stage adds them. The region's settings are picked once and carried down the pipeline, so no later stage
  // selects them ahead of its arithmetic.
  assign recip_parts = (RECIP_PARTS * RECIP_PART_W)'(s1_recip);

  always_ff @(posedge clk) begin
    if (advance) begin
      s2_tag <= s1_tag;
      s2_line <= s1_line;
      s2_region <= s1_region;
      s2_tiled <= s1_tiled;
      s2_offset_low <= s1_offset[PITCH_W-1:0];
      for (int half = 0; half < 2; half++) begin
        for (int part = 0; part < RECIP_PARTS; part++) begin
          s2_product[half][part] <= PRODUCT_PART_W'(s1_offset[half*OFFSET_HALF_W+:OFFSET_HALF_W])
              * PRODUCT_PART_W'(recip_parts[part*RECIP_PART_W+:RECIP_PART_W]);
        end
      end
      s2_pitch <= cfg.region[s1_region].pitch;
      s2_tile_w <= cfg.region[s1_region].tile_w_log2;
      s2_tile_h <= cfg.region[s1_region].tile_h_log2;
    end
  end

  // Add the parts and keep the frame row and the tile row
  always_comb begin
    product_sum = '0;
    for (int half = 0; half < 2; half++) begin
      for (int part = 0; part < RECIP_PARTS; part++) begin
        product_sum += PRODUCT_W'(s2_product[half][part])
            << (half * OFFSET_HALF_W + part * RECIP_PART_W);
      end
    end
  end

  assign frame_y = product_sum[RECIP_SHIFT+:REGION_SIZE_W];

  always_ff @(posedge clk) begin
    if (advance) begin
      s3_tag <= s2_tag;
      s3_line <= s2_line;
      s3_region <= s2_region;
      s3_tiled <= s2_tiled;
      s3_offset_tiles <= s2_offset_low >> s2_tile_w;
      s3_tile_x_mask <= {PITCH_W{1'b1}} >> s2_tile_w;
      s3_x_in_tile <= s2_offset_low[INTRA_W-1:0] & ~({INTRA_W{1'b1}} << s2_tile_w);
      s3_frame_y_low <= frame_y[PITCH_W-1:0];
      s3_tile_y <= frame_y >> s2_tile_h;
      s3_tiles_per_row <= s2_pitch >> s2_tile_w;
      s3_tile_w <= s2_tile_w;
      s3_tile_h <= s2_tile_h;
    end
  end

  // Recover the tile column from the low bits only, because x is below the pitch
  // The pitch is a multiple of the tile width, so y times the pitch has no bits below the tile
  // width. The tile column is then the offset's tile count less y times the tiles per row, cut to
  // the width of a tile count, and the column inside the tile is the offset's own low bits.
  assign y_times_tiles = s3_frame_y_low * s3_tiles_per_row;

  always_ff @(posedge clk) begin
    if (advance) begin
      s4_tag <= s3_tag;
      s4_line <= s3_line;
      s4_region <= s3_region;
      s4_tiled <= s3_tiled;
      s4_tile_x <= (s3_offset_tiles - y_times_tiles) & s3_tile_x_mask;
      s4_x_in_tile <= s3_x_in_tile;
      s4_row_tiles_low <= REGION_SIZE_W'(s3_tile_y
          * REGION_SIZE_W'(s3_tiles_per_row[TILES_SPLIT-1:0]));
      s4_row_tiles_high <= (REGION_SIZE_W - TILES_SPLIT)'(s3_tile_y
          * REGION_SIZE_W'(s3_tiles_per_row[PITCH_W-1:TILES_SPLIT]));
      s4_y_in_tile <= s3_frame_y_low[INTRA_W-1:0] & ~({INTRA_W{1'b1}} << s3_tile_h);
      s4_tile_w <= s3_tile_w;
      s4_tile_h <= s3_tile_h;
      s4_base_tiles <= cfg.region[s3_region].base >> (TILE_SHIFT_W'(s3_tile_w) + TILE_SHIFT_W'(s3_tile_h));
    end
  end

  // Add the tile row's two parts, the tile column and the region base in one sum
  // The base is a multiple of the placed tile block, so its shifted copy leaves the tile bits below
  // the block boundary untouched. The tile row's first tile is below the region's line count, so
  // its parts need no cut to the region width.
  always_ff @(posedge clk) begin
    if (advance) begin
      s5_tag <= s4_tag;
      s5_line <= s4_line;
      s5_region <= s4_region;
      s5_tiled <= s4_tiled;
      s5_tile <= LINE_ADDR_W'(s4_row_tiles_low) + (LINE_ADDR_W'(s4_row_tiles_high) << TILES_SPLIT)
          + LINE_ADDR_W'(s4_tile_x) + s4_base_tiles;
      s5_y_in_tile <= s4_y_in_tile;
      s5_x_in_tile <= s4_x_in_tile;
      s5_tile_w <= s4_tile_w;
      s5_tile_h <= s4_tile_h;
    end
  end

  // Find the top of the placed block
  assign tile_shift = TILE_SHIFT_W'(s5_tile_w) + TILE_SHIFT_W'(s5_tile_h);

  always_comb begin
    if (s5_tile_h > TILE_LOG_W'(Y_LOW_W)) begin
      split = tile_shift;
    end else if (s5_tile_w != '0) begin
      split = TILE_SHIFT_W'(Y_LOW_W) + TILE_SHIFT_W'(s5_tile_w);
    end else begin
      split = TILE_SHIFT_W'(s5_tile_h);
    end
  end

  // Place y, x and the tile number
  always_comb begin
    tile_high = (s5_tile << tile_shift) & ({LINE_ADDR_W{1'b1}} << split);
    tile_low  = '0;
    if (s5_tile_w != '0 && s5_tile_h < TILE_LOG_W'(Y_LOW_W)) begin
      tile_low = (s5_tile << s5_tile_h) & LINE_ADDR_W'({Y_LOW_W{1'b1}}) & ({LINE_ADDR_W{1'b1}} << s5_tile_h);
    end
    placed = tile_high | tile_low | LINE_ADDR_W'(s5_y_in_tile[Y_LOW_W-1:0])
        | (LINE_ADDR_W'(s5_x_in_tile) << Y_LOW_W)
        | (LINE_ADDR_W'(s5_y_in_tile >> Y_LOW_W) << (TILE_SHIFT_W'(Y_LOW_W) + TILE_SHIFT_W'(s5_tile_w)));
  end

  assign line_index = s5_tiled ? placed : s5_line;

  // Cut the line index into fields
  always_comb begin
    if (cfg.two_ranks) begin
      cut_rank = line_index[IDX_RANK_LSB+:RANK_W];
      cut_row  = line_index[IDX_RANK_LSB+RANK_W+:ROW_W];
    end else begin
      cut_rank = '0;
      cut_row  = line_index[IDX_RANK_LSB+:ROW_W];
    end
  end

  // Fold rank and row into subch, bank group and bank
  assign fold_source = {cut_rank, cut_row};

  always_comb begin
    for (int k = 0; k < NUM_FOLD_OUT; k++) begin
      fold_bit[k] = ^(cfg.fold_mask[k] & fold_source);
    end
  end

  always_comb begin
    mapped.subch = line_index[IDX_SUBCH_LSB+:SUBCH_SEL_W] ^ fold_bit[0+:SUBCH_SEL_W];
    mapped.bg = line_index[IDX_BG_LSB+:BG_W] ^ fold_bit[SUBCH_SEL_W+:BG_W];
    mapped.bank = line_index[IDX_BANK_LSB+:BANK_W] ^ fold_bit[SUBCH_SEL_W+BG_W+:BANK_W];
    mapped.col = line_index[IDX_COL_LSB+:COL_W];
    mapped.rank = cut_rank;
    mapped.row = cut_row;
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      rsp_tag_q <= s5_tag;
      rsp_loc_q <= mapped;
      rsp_tiled_q <= s5_tiled;
      rsp_region_q <= s5_region;
    end
  end

  assign map.rsp_valid = rsp_valid_q;
  assign map.rsp_tag = rsp_tag_q;
  assign map.rsp_loc = rsp_loc_q;
  assign map.rsp_tiled = rsp_tiled_q;
  assign map.rsp_region = rsp_region_q;

endmodule
