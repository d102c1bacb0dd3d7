// Handshake and occupancy checks for every tbt_fifo
module tbt_fifo_chk #(
    parameter  int unsigned DEPTH   = 4,
    parameter  int unsigned WIDTH   = 32,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               push_valid,
    input logic               push_ready,
    input logic [  WIDTH-1:0] push_data,
    input logic               pop_valid,
    input logic               pop_ready,
    input logic [  WIDTH-1:0] pop_data,
    input logic [COUNT_W-1:0] count
);

  logic push_fire;
  logic pop_fire;

  assign push_fire = push_valid && push_ready;
  assign pop_fire  = pop_valid && pop_ready;

  // Known control after reset
  control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({push_ready, pop_valid, count}));

  // Full and empty
  count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH));

  no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) count == COUNT_W'(DEPTH) |-> !push_ready);

  no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) count == '0 |-> !pop_valid);

  // push_ready is registered and rises one cycle after reset
  logic settled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled <= 1'b0;
    end else begin
      settled <= 1'b1;
    end
  end

  room_when_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) settled && count < COUNT_W'(DEPTH) |-> push_ready);

  // Occupancy follows the accepted transfers
  logic [COUNT_W-1:0] count_next;

  assign count_next = count + COUNT_W'(push_fire) - COUNT_W'(pop_fire);

  count_tracks_transfers :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> count == $past(count_next));

  // A presented word stays until it is taken
  logic pop_stalled;

  assign pop_stalled = pop_valid && !pop_ready;

  pop_held_until_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pop_stalled |=> pop_valid);

  pop_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n) pop_stalled |=> pop_data == $past(pop_data));

endmodule

bind tbt_fifo tbt_fifo_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_tbt_fifo_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(push_valid),
    .push_ready(push_ready),
    .push_data (push_data),
    .pop_valid (pop_valid),
    .pop_ready (pop_ready),
    .pop_data  (pop_data),
    .count     (count)
);
