// Port FIFO properties

module mdc_port_fifo_props #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             choose,
    input logic             push,
    input logic [WIDTH-1:0] push_data,
    input logic             pop,
    input logic [WIDTH-1:0] pop_data,
    input logic             empty,
    input logic             full
);

  localparam int COUNT_W = $clog2(DEPTH) + 1;

  logic [COUNT_W-1:0] items_q;
  logic [COUNT_W-1:0] items_after_pop;
  logic tag_push;
  logic tag_pop;
  logic tag_valid_q;
  logic [WIDTH-1:0] tag_data_q;
  logic [COUNT_W-1:0] tag_ahead_q;

  // Count the entries held
  assign items_after_pop = items_q - COUNT_W'(pop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      items_q <= '0;
    end else begin
      items_q <= items_after_pop + COUNT_W'(push);
    end
  end

  // Follow the tagged entry to the head
  assign tag_push = push && choose && !tag_valid_q;
  assign tag_pop  = pop && tag_valid_q && (tag_ahead_q == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_valid_q <= 1'b0;
      tag_ahead_q <= '0;
    end else if (tag_push) begin
      tag_valid_q <= 1'b1;
      tag_ahead_q <= items_after_pop;
    end else if (tag_pop) begin
      tag_valid_q <= 1'b0;
    end else if (pop && tag_valid_q) begin
      tag_ahead_q <= tag_ahead_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (tag_push) begin
      tag_data_q <= push_data;
    end
  end

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  // Start in reset
  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // Keep to the users' rules
  always_comb begin
    if (rst_n) begin
      assume (!pop || !empty);
      assume (!push || !full || pop);
    end
  end

  // Check the flags, the order and the data
  always_comb begin
    if (started_q && rst_n) begin
      assert (empty == (items_q == '0));
      assert (full == (items_q == COUNT_W'(DEPTH)));
      assert (items_q <= COUNT_W'(DEPTH));
      assert (!tag_valid_q || (tag_ahead_q < items_q));
      assert (!tag_pop || (pop_data == tag_data_q));
    end
  end

  // Reach a full FIFO and a tagged pop from a full one
  always_comb begin
    if (started_q && rst_n) begin
      cover (full);
      cover (tag_pop && full && push);
    end
  end
`else
  // Keep to the users' rules
  a_pop_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !empty)
      else $fatal(1, "%m failed");

  a_push_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full || pop)
      else $fatal(1, "%m failed");

  // Check the flags, the order and the data
  a_empty_flag :
  assert property (@(posedge clk) disable iff (!rst_n) empty == (items_q == '0))
      else $fatal(1, "%m failed");

  a_full_flag :
  assert property (@(posedge clk) disable iff (!rst_n) full == (items_q == COUNT_W'(DEPTH)))
      else $fatal(1, "%m failed");

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) items_q <= COUNT_W'(DEPTH))
      else $fatal(1, "%m failed");

  a_tag_held :
  assert property (@(posedge clk) disable iff (!rst_n) tag_valid_q |-> tag_ahead_q < items_q)
      else $fatal(1, "%m failed");

  // Compare with case equality, because some users push fields that are
  // unknown when unused.
  a_tag_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) tag_pop |-> pop_data === tag_data_q)
      else $fatal(1, "%m failed");
`endif

endmodule
