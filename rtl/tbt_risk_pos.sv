// Committed positions: a per-instrument table, the instrument's pair slots,
// and one mirror per lane holding the position of every leg of its pairs. All
// of them change through one update stage (order done, slot copy, host adjust
// or set). Lane reads forward the update stage so that an order leaves the
// queue and enters the position in the same cycle as the lane sees it. A word
// found with bad parity is written back still bad, so its fault stays until a
// position set or a new slot row replaces it. Slot rows are stored twice, so a
// row with one bad copy still names the pairs to stop.
module tbt_risk_pos
  import tbt_pkg::*;
#(
    parameter  int unsigned NUM_INSTRUMENTS = tbt_pkg::NUM_INSTRUMENTS,
    parameter  int unsigned NUM_PAIRS       = tbt_pkg::NUM_PAIRS,
    parameter  int unsigned NUM_LANES       = tbt_pkg::NUM_LANES,
    localparam int unsigned ADDR_W          = (NUM_INSTRUMENTS > 1) ? $clog2(NUM_INSTRUMENTS) : 1
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  tbt_order_done_t                 ord_risk_done,
    input  tbt_pos_read_t   [NUM_LANES-1:0] lane_risk_pos_rd,
    output tbt_pos_pair_t   [NUM_LANES-1:0] risk_lane_pos,
    input  tbt_slot_upd_t                   book_risk_slot_upd,
    output logic                            risk_book_slot_done,
    // Host operations, held until accepted
    input  logic                            host_op_valid,
    input  logic            [          1:0] host_op_kind,
    input  logic            [   ADDR_W-1:0] host_op_instrument,
    input  logic signed     [    POS_W-1:0] host_op_qty,
    output logic                            host_op_ready,
    output logic                            host_op_done,
    output logic                            host_op_error,
    output logic signed     [    POS_W-1:0] host_op_pos,
    output tbt_pair_slot_t  [NUM_LANES-1:0] host_op_slots_read,
    // Parity
    input  logic                            inject_write,
    input  logic            [          3:0] inject_value,
    output logic            [          3:0] inject,
    output logic            [NUM_PAIRS-1:0] pair_inhibit,
    output logic                            parity_error,
    output logic                            slot_parity_error
);

  localparam int unsigned ROWS = (NUM_PAIRS + NUM_LANES - 1) / NUM_LANES;
  localparam int unsigned ROW_ADDR_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  // Operation kinds
  localparam logic [1:0] OP_ADD = 2'd0;
  localparam logic [1:0] OP_SET = 2'd1;
  localparam logic [1:0] OP_READ = 2'd2;
  localparam logic [1:0] OP_REMAP = 2'd3;

  // Bits of inject
  localparam int unsigned INJECT_POSITION = 0;
  localparam int unsigned INJECT_SLOT = 1;
  localparam int unsigned INJECT_MIRROR = 2;
  localparam int unsigned INJECT_SLOT_COPY = 3;

  typedef struct packed {
    logic                           parity;
    tbt_pair_slot_t [NUM_LANES-1:0] slots;
  } slot_copy_t;

  typedef struct packed {
    slot_copy_t first;
    slot_copy_t second;
  } slot_word_t;

  typedef struct packed {
    logic                    parity;
    logic signed [POS_W-1:0] pos;
  } pos_word_t;

  typedef struct packed {
    logic                           valid;
    logic                           host;
    logic                           book;
    logic [1:0]                     kind;
    logic [ADDR_W-1:0]              instrument;
    logic signed [POS_W-1:0]        qty;
    tbt_pair_slot_t [NUM_LANES-1:0] slots;
  } op_t;

  // One write of the update stage as it reaches the tables. A poisoned
  // position or slot row came from a word with bad parity.
  typedef struct packed {
    logic                           valid;
    logic                           book;
    logic [1:0]                     kind;
    logic [ADDR_W-1:0]              instrument;
    logic signed [POS_W-1:0]        pos;
    logic                           poison;
    logic                           slot_poison;
    logic                           slot_fixed;
    tbt_pair_slot_t [NUM_LANES-1:0] slots;
  } upd_t;

  // A slot row past the pair count has no mirror row
  function automatic logic row_known(input logic [ROW_W-1:0] row);
    return 32'(row) < ROWS;
  endfunction

  // The update writes the lane's mirror row named by the slot
  function automatic logic upd_hits(input logic valid, input logic [1:0] kind,
                                    input logic slot_poison, input tbt_pair_slot_t slot,
                                    input logic [ROW_W-1:0] row, input tbt_leg_e leg);
    return valid && (kind != OP_READ) && !slot_poison && slot.valid && row_known(slot.row) &&
        (slot.row == row) && (slot.leg == leg);
  endfunction

  function automatic logic writes_pos(input logic [1:0] kind);
    return kind == OP_ADD || kind == OP_SET;
  endfunction

  // ---------------------------------------------------------------------------
  // Select: an order done goes first, then the book's slot copy, then the host

  logic                                 slot_pending;
  logic           [         ADDR_W-1:0] slot_instrument;
  logic                                 slot_in_range;
  tbt_pair_slot_t [      NUM_LANES-1:0] slot_slots;
  logic                                 done_now;
  logic                                 slot_take;
  op_t                                  op0;

  logic           [NUM_INSTRUMENTS-1:0] pos_valid;
  logic           [NUM_INSTRUMENTS-1:0] slot_valid;
  logic                                 op0_pos_valid;
  logic                                 op0_slot_valid;

  assign done_now      = ord_risk_done.valid && !ord_risk_done.aborted;
  assign slot_take     = slot_pending && !done_now;
  assign host_op_ready = host_op_valid && !done_now && !slot_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_pending <= 1'b0;
    end else if (book_risk_slot_upd.valid) begin
      slot_pending <= 1'b1;
    end else if (slot_take) begin
      slot_pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (book_risk_slot_upd.valid) begin
      slot_instrument <= ADDR_W'(book_risk_slot_upd.instrument);
      slot_in_range   <= {1'b0, book_risk_slot_upd.instrument} < (INST_W + 1)'(NUM_INSTRUMENTS);
      slot_slots      <= book_risk_slot_upd.slots;
    end
  end

  // Valid bits are looked up per source so the done's instrument meets only one mux
  always_comb begin
    op0 = '0;
    if (done_now) begin
      op0.valid      = 1'b1;
      op0.kind       = OP_ADD;
      op0.instrument = ADDR_W'(ord_risk_done.instrument);
      op0.qty        = ord_risk_done.qty;
      op0_pos_valid  = pos_valid[ADDR_W'(ord_risk_done.instrument)];
      op0_slot_valid = slot_valid[ADDR_W'(ord_risk_done.instrument)];
    end else if (slot_pending) begin
      op0.valid = 1'b1;
      op0.book = 1'b1;
      // An instrument past the last one is answered without a change
      op0.kind = slot_in_range ? OP_REMAP : OP_READ;
      op0.instrument = slot_instrument;
      op0.slots = slot_slots;
      op0_pos_valid = pos_valid[slot_instrument];
      op0_slot_valid = slot_valid[slot_instrument];
    end else begin
      op0.valid      = host_op_valid;
      op0.host       = 1'b1;
      op0.kind       = host_op_kind;
      op0.instrument = host_op_instrument;
      op0.qty        = host_op_qty;
      op0_pos_valid  = pos_valid[host_op_instrument];
      op0_slot_valid = slot_valid[host_op_instrument];
    end
  end

  // Tables
  pos_word_t  pos_rdata;
  slot_word_t slot_rdata;
  upd_t       u2;
  pos_word_t  pos_wdata;
  slot_word_t slot_wdata;
  logic       pos_we;
  logic       slot_we;
  logic       mirror_we_any;
  logic       u2_slot_parity;
  logic       inject_second;

  assign pos_we                   = u2.valid && writes_pos(u2.kind);
  assign slot_we                  = u2.valid && u2.kind == OP_REMAP;
  assign pos_wdata.pos            = u2.pos;
  assign pos_wdata.parity         = parity_of(512'(u2.pos)) ^ u2.poison ^ inject[INJECT_POSITION];
  assign slot_wdata.first.slots   = u2.slots;
  assign slot_wdata.first.parity  = u2_slot_parity ^ inject[INJECT_SLOT];
  assign slot_wdata.second.slots  = u2.slots;
  assign slot_wdata.second.parity = u2_slot_parity ^ inject_second;

  // The slot inject bit spoils both copies and the copy bit only the second one
  assign inject_second            = inject[INJECT_SLOT] || inject[INJECT_SLOT_COPY];

  tbt_ram_1r1w #(
      .DEPTH(NUM_INSTRUMENTS),
      .WIDTH($bits(pos_word_t))
  ) u_pos_ram (
      .clk  (clk),
      .we   (pos_we),
      .waddr(u2.instrument),
      .wdata(pos_wdata),
      .re   (op0.valid),
      .raddr(op0.instrument),
      .rdata(pos_rdata)
  );

  tbt_ram_1r1w #(
      .DEPTH(NUM_INSTRUMENTS),
      .WIDTH($bits(slot_word_t))
  ) u_slot_ram (
      .clk  (clk),
      .we   (slot_we),
      .waddr(u2.instrument),
      .wdata(slot_wdata),
      .re   (op0.valid),
      .raddr(op0.instrument),
      .rdata(slot_rdata)
  );

  // Injection: a bit is used by the next write of its table. A host write
  // replaces every bit, also in a cycle whose table write takes the old ones.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inject <= '0;
    end else if (inject_write) begin
      inject <= inject_value;
    end else begin
      inject <= inject & ~{slot_we, mirror_we_any, slot_we, pos_we};
    end
  end

  // ---------------------------------------------------------------------------
  // Compute: newest position and slots, then the new position

  op_t                            u1;
  op_t                            u1_body;
  logic                           u1_valid;
  logic                           last_valid;
  logic           [          1:0] last_kind;
  logic signed    [    POS_W-1:0] last_pos;
  logic                           last_poison;
  logic                           last_slot_poison;
  tbt_pair_slot_t [NUM_LANES-1:0] last_slots;
  upd_t                           u2_body;
  logic                           u2_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      u1_valid <= 1'b0;
    end else begin
      u1_valid <= op0.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (op0.valid) begin
      u1_body <= op0;
    end
  end

  always_comb begin
    u1       = u1_body;
    u1.valid = u1_valid;
    u2       = u2_body;
    u2.valid = u2_valid;
  end

  logic                           u1_pos_bad;
  logic                           u1_first_bad;
  logic                           u1_second_bad;
  logic                           u1_slot_bad;
  logic                           u1_slot_fixed;
  tbt_pair_slot_t [NUM_LANES-1:0] u1_ram_slots;
  logic                           u1_poison;
  logic                           u1_slot_poison;
  logic signed    [    POS_W-1:0] u1_old_pos;
  tbt_pair_slot_t [NUM_LANES-1:0] u1_old_slots;
  upd_t                           u1_upd;

  // Forward selects and valid bits are looked up while the RAMs are read, so
  // the cycle after holds only the muxes and the add
  logic                           u1_pos_from_u2;
  logic                           u1_pos_from_last;
  logic                           u1_pos_valid;
  logic                           u1_slot_from_u2;
  logic                           u1_slot_from_last;
  logic                           u1_slot_valid;

  always_ff @(posedge clk) begin
    if (op0.valid) begin
      u1_pos_from_u2    <= u1.valid && writes_pos(u1.kind) && u1.instrument == op0.instrument;
      u1_pos_from_last  <= u2.valid && writes_pos(u2.kind) && u2.instrument == op0.instrument;
      u1_pos_valid      <= op0_pos_valid;
      u1_slot_from_u2   <= u1.valid && u1.kind == OP_REMAP && u1.instrument == op0.instrument;
      u1_slot_from_last <= u2.valid && u2.kind == OP_REMAP && u2.instrument == op0.instrument;
      u1_slot_valid     <= op0_slot_valid;
    end
  end

  // Only a word taken from a RAM is checked; a forwarded one brings its poison
  assign u1_pos_bad = !u1_pos_from_u2 && !u1_pos_from_last && u1_pos_valid && (parity_of(
      512'(pos_rdata.pos)
  ) != pos_rdata.parity);
  assign u1_first_bad = parity_of(512'(slot_rdata.first.slots)) != slot_rdata.first.parity;
  assign u1_second_bad = parity_of(512'(slot_rdata.second.slots)) != slot_rdata.second.parity;
  assign u1_slot_bad = !u1_slot_from_u2 && !u1_slot_from_last && u1_slot_valid && u1_first_bad
      && u1_second_bad;
  assign u1_slot_fixed = !u1_slot_from_u2 && !u1_slot_from_last && u1_slot_valid
      && (u1_first_bad != u1_second_bad);
  assign u1_ram_slots = u1_first_bad ? slot_rdata.second.slots : slot_rdata.first.slots;

  always_comb begin
    if (u1_pos_from_u2) begin
      u1_old_pos = u2.pos;
      u1_poison  = u2.poison;
    end else if (u1_pos_from_last) begin
      u1_old_pos = last_pos;
      u1_poison  = last_poison;
    end else begin
      u1_old_pos = u1_pos_valid ? pos_rdata.pos : '0;
      u1_poison  = u1_pos_bad;
    end
    if (u1_slot_from_u2) begin
      u1_old_slots   = u2.slots;
      u1_slot_poison = u2.slot_poison;
    end else if (u1_slot_from_last) begin
      u1_old_slots   = last_slots;
      u1_slot_poison = last_slot_poison;
    end else begin
      u1_old_slots   = u1_slot_valid ? u1_ram_slots : '0;
      u1_slot_poison = u1_slot_bad;
    end

    u1_upd.valid      = u1.valid;
    u1_upd.book       = u1.book;
    u1_upd.kind       = u1.kind;
    u1_upd.instrument = u1.instrument;
    u1_upd.pos        = u1_old_pos;
    u1_upd.poison     = u1_poison;
    case (u1.kind)
      OP_ADD:  u1_upd.pos = u1_old_pos + u1.qty;
      OP_SET: begin
        // A set replaces only a position whose word had bad parity
        if (u1_poison) begin
          u1_upd.pos    = u1.qty;
          u1_upd.poison = 1'b0;
        end
      end
      default: ;
    endcase
    u1_upd.slots       = (u1.kind == OP_REMAP) ? u1.slots : u1_old_slots;
    u1_upd.slot_poison = (u1.kind == OP_REMAP) ? 1'b0 : u1_slot_poison;
    u1_upd.slot_fixed  = (u1.kind == OP_REMAP) ? 1'b0 : u1_slot_fixed;
  end

  logic           [NUM_LANES-1:0][1:0] mirror_bad;

  // Removed slots of a remap drop their mirror rows
  tbt_pair_slot_t [NUM_LANES-1:0]      u2_old_slots;
  logic                                u2_old_slot_poison;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      u2_valid            <= 1'b0;
      last_valid          <= 1'b0;
      parity_error        <= 1'b0;
      slot_parity_error   <= 1'b0;
      host_op_done        <= 1'b0;
      host_op_error       <= 1'b0;
      risk_book_slot_done <= 1'b0;
    end else begin
      u2_valid <= u1.valid;
      last_valid <= u2.valid;
      parity_error <= (u1.valid && (u1_pos_bad || u1_slot_bad || u1_slot_fixed)) || (|mirror_bad);
      slot_parity_error <= u1.valid && u1_slot_bad;
      host_op_done <= u1.valid && u1.host;
      host_op_error       <= u1.valid && u1.host && (u1_slot_poison
          || ((u1.kind == OP_SET) ? !u1_poison : u1_poison));
      risk_book_slot_done <= u2.valid && u2.book;
    end
  end

  always_ff @(posedge clk) begin
    if (u1.valid) begin
      u2_body            <= u1_upd;
      u2_old_slots       <= u1_old_slots;
      u2_old_slot_poison <= u1_slot_poison;
      // Only a slot update writes the slot table, and it writes the slots it brought
      u2_slot_parity     <= parity_of(512'(u1.slots));
    end
    if (u1.valid && u1.host) begin
      host_op_pos        <= u1_upd.pos;
      host_op_slots_read <= u1_upd.slots;
    end
    if (u2.valid) begin
      last_kind        <= u2.kind;
      last_pos         <= u2.pos;
      last_poison      <= u2.poison;
      last_slot_poison <= u2.slot_poison;
      last_slots       <= u2.slots;
    end
  end

  // Table valid bits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pos_valid  <= '0;
      slot_valid <= '0;
    end else begin
      if (pos_we) begin
        pos_valid[u2.instrument] <= 1'b1;
      end
      if (slot_we) begin
        slot_valid[u2.instrument] <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lane mirrors, one RAM per leg, and the parity faults of their rows

  logic [NUM_LANES-1:0] mirror_we_lane;
  logic [NUM_PAIRS-1:0] slot_stopped;
  assign mirror_we_any = |mirror_we_lane;

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane

    logic      [           1:0][ROWS-1:0] mirror_valid;
    logic      [           1:0][ROWS-1:0] fault;
    logic      [           1:0][ROWS-1:0] slot_stop;
    logic                                 stop_set;
    logic      [     ROW_W-1:0]           read_row;
    logic      [ROW_ADDR_W-1:0]           read_index;
    logic                                 read_known;
    logic      [ROW_ADDR_W-1:0]           write_index;
    logic      [ROW_ADDR_W-1:0]           removed_index;
    pos_word_t                            mirror_wdata;
    pos_word_t [           1:0]           mirror_rdata;
    logic                                 removed;

    assign read_index = ROW_ADDR_W'(read_row);
    assign read_known = row_known(read_row);
    assign write_index = ROW_ADDR_W'(u2.slots[lane].row);
    assign removed_index = ROW_ADDR_W'(u2_old_slots[lane].row);
    assign mirror_we_lane[lane] = u2.valid && (u2.kind != OP_READ) && !u2.slot_poison
        && u2.slots[lane].valid && row_known(
        u2.slots[lane].row
    );
    assign mirror_wdata.pos = u2.pos;
    assign mirror_wdata.parity = parity_of(512'(u2.pos)) ^ u2.poison ^ inject[INJECT_MIRROR];
    assign removed = u2.valid && u2.kind == OP_REMAP && !u2_old_slot_poison
        && u2_old_slots[lane].valid && row_known(
        u2_old_slots[lane].row
    );

    for (genvar leg = 0; leg < 2; leg++) begin : g_leg

      tbt_ram_1r1w #(
          .DEPTH(ROWS),
          .WIDTH($bits(pos_word_t))
      ) u_mirror_ram (
          .clk  (clk),
          .we   (mirror_we_lane[lane] && u2.slots[lane].leg == tbt_leg_e'(leg)),
          .waddr(write_index),
          .wdata(mirror_wdata),
          .re   (lane_risk_pos_rd[lane].valid),
          .raddr(ROW_ADDR_W'(lane_risk_pos_rd[lane].row)),
          .rdata(mirror_rdata[leg])
      );

    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        mirror_valid <= '0;
      end else begin
        if (removed) begin
          mirror_valid[u2_old_slots[lane].leg][removed_index] <= 1'b0;
        end
        if (mirror_we_lane[lane]) begin
          mirror_valid[u2.slots[lane].leg][write_index] <= 1'b1;
        end
      end
    end

    logic read_valid;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_valid <= 1'b0;
      end else begin
        read_valid <= lane_risk_pos_rd[lane].valid;
      end
    end

    always_ff @(posedge clk) begin
      if (lane_risk_pos_rd[lane].valid) begin
        read_row <= lane_risk_pos_rd[lane].row;
      end
    end

    logic [1:0] forwarded;

    for (genvar leg = 0; leg < 2; leg++) begin : g_check
      assign forwarded[leg] = upd_hits(
          last_valid, last_kind, last_slot_poison, last_slots[lane], read_row, tbt_leg_e'(leg)
      ) || upd_hits(
          u2.valid, u2.kind, u2.slot_poison, u2.slots[lane], read_row, tbt_leg_e'(leg)
      ) || upd_hits(
          u1_upd.valid,
          u1_upd.kind,
          u1_upd.slot_poison,
          u1_upd.slots[lane],
          read_row,
          tbt_leg_e'(leg)
      );
      assign mirror_bad[lane][leg] = read_valid && read_known && !forwarded[leg]
          && mirror_valid[leg][read_index]
          && (parity_of(
          512'(mirror_rdata[leg].pos)
      ) != mirror_rdata[leg].parity);
    end

    // A row's fault follows the poison of each write to it, and a bad read sets it
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fault <= '0;
      end else begin
        if (removed) begin
          fault[u2_old_slots[lane].leg][removed_index] <= 1'b0;
        end
        if (mirror_we_lane[lane]) begin
          fault[u2.slots[lane].leg][write_index] <= u2.poison;
        end else if (u2.valid && u2.kind == OP_READ && u2.poison && !u2.slot_poison
            && u2.slots[lane].valid && row_known(
                u2.slots[lane].row
            )) begin
          fault[u2.slots[lane].leg][write_index] <= 1'b1;
        end
        for (int leg = 0; leg < 2; leg++) begin
          if (mirror_bad[lane][leg]) begin
            fault[leg][read_index] <= 1'b1;
          end
        end
      end
    end

    // A slot row found with one bad copy stops the pairs it names until the
    // book writes the row again
    assign stop_set = u2.valid && u2.slot_fixed && u2.slots[lane].valid && row_known(
        u2.slots[lane].row
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_stop <= '0;
      end else begin
        if (removed) begin
          slot_stop[u2_old_slots[lane].leg][removed_index] <= 1'b0;
        end
        if (mirror_we_lane[lane] && u2.kind == OP_REMAP) begin
          slot_stop[u2.slots[lane].leg][write_index] <= 1'b0;
        end else if (stop_set) begin
          slot_stop[u2.slots[lane].leg][write_index] <= 1'b1;
        end
      end
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      if (row * NUM_LANES + lane < NUM_PAIRS) begin : g_pair
        assign slot_stopped[row*NUM_LANES+lane] = slot_stop[0][row] || slot_stop[1][row];
        assign pair_inhibit[row*NUM_LANES+lane] = fault[0][row] || fault[1][row]
            || slot_stopped[row*NUM_LANES+lane];
      end else begin : g_spare
        logic unused_ok;
        assign unused_ok = fault[0][row] ^ fault[1][row] ^ slot_stop[0][row] ^ slot_stop[1][row];
      end
    end

    // Read data, newest update first
    logic signed [1:0][POS_W-1:0] leg_pos;

    always_comb begin
      for (int leg = 0; leg < 2; leg++) begin
        leg_pos[leg] = (read_known && mirror_valid[leg][read_index]) ? mirror_rdata[leg].pos : '0;
        if (upd_hits(
                last_valid, last_kind, last_slot_poison, last_slots[lane], read_row, tbt_leg_e'(leg)
            )) begin
          leg_pos[leg] = last_pos;
        end
        if (upd_hits(
                u2.valid, u2.kind, u2.slot_poison, u2.slots[lane], read_row, tbt_leg_e'(leg)
            )) begin
          leg_pos[leg] = u2.pos;
        end
        if (upd_hits(
                u1_upd.valid,
                u1_upd.kind,
                u1_upd.slot_poison,
                u1_upd.slots[lane],
                read_row,
                tbt_leg_e'(leg)
            )) begin
          leg_pos[leg] = u1_upd.pos;
        end
      end
    end

    assign risk_lane_pos[lane].leg_a = leg_pos[0];
    assign risk_lane_pos[lane].leg_b = leg_pos[1];

  end

endmodule
