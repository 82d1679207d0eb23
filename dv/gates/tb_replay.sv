// Replay of a port trace on the netlist

`include "mdc_top_ports.svh"

module tb_replay;

  import mdc_pkg::*;

  localparam int AXI_ID_W = 8;
  localparam int PERIOD_PS = 1666;
  localparam int TRACE_W = 4096;
  localparam int MAX_REPORTS = 10;
  localparam int RESET_EDGES = 3;

  logic clk;
  logic rst_n;

  `include "tb_top_signals.svh"

  int trace_file;
  string line;
  logic [TRACE_W-1:0] inputs;
  logic [TRACE_W-1:0] expected;
  logic [TRACE_W-1:0] actual;
  longint edges;
  longint known_edges;
  longint skipped_edges;
  int reset_edges;
  int mismatches;

  mdc_top dut (.*);

  // Report where a sample differs, lowest output bit first
  task automatic report_mismatch();
    int shown;
    shown = 0;
    for (int bit_index = 0; bit_index < TRACE_W && shown < 4; bit_index++) begin
      if (!$isunknown(expected[bit_index]) && actual[bit_index] !== expected[bit_index]) begin
        $error("replay: edge %0d, output bit %0d (from the last output) is %b, expected %b", edges,
               bit_index, actual[bit_index], expected[bit_index]);
        shown++;
      end
    end
  endtask

  initial begin
    string path;
    clk = 1'b0;
    edges = 0;
    known_edges = 0;
    skipped_edges = 0;
    reset_edges = 0;
    mismatches = 0;
    inputs = '0;
    expected = 'x;
    if (!$value$plusargs("trace=%s", path)) begin
      $fatal(1, "replay: no +trace=FILE");
    end
    trace_file = $fopen(path, "r");
    if (trace_file == 0) begin
      $fatal(1, "replay: cannot open %s", path);
    end
    $display("replay: reading %s", path);

    while ($fgets(
        line, trace_file
    ) != 0) begin
      // Apply the sampled inputs half a cycle before the edge
      if (line != "=\n") begin
        if ($sscanf(line, "%b %b", inputs, expected) != 2) begin
          $fatal(1, "replay: unreadable line %0d", edges + 1);
        end
      end
      `MDC_TOP_INPUTS(tb_replay) = inputs;

      // Compare every output that the trace knows, just before the edge, once the first reset
      // has reached the registers. Before that the RTL can read an unknown as 0 where the
      // netlist keeps it unknown.
      #(PERIOD_PS * 1ps / 4);
      if (reset_edges < RESET_EDGES) begin
        skipped_edges++;
      end else begin
        actual = `MDC_TOP_OUTPUTS(tb_replay);
        if ((actual ==? expected) !== 1'b1) begin
          mismatches++;
          if (mismatches <= MAX_REPORTS) begin
            report_mismatch();
          end
        end
        if (!$isunknown(expected)) begin
          known_edges++;
        end
      end
      if (rst_n === 1'b0) begin
        reset_edges++;
      end

      // Clock the netlist
      #(PERIOD_PS * 1ps / 4);
      clk = 1'b1;
      edges++;
      if (edges % 1000 == 0) begin
        $display("replay: %0d edges, %0d mismatches", edges, mismatches);
      end
      #(PERIOD_PS * 1ps / 2);
      clk = 1'b0;
    end

    $display(
        "replay: %0d edges replayed, %0d before the first reset not compared, %0d with every output known in the trace, %0d mismatches",
        edges, skipped_edges, known_edges, mismatches);
    if (edges == 0) begin
      $error("replay: FAIL, empty trace");
    end else if (mismatches != 0) begin
      $error("replay: FAIL");
    end else begin
      $display("replay: PASS");
    end
    $finish;
  end

endmodule
