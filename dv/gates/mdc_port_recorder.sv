// Port trace of the top

`include "mdc_top_ports.svh"

module mdc_port_recorder;

  localparam int TRACE_W = 4096;

  int trace_file;
  logic [TRACE_W-1:0] inputs;
  logic [TRACE_W-1:0] outputs;
  logic [TRACE_W-1:0] last_inputs;
  logic [TRACE_W-1:0] last_outputs;
  longint samples;

  // Open the trace named by +trace=FILE, or stay idle
  initial begin
    string path;
    trace_file = 0;
    samples = 0;
    if ($value$plusargs("trace=%s", path)) begin
      trace_file = $fopen(path, "w");
      if (trace_file == 0) begin
        $fatal(1, "recorder: cannot open %s", path);
      end
      $display("recorder: writing the port trace to %s", path);
    end
  end

  // Sample every port at each rising edge, as the registers see them; repeat a line as '='
  always @(posedge mdc_top.clk) begin
    if (trace_file != 0) begin
      inputs  = `MDC_TOP_INPUTS(mdc_top);
      outputs = `MDC_TOP_OUTPUTS(mdc_top);
      if (samples > 0 && inputs === last_inputs && outputs === last_outputs) begin
        $fwrite(trace_file, "=\n");
      end else begin
        $fwrite(trace_file, "%b %b\n", `MDC_TOP_INPUTS(mdc_top), `MDC_TOP_OUTPUTS(mdc_top));
      end
      last_inputs  = inputs;
      last_outputs = outputs;
      samples++;
    end
  end

  final begin
    if (trace_file != 0) begin
      $display("recorder: %0d rising edges written", samples);
      $fclose(trace_file);
    end
  end

endmodule

bind mdc_top mdc_port_recorder u_port_recorder ();
