module om_fifo_formal #(
    parameter USE_RAM = 0,
    parameter WIDTH = 4,
    parameter DEPTH_BITS = 2
) (
    input logic             clk,
    input logic             rst_n,
    input logic             push,
    input logic [WIDTH-1:0] push_data,
    input logic             pop,
    input logic             pick
);

  localparam DEPTH = 1 << DEPTH_BITS;

  logic                full;
  logic                empty;
  logic [   WIDTH-1:0] pop_data;
  logic [DEPTH_BITS:0] count;

  if (USE_RAM) begin : g_ram
    om_fifo_ram #(
        .WIDTH     (WIDTH),
        .DEPTH_BITS(DEPTH_BITS)
    ) dut (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (push),
        .push_data(push_data),
        .full     (full),
        .pop      (pop),
        .pop_data (pop_data),
        .empty    (empty),
        .count    (count)
    );
  end else begin : g_flops
    om_fifo #(
        .WIDTH     (WIDTH),
        .DEPTH_BITS(DEPTH_BITS)
    ) dut (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (push),
        .push_data(push_data),
        .full     (full),
        .pop      (pop),
        .pop_data (pop_data),
        .empty    (empty),
        .count    (count)
    );
  end

  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always @(posedge clk) begin
    if (!started) assume (!rst_n);
    else assume (rst_n);
  end

  // one push, chosen freely, is followed to its pop
  wire                 push_fire = push && !full;
  wire                 pop_fire = pop && !empty;
  logic                tracking;
  logic                popped;
  logic [DEPTH_BITS:0] ahead;
  logic [   WIDTH-1:0] tracked_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking <= 1'b0;
      popped <= 1'b0;
      ahead <= '0;
      tracked_data <= '0;
    end else begin
      if (push_fire && pick && !tracking && !popped) begin
        tracking <= 1'b1;
        ahead <= count - (DEPTH_BITS + 1)'(pop_fire);
        tracked_data <= push_data;
      end else if (tracking && pop_fire) begin
        if (ahead == 0) begin
          tracking <= 1'b0;
          popped <= 1'b1;
        end else begin
          ahead <= ahead - 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (started && rst_n) begin
      // occupancy and flags
      assert (count <= DEPTH);
      assert (full == (count == DEPTH));
      if (empty) assert (!pop_fire);
      if (count == 0) assert (empty);

      // the tracked entry leaves at its turn with its data, so order is kept and nothing is lost
      // or duplicated
      if (tracking) assert (ahead < count);
      if (tracking && ahead == 0 && !empty) assert (pop_data == tracked_data);
    end
  end

  // a push while full and a pop while empty change nothing
  logic [DEPTH_BITS:0] count_before;
  logic                blocked_push;
  logic                blocked_pop;
  always_ff @(posedge clk) begin
    count_before <= count;
    blocked_push <= push && full && !pop_fire;
    blocked_pop  <= pop && empty && !push_fire;
  end

  always @(posedge clk) begin
    if (started && rst_n && $past(rst_n)) begin
      if (blocked_push) assert (count == count_before);
      if (blocked_pop) assert (count == count_before);
    end
  end

endmodule
