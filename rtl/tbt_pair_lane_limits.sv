// Limit entries of the lane's pair legs: one RAM per leg, written by the book's limit updates,
// with a validity flag per row and leg. A message reads its row's entries in cycle 8, and an update
// to the same row and leg in that cycle is forwarded, so its limits hold in cycle 9.
module tbt_pair_lane_limits
  import tbt_pkg::*;
  import tbt_pair_lane_pkg::*;
#(
    parameter int unsigned NUM_ROWS = NUM_PAIRS / NUM_LANES
) (
    input  logic                                                         clk,
    input  logic                                                         rst_n,
    input  logic                                                         msg_take,
    input  logic           [                                  ROW_W-1:0] msg_slot_row,
    input  tbt_limit_upd_t                                               book_lane_limit,
    input  logic                                                         host_limit_inject,
    input  logic           [((NUM_ROWS > 1) ? $clog2(NUM_ROWS) : 1)-1:0] host_row,
    output logic                                                         limit_write,
    output logic           [                                        1:0] host_limit_valid,
    output tbt_limits_t    [                                        1:0] limits_s1,
    output logic           [                                        1:0] limit_error_s1,
    output logic           [                                        1:0] limits_ok_s1
);

  localparam int unsigned ROW_ADDR_W = (NUM_ROWS > 1) ? $clog2(NUM_ROWS) : 1;
  localparam int unsigned LIMIT_ENTRY_W = $bits(tbt_lane_limit_entry_t);

  logic                  [  NUM_ROWS-1:0][1:0] limit_valid;
  logic                  [ROW_ADDR_W-1:0]      msg_row;
  logic                  [           1:0]      msg_limit_valid;
  logic                  [           1:0]      limit_valid_s1;
  tbt_limits_t                                 limit_forward_s1;
  logic                  [           1:0]      limit_forward_hit_s1;
  tbt_lane_limit_entry_t [           1:0]      limit_read_s1;

  assign msg_row = ROW_ADDR_W'(msg_slot_row);
  assign limit_write = book_lane_limit.valid && (32'(book_lane_limit.row) < NUM_ROWS);

  // Row flags of the message and of the host, selected by compare so that no index passes the
  // last row
  always_comb begin
    msg_limit_valid  = '0;
    host_limit_valid = '0;
    for (int r = 0; r < NUM_ROWS; r++) begin
      if (msg_row == ROW_ADDR_W'(r)) begin
        msg_limit_valid = limit_valid[r];
      end
      if (host_row == ROW_ADDR_W'(r)) begin
        host_limit_valid = limit_valid[r];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (msg_take) begin
      limit_valid_s1   <= msg_limit_valid;
      limit_forward_s1 <= book_lane_limit.limits;
      for (int leg = 0; leg < 2; leg++) begin
        limit_forward_hit_s1[leg] <= book_lane_limit.valid && (book_lane_limit.row == msg_slot_row)
            && (book_lane_limit.leg == tbt_leg_e'(leg));
      end
    end
  end

  // Validity
  for (genvar r = 0; r < NUM_ROWS; r++) begin : g_row_flags
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        limit_valid[r] <= '0;
      end else begin
        for (int leg = 0; leg < 2; leg++) begin
          if (book_lane_limit.valid && (ROW_ADDR_W'(book_lane_limit.row) == ROW_ADDR_W'(r))
              && (32'(book_lane_limit.row) < NUM_ROWS) && (book_lane_limit.leg == tbt_leg_e'(leg)))
          begin
            limit_valid[r][leg] <= 1'b1;
          end
        end
      end
    end
  end

  // RAMs
  for (genvar leg = 0; leg < 2; leg++) begin : g_limit
    tbt_lane_limit_entry_t limit_write_entry;

    assign limit_write_entry = '{
            limits: book_lane_limit.limits,
            parity: parity_of(512'(book_lane_limit.limits)) ^ host_limit_inject
        };

    tbt_ram_1r1w #(
        .DEPTH(NUM_ROWS),
        .WIDTH(LIMIT_ENTRY_W)
    ) u_limit_ram (
        .clk(clk),
        .we   (book_lane_limit.valid && (book_lane_limit.leg == tbt_leg_e'(leg))
               && (32'(book_lane_limit.row) < NUM_ROWS)),
        .waddr(ROW_ADDR_W'(book_lane_limit.row)),
        .wdata(limit_write_entry),
        .re(msg_take),
        .raddr(msg_row),
        .rdata(limit_read_s1[leg])
    );
  end

  // Entries of the message, cycle 9
  always_comb begin
    for (int leg = 0; leg < 2; leg++) begin
      if (limit_forward_hit_s1[leg]) begin
        limits_s1[leg]      = limit_forward_s1;
        limit_error_s1[leg] = 1'b0;
        limits_ok_s1[leg]   = 1'b1;
      end else begin
        limits_s1[leg]      = limit_read_s1[leg].limits;
        limit_error_s1[leg] = limit_valid_s1[leg] && parity_of(512'(limit_read_s1[leg]));
        limits_ok_s1[leg]   = limit_valid_s1[leg] && !limit_error_s1[leg];
      end
    end
  end

endmodule
