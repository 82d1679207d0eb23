// Region check and pitch reciprocal

module mdc_regs_region_check
  import mdc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Region settings as written
    input logic [NUM_REGIONS-1:0] check_request,
    input logic [NUM_REGIONS-1:0] enable,
    input logic [NUM_REGIONS-1:0] tiled,
    input logic [NUM_REGIONS-1:0][LINE_ADDR_W-1:0] base,
    input logic [NUM_REGIONS-1:0][REGION_SIZE_W-1:0] size,
    input logic [NUM_REGIONS-1:0][TILE_LOG_W-1:0] tile_w_log2,
    input logic [NUM_REGIONS-1:0][TILE_LOG_W-1:0] tile_h_log2,
    input logic [NUM_REGIONS-1:0][PITCH_W-1:0] pitch,

    // Verdicts
    output logic [NUM_REGIONS-1:0] ready,
    output logic [NUM_REGIONS-1:0] accepted,
    output logic [NUM_REGIONS-1:0] cfg_err,
    output logic [NUM_REGIONS-1:0][RECIP_W-1:0] recip,
    output logic busy,
    output logic refused
);

  localparam int TILE_SHIFT_W = TILE_LOG_W + 1;
  localparam int COUNT_W = $clog2(RECIP_W);
  localparam int Y_LOW_W = IDX_COL_LSB;
  localparam int SPLIT_MAX = TILE_POS_W;

  typedef enum logic [1:0] {
    CHECK_IDLE,
    CHECK_RULES,
    CHECK_DIVIDE,
    CHECK_FINISH
  } check_state_e;

  check_state_e state;
  logic [NUM_REGIONS-1:0] pending;
  logic [REGION_W-1:0] current;
  logic [REGION_W-1:0] next_region;
  logic picking;
  logic passed;
  logic [COUNT_W-1:0] count;
  logic [RECIP_W-1:0] recip_dividend;
  logic [PITCH_W-1:0] recip_remainder;
  logic [REGION_SIZE_W-1:0] rows_dividend;
  logic [PITCH_W-1:0] rows_remainder;

  // Settings of the region under check
  logic [SPLIT_MAX-1:0] check_base_low;
  logic [REGION_SIZE_W-1:0] check_size;
  logic [TILE_LOG_W-1:0] check_tile_w;
  logic [TILE_LOG_W-1:0] check_tile_h;
  logic [PITCH_W-1:0] check_pitch;
  logic [TILE_SHIFT_W-1:0] tile_shift;
  logic [TILE_SHIFT_W-1:0] split;
  logic [SPLIT_MAX-1:0] split_mask;
  logic [PITCH_W-1:0] tile_w_mask;
  logic [REGION_SIZE_W-1:0] tile_h_mask;
  logic tiled_ok;

  // Divider steps
  logic [PITCH_W:0] recip_shifted;
  logic recip_fits;
  logic [PITCH_W-1:0] recip_step;
  logic [PITCH_W:0] rows_shifted;
  logic rows_fits;
  logic [PITCH_W-1:0] rows_step;

  // Pick the lowest pending region
  assign picking = state == CHECK_IDLE && pending != '0;

  always_comb begin
    next_region = '0;
    for (int r = NUM_REGIONS - 1; r >= 0; r--) begin
      if (pending[r]) begin
        next_region = REGION_W'(r);
      end
    end
  end

  assign check_base_low = base[current][SPLIT_MAX-1:0];
  assign check_size = size[current];
  assign check_tile_w = tile_w_log2[current];
  assign check_tile_h = tile_h_log2[current];
  assign check_pitch = pitch[current];

  // Find the placed tile block, as the mapper does
  assign tile_shift = TILE_SHIFT_W'(check_tile_w) + TILE_SHIFT_W'(check_tile_h);

  always_comb begin
    if (check_tile_h > TILE_LOG_W'(Y_LOW_W)) begin
      split = tile_shift;
    end else if (check_tile_w != '0) begin
      split = TILE_SHIFT_W'(Y_LOW_W) + TILE_SHIFT_W'(check_tile_w);
    end else begin
      split = TILE_SHIFT_W'(check_tile_h);
    end
  end

  assign split_mask  = ~({SPLIT_MAX{1'b1}} << split);
  assign tile_w_mask = ~({PITCH_W{1'b1}} << check_tile_w);
  assign tile_h_mask = ~({REGION_SIZE_W{1'b1}} << check_tile_h);

  // Apply the tiled rules that need no division
  always_comb begin
    tiled_ok = 1'b1;
    if (check_pitch == '0) tiled_ok = 1'b0;
    if (tile_shift > TILE_SHIFT_W'(SPLIT_MAX)) tiled_ok = 1'b0;
    if ((check_pitch & tile_w_mask) != '0) tiled_ok = 1'b0;
    if ((check_size & tile_h_mask) != '0) tiled_ok = 1'b0;
    if ((check_base_low & split_mask) != '0) tiled_ok = 1'b0;
    if ((check_size[SPLIT_MAX-1:0] & split_mask) != '0) tiled_ok = 1'b0;
  end

  // Shift in one dividend bit per lane and subtract the pitch where it fits
  assign recip_shifted = {recip_remainder, recip_dividend[RECIP_W-1]};
  assign recip_fits = recip_shifted >= {1'b0, check_pitch};
  assign recip_step = recip_fits ? PITCH_W'(recip_shifted - {1'b0, check_pitch})
      : PITCH_W'(recip_shifted);
  assign rows_shifted = {rows_remainder, rows_dividend[REGION_SIZE_W-1]};
  assign rows_fits = rows_shifted >= {1'b0, check_pitch};
  assign rows_step = rows_fits ? PITCH_W'(rows_shifted - {1'b0, check_pitch})
      : PITCH_W'(rows_shifted);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= CHECK_IDLE;
      pending <= '0;
      current <= '0;
      passed <= 1'b0;
      count <= '0;
      recip_dividend <= '0;
      recip_remainder <= '0;
      rows_dividend <= '0;
      rows_remainder <= '0;
      ready <= '1;
      accepted <= '0;
      cfg_err <= '0;
      recip <= '0;
      refused <= 1'b0;
    end else begin
      refused <= 1'b0;

      unique case (state)
        CHECK_IDLE: begin
          if (picking) begin
            current <= next_region;
            pending[next_region] <= 1'b0;
            state <= CHECK_RULES;
          end
        end

        CHECK_RULES: begin
          if (!enable[current] || (check_size != '0 && !tiled[current])) begin
            passed <= 1'b1;
            state  <= CHECK_FINISH;
          end else if (check_size == '0 || !tiled_ok) begin
            passed <= 1'b0;
            state  <= CHECK_FINISH;
          end else begin
            recip_dividend <= RECIP_W'(1) << RECIP_SHIFT;
            recip_remainder <= '0;
            rows_dividend <= check_size >> check_tile_h;
            rows_remainder <= '0;
            count <= COUNT_W'(RECIP_W - 1);
            state <= CHECK_DIVIDE;
          end
        end

        // Divide 2^37 and the tile rows by the pitch side by side
        // Quotient bits replace the dividend bits from the bottom. The row
        // lane is shorter and starts once the count reaches its width.
        CHECK_DIVIDE: begin
          recip_dividend  <= {recip_dividend[RECIP_W-2:0], recip_fits};
          recip_remainder <= recip_step;
          if (count < COUNT_W'(REGION_SIZE_W)) begin
            rows_dividend  <= {rows_dividend[REGION_SIZE_W-2:0], rows_fits};
            rows_remainder <= rows_step;
          end
          count <= count - 1'b1;
          if (count == '0) begin
            passed <= rows_step == '0;
            state  <= CHECK_FINISH;
          end
        end

        // Drop the verdict if the region was written again meanwhile
        CHECK_FINISH: begin
          if (!pending[current]) begin
            ready[current] <= 1'b1;
            accepted[current] <= passed;
            cfg_err[current] <= !passed;
            refused <= !passed && !check_request[current];
          end
          if (tiled[current]) begin
            recip[current] <= recip_dividend + RECIP_W'(recip_remainder != '0);
          end
          state <= CHECK_IDLE;
        end

      endcase

      // Queue a check on every write to a region
      // A write in the cycle its region is picked is seen by the check, so it
      // queues nothing more.
      for (int r = 0; r < NUM_REGIONS; r++) begin
        if (check_request[r]) begin
          pending[r] <= !(picking && next_region == REGION_W'(r));
          ready[r] <= 1'b0;
          accepted[r] <= 1'b0;
          cfg_err[r] <= 1'b0;
        end
      end
    end
  end

  assign busy = state != CHECK_IDLE || pending != '0;

endmodule
