// Sub-channel admission arbiter

module mdc_admit
  import mdc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // Only the port weights are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input sched_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    mdc_admit_if.dst port0,
    mdc_admit_if.dst port1,
    mdc_admit_if.dst port2,
    mdc_admit_if.dst port3,
    mdc_admit_if.dst scrub,
    mdc_qadmit_if.admit queue
);

  localparam int SOURCE_W = $clog2(NUM_SOURCES);

  typedef logic [NUM_SOURCES-1:0] source_mask_t;

  logic [NUM_SOURCES-1:0] offer_valid;
  line_req_t [NUM_SOURCES-1:0] offer_line;
  logic [NUM_SOURCES-1:0][LINE_W-1:0] offer_wdata;
  logic [NUM_SOURCES-1:0][LINE_MASK_W-1:0] offer_wmask;
  logic [NUM_SOURCES-1:0][ADMIT_AGE_W-1:0] offer_age;

  source_mask_t eligible;
  source_mask_t starved_req;
  source_mask_t urgent_req;
  source_mask_t port_req;
  source_mask_t grant;
  source_mask_t [NUM_SOURCES-1:0] older_q;
  source_mask_t oldest;
  logic [SOURCE_W-1:0] oldest_source;
  logic [SOURCE_W-1:0] winner;
  logic any_grant;
  line_req_t granted_line;
  logic [LINE_W-1:0] granted_wdata;
  logic [LINE_MASK_W-1:0] granted_wmask;

  logic [SOURCE_W-1:0] last_priority_q;
  logic [PORT_W-1:0] current_port_q;
  logic [7:0] used_q;
  logic [PORT_W-1:0] current_port_d;
  logic [7:0] used_d;

  // Gather the five offers
  assign offer_valid = {scrub.valid, port3.valid, port2.valid, port1.valid, port0.valid};
  assign offer_line  = {scrub.line, port3.line, port2.line, port1.line, port0.line};
  assign offer_wdata = {scrub.wdata, port3.wdata, port2.wdata, port1.wdata, port0.wdata};
  assign offer_wmask = {scrub.wmask, port3.wmask, port2.wmask, port1.wmask, port0.wmask};
  assign offer_age   = {scrub.age, port3.age, port2.age, port1.age, port0.age};

  // Pick the first request after a given source, wrapping around
  function automatic logic [SOURCE_W-1:0] next_after(input source_mask_t request,
                                                     input logic [SOURCE_W-1:0] after);
    logic found;
    next_after = '0;
    found = 1'b0;
    for (int source = 0; source < NUM_SOURCES; source++) begin
      if (!found && request[source] && source > int'(after)) begin
        next_after = SOURCE_W'(source);
        found = 1'b1;
      end
    end
    for (int source = 0; source < NUM_SOURCES; source++) begin
      if (!found && request[source]) begin
        next_after = SOURCE_W'(source);
        found = 1'b1;
      end
    end
  endfunction

  // Filter offers the queue can take now, and none in reset
  always_comb begin
    for (int source = 0; source < NUM_SOURCES; source++) begin
      eligible[source] = rst_n && offer_valid[source] && queue.free_valid
          && !queue.bg_full[offer_line[source].loc.rank][offer_line[source].loc.bg]
          && (offer_line[source].kind == LINE_READ || offer_line[source].kind == LINE_SCRUB
              || queue.wdb_ready);
      starved_req[source] = eligible[source] && offer_line[source].starved;
      urgent_req[source] = eligible[source] && offer_line[source].urgent;
    end
    port_req = eligible & source_mask_t'({NUM_PORTS{1'b1}});
  end

  // Rank the offers by age for the next cycle
  // Each source shows this cycle's age of the line it will offer next, so the
  // compare stays off the grant path. A granted source offers a new line next,
  // which counts as the youngest for that cycle. Equal ages go to the lower
  // source, so the scrubber loses ties.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int row = 0; row < NUM_SOURCES; row++) begin
        older_q[row] <= source_mask_t'(1) << row;
      end
    end else begin
      for (int row = 0; row < NUM_SOURCES; row++) begin
        for (int column = 0; column < NUM_SOURCES; column++) begin
          if (row == column) begin
            older_q[row][column] <= 1'b1;
          end else if (grant[row]) begin
            older_q[row][column] <= 1'b0;
          end else if (grant[column]) begin
            older_q[row][column] <= 1'b1;
          end else if (row < column) begin
            older_q[row][column] <= offer_age[row] >= offer_age[column];
          end else begin
            older_q[row][column] <= offer_age[row] > offer_age[column];
          end
        end
      end
    end
  end

  // Find the oldest starved offer
  always_comb begin
    oldest_source = '0;
    for (int source = 0; source < NUM_SOURCES; source++) begin
      oldest[source] = starved_req[source] && (~starved_req | older_q[source]) == '1;
      if (oldest[source]) begin
        oldest_source |= SOURCE_W'(source);
      end
    end
  end

  // Arbitrate: starved oldest first, urgent, weighted ports, then scrub
  always_comb begin
    logic [7:0] weight;
    winner = '0;
    any_grant = 1'b1;
    current_port_d = current_port_q;
    used_d = used_q;
    weight = cfg.port_weight[current_port_q];
    if (weight == 8'd0) begin
      weight = 8'd1;
    end
    if (starved_req != '0) begin
      winner = oldest_source;
    end else if (urgent_req != '0) begin
      winner = next_after(urgent_req, last_priority_q);
    end else if (port_req != '0) begin
      if (port_req[SOURCE_W'(current_port_q)] && used_q < weight) begin
        winner = SOURCE_W'(current_port_q);
        used_d = used_q + 8'd1;
      end else begin
        winner = next_after(port_req, SOURCE_W'(current_port_q));
        current_port_d = winner[PORT_W-1:0];
        used_d = 8'd1;
      end
    end else if (eligible[SCRUB_SOURCE]) begin
      winner = SOURCE_W'(SCRUB_SOURCE);
    end else begin
      any_grant = 1'b0;
    end
    grant = any_grant ? source_mask_t'(1) << winner : '0;
  end

  // Return grants and the occupancy cap
  assign port0.grant = grant[0];
  assign port1.grant = grant[1];
  assign port2.grant = grant[2];
  assign port3.grant = grant[3];
  assign scrub.grant = grant[SCRUB_SOURCE];
  assign port0.bg_block = queue.bg_full;
  assign port1.bg_block = queue.bg_full;
  assign port2.bg_block = queue.bg_full;
  assign port3.bg_block = queue.bg_full;
  assign scrub.bg_block = queue.bg_full;
  assign queue.grant = any_grant;

  // Update round-robin state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_priority_q <= SOURCE_W'(NUM_SOURCES - 1);
      current_port_q <= '0;
      used_q <= '0;
    end else if (any_grant && starved_req == '0) begin
      if (urgent_req != '0) begin
        last_priority_q <= winner;
      end else begin
        current_port_q <= current_port_d;
        used_q <= used_d;
      end
    end
  end

  // Register the granted line
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue.valid <= 1'b0;
    end else begin
      queue.valid <= any_grant;
    end
  end

  // Select the granted offer
  // The grant is one-hot and arrives last, so it gates each source in the final AND-OR level.
  always_comb begin
    granted_line  = '0;
    granted_wdata = '0;
    granted_wmask = '0;
    for (int source = 0; source < NUM_SOURCES; source++) begin
      granted_line  |= offer_line[source] & {$bits(line_req_t){grant[source]}};
      granted_wdata |= offer_wdata[source] & {LINE_W{grant[source]}};
      granted_wmask |= offer_wmask[source] & {LINE_MASK_W{grant[source]}};
    end
  end

  always_ff @(posedge clk) begin
    if (any_grant) begin
      queue.line  <= granted_line;
      queue.wdata <= granted_wdata;
      queue.wmask <= granted_wmask;
      queue.qidx  <= queue.free_idx;
    end
  end

endmodule
