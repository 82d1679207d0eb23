// Port address-range firewall

module mdc_port_firewall
  import mdc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Setting
    input fw_port_cfg_t shadow,
    input logic commit,
    input logic [FW_ACCESS_W-1:0] reset_access,

    // Address handshakes
    input logic read_accept,
    input logic [FW_PAGE_W-1:0] read_page,
    input logic read_nonsecure,
    input logic write_accept,
    input logic [FW_PAGE_W-1:0] write_page,
    input logic write_nonsecure,

    // Verdicts, one cycle after each handshake
    output logic read_check,
    output logic read_refuse,
    output logic write_check,
    output logic write_refuse,

    // Refusals that stand after the burst decode
    input fw_refusal_t read_refused,
    input fw_refusal_t write_refused,

    // Response handshakes
    input logic read_done,
    input logic write_done,

    // Register block
    output fw_refusal_t [1:0] refusal,
    output logic settled,
    output logic quiet
);

  fw_port_cfg_t active_q;

  logic read_check_q;
  logic [FW_PAGE_W-1:0] read_page_q;
  logic read_nonsecure_q;
  logic write_check_q;
  logic [FW_PAGE_W-1:0] write_page_q;
  logic write_nonsecure_q;

  logic [FW_OUTSTANDING_W-1:0] reads_open_q;
  logic [FW_OUTSTANDING_W-1:0] writes_open_q;
  logic [FW_OUTSTANDING_W-1:0] reads_old_q;
  logic [FW_OUTSTANDING_W-1:0] writes_old_q;
  logic [FW_OUTSTANDING_W-1:0] reads_open_next;
  logic [FW_OUTSTANDING_W-1:0] writes_open_next;

  // Access of one burst under a setting
  // Later windows override earlier ones, so the highest-numbered enabled window that holds the
  // page decides.
  function automatic logic allowed(input fw_port_cfg_t setting, input logic [FW_PAGE_W-1:0] page,
                                   input logic nonsecure, input logic write);
    logic [1:0] kind;
    kind = {nonsecure, write};
    allowed = setting.default_access[kind];
    for (int index = 0; index < FW_WINDOWS; index++) begin
      if (setting.window[index].enable && page >= setting.window[index].base &&
          page <= setting.window[index].limit) begin
        allowed = setting.window[index].access[kind];
      end
    end
  endfunction

  // Apply the shadows on commit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q.window <= '0;
      active_q.default_access <= reset_access;
    end else if (commit) begin
      active_q <= shadow;
    end
  end

  // Register the accepted addresses
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_check_q  <= 1'b0;
      write_check_q <= 1'b0;
    end else begin
      read_check_q  <= read_accept;
      write_check_q <= write_accept;
    end
  end

  always_ff @(posedge clk) begin
    if (read_accept) begin
      read_page_q <= read_page;
      read_nonsecure_q <= read_nonsecure;
    end
    if (write_accept) begin
      write_page_q <= write_page;
      write_nonsecure_q <= write_nonsecure;
    end
  end

  // Check both directions beside the burst decode
  assign read_check   = read_check_q;
  assign read_refuse  = !allowed(active_q, read_page_q, read_nonsecure_q, 1'b0);
  assign write_check  = write_check_q;
  assign write_refuse = !allowed(active_q, write_page_q, write_nonsecure_q, 1'b1);

  // Pass refusals on to the record
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refusal <= '0;
    end else begin
      refusal[0] <= read_refused;
      refusal[1] <= write_refused;
    end
  end

  // Count bursts in flight and those checked before the last commit
  // Each direction answers in the order it checks, so the oldest bursts in flight are always the
  // ones checked before the commit.
  assign reads_open_next = reads_open_q + FW_OUTSTANDING_W'(read_check_q) -
      FW_OUTSTANDING_W'(read_done);
  assign writes_open_next = writes_open_q + FW_OUTSTANDING_W'(write_check_q) -
      FW_OUTSTANDING_W'(write_done);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_open_q  <= '0;
      writes_open_q <= '0;
      reads_old_q   <= '0;
      writes_old_q  <= '0;
    end else begin
      reads_open_q  <= reads_open_next;
      writes_open_q <= writes_open_next;
      if (commit) begin
        reads_old_q  <= reads_open_next;
        writes_old_q <= writes_open_next;
      end else begin
        reads_old_q  <= reads_old_q - FW_OUTSTANDING_W'(read_done && reads_old_q != '0);
        writes_old_q <= writes_old_q - FW_OUTSTANDING_W'(write_done && writes_old_q != '0);
      end
    end
  end

  // Report the bursts before the last commit, and whether any burst is in flight at all
  // In the commit cycle the counts still hold the bursts before the commit, and a burst checked in
  // this cycle falls under the old setting too, so the register block reads quiet then.
  assign settled = reads_old_q == '0 && writes_old_q == '0;
  assign quiet   = reads_open_q == '0 && writes_open_q == '0 && !read_check_q && !write_check_q;

endmodule
