// Leg remap of a slot commit: marks of the old and new slots to the lanes,
// the slot copy to the risk gate and the limit fan-out. The host window
// steps it through its states and writes the entry in between.
module tbt_book_remap
  import tbt_pkg::*;
  import tbt_book_pkg::*;
#(
    parameter  int unsigned NUM_INSTRUMENTS = tbt_pkg::NUM_INSTRUMENTS,
    parameter  int unsigned NUM_LANES       = tbt_pkg::NUM_LANES,
    localparam int unsigned ADDR_W          = (NUM_INSTRUMENTS > 1) ? $clog2(NUM_INSTRUMENTS) : 1
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    mark_old,
    input  logic                                    mark_new,
    input  logic                                    slot_wait,
    input  logic                                    commit_slots,
    input  logic                                    commit_limits,
    input  tbt_pair_slot_t [         NUM_LANES-1:0] old_slots,
    input  logic                                    host_inst_we,
    input  logic           [            ADDR_W-1:0] host_inst_waddr,
    input  tbt_pair_slot_t [tbt_pkg::NUM_LANES-1:0] new_slots,
    input  tbt_limits_t                             new_limits,
    output logic           [         NUM_LANES-1:0] host_refresh_lanes,
    output tbt_remap_t     [         NUM_LANES-1:0] book_lane_remap,
    output tbt_slot_upd_t                           book_risk_slot_upd,
    input  logic                                    risk_book_slot_done,
    output tbt_limit_upd_t [         NUM_LANES-1:0] book_lane_limit
);

  // Lanes whose slot the commit moves
  logic [NUM_LANES-1:0] slot_moved;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      slot_moved[lane] = (old_slots[lane].valid != new_slots[lane].valid)
          || (old_slots[lane].valid && (old_slots[lane].row != new_slots[lane].row
                                        || old_slots[lane].leg != new_slots[lane].leg));
      host_refresh_lanes[lane] = slot_moved[lane] && new_slots[lane].valid;
    end
  end

  // Leg marks: old slots first, new slots in the next cycle
  logic       [NUM_LANES-1:0] remap_valid;
  tbt_remap_t [NUM_LANES-1:0] remap_body;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remap_valid <= '0;
    end else begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        remap_valid[lane] <= slot_moved[lane]
            && ((mark_old && old_slots[lane].valid)
                || (mark_new && new_slots[lane].valid));
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (mark_old) begin
        remap_body[lane].row <= old_slots[lane].row;
        remap_body[lane].leg <= old_slots[lane].leg;
      end else if (mark_new) begin
        remap_body[lane].row <= new_slots[lane].row;
        remap_body[lane].leg <= new_slots[lane].leg;
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      book_lane_remap[lane]       = remap_body[lane];
      book_lane_remap[lane].valid = remap_valid[lane];
    end
  end

  // Slot copy to the risk gate, in the cycle after the entry write
  logic          slot_upd_valid;
  tbt_slot_upd_t slot_upd_body;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_upd_valid <= 1'b0;
    end else begin
      slot_upd_valid <= host_inst_we && commit_slots;
    end
  end

  always_ff @(posedge clk) begin
    if (host_inst_we) begin
      slot_upd_body.valid      <= 1'b1;
      slot_upd_body.instrument <= INST_W'(host_inst_waddr);
      slot_upd_body.slots      <= new_slots;
    end
  end

  always_comb begin
    book_risk_slot_upd       = slot_upd_body;
    book_risk_slot_upd.valid = slot_upd_valid;
  end

  // Limit fan-out: at the write for a commit that keeps the slots, after the
  // gate's answer for one that selects them
  logic                           limit_send;
  logic           [NUM_LANES-1:0] limit_valid;
  tbt_limit_upd_t [NUM_LANES-1:0] limit_body;

  assign limit_send = (host_inst_we && !commit_slots && commit_limits)
      || (slot_wait && risk_book_slot_done);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_valid <= '0;
    end else begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        limit_valid[lane] <= limit_send && new_slots[lane].valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (limit_send) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        limit_body[lane].row    <= new_slots[lane].row;
        limit_body[lane].leg    <= new_slots[lane].leg;
        limit_body[lane].limits <= new_limits;
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      book_lane_limit[lane]       = limit_body[lane];
      book_lane_limit[lane].valid = limit_valid[lane];
    end
  end

endmodule
