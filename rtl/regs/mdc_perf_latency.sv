// Read latency of one port

module mdc_perf_latency
  import mdc_pkg::*;
#(
    parameter int OUTSTANDING_W = 7
) (
    input logic clk,
    input logic rst_n,
    input logic ar_fire,
    input logic r_fire,
    input logic r_last,
    input logic count,
    input logic clear,
    input logic snapshot,
    output logic [OUTSTANDING_W-1:0] sum_inc,
    output logic [PERF_LAT_W-1:0] max_snap
);

  // Stamps one bit wider than the result, so saturation is exact below twice the range
  localparam int STAMP_W = PERF_LAT_W + 1;
  localparam int FIFO_DEPTH = 64;
  localparam int FIFO_IDX_W = 6;

  logic first_q;
  logic first_fire;
  logic [OUTSTANDING_W-1:0] outstanding_q;
  logic [STAMP_W-1:0] now_q;
  logic [FIFO_DEPTH-1:0][STAMP_W-1:0] stamp_q;
  logic [FIFO_IDX_W-1:0] head_q;
  logic [FIFO_IDX_W-1:0] tail_q;
  logic latency_valid_q;
  logic [STAMP_W-1:0] latency_q;
  logic [PERF_LAT_W-1:0] max_q;

  assign first_fire = r_fire && first_q;

  // Count cycles for the stamps
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  // Track first beats and outstanding bursts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_q <= 1'b1;
      outstanding_q <= '0;
    end else begin
      if (r_fire) begin
        first_q <= r_last;
      end
      outstanding_q <= sum_inc;
    end
  end

  assign sum_inc = outstanding_q + OUTSTANDING_W'(ar_fire) - OUTSTANDING_W'(first_fire);

  // Queue the acceptance time of every burst
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stamp_q <= '0;
      head_q  <= '0;
      tail_q  <= '0;
    end else begin
      if (ar_fire) begin
        stamp_q[tail_q] <= now_q;
        tail_q <= tail_q + 1'b1;
      end
      if (first_fire) begin
        head_q <= head_q + 1'b1;
      end
    end
  end

  // Measure a burst at its first beat, then keep the largest
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      latency_valid_q <= 1'b0;
      latency_q <= '0;
      max_q <= '0;
    end else begin
      latency_valid_q <= first_fire && count;
      latency_q <= now_q - stamp_q[head_q];
      if (clear) begin
        max_q <= '0;
      end else if (latency_valid_q) begin
        if (latency_q[STAMP_W-1]) begin
          max_q <= '1;
        end else if (latency_q[PERF_LAT_W-1:0] > max_q) begin
          max_q <= latency_q[PERF_LAT_W-1:0];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      max_snap <= '0;
    end else if (snapshot) begin
      max_snap <= max_q;
    end
  end

endmodule
