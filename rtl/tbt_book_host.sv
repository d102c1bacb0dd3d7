// Host window of the book: instrument staging and commit, row read-back and
// clear of both arrays, counters. Table reads take the RAM read port only in a cycle with no
// token, and row reads and clears also wait for an empty pipeline, so the
// datapath always goes first. A commit that selects the slots also runs the
// leg remap: marks to the lanes, the slot copy to the risk gate, the limit
// fan-out and one refresh read through the token pipeline.
module tbt_book_host
  import tbt_pkg::*;
  import tbt_book_pkg::*;
#(
    parameter  int unsigned NUM_INSTRUMENTS = tbt_pkg::NUM_INSTRUMENTS,
    parameter  int unsigned NUM_LANES       = tbt_pkg::NUM_LANES,
    localparam int unsigned ADDR_W          = (NUM_INSTRUMENTS > 1) ? $clog2(NUM_INSTRUMENTS) : 1
) (
    input  logic                                                   clk,
    input  logic                                                   rst_n,
    input  tbt_host_req_t                                          host_req,
    output tbt_host_rsp_t                                          host_rsp,
    input  logic                                                   token_busy,
    input  logic                                                   size_busy,
    input  logic                                                   pipe_busy,
    output logic                                                   host_inst_re,
    output logic                [         ADDR_W-1:0]              host_inst_raddr,
    output logic                                                   host_book_re,
    output logic                [         ADDR_W-1:0]              host_book_raddr,
    input  tbt_book_inst_word_t                                    inst_rdata,
    input  logic                [NUM_INSTRUMENTS-1:0]              inst_valid,
    input  tbt_book_word_t                                         price_rdata,
    input  logic                [NUM_INSTRUMENTS-1:0]              price_valid,
    input  logic                [NUM_INSTRUMENTS-1:0]              price_pointer,
    input  logic                [NUM_INSTRUMENTS-1:0]              price_flag,
    input  logic                [NUM_INSTRUMENTS-1:0][EPOCH_W-1:0] price_epoch,
    input  logic                [NUM_INSTRUMENTS-1:0]              price_parity_inhibit,
    input  tbt_book_word_t                                         size_rdata,
    input  logic                [NUM_INSTRUMENTS-1:0]              size_valid,
    input  logic                [NUM_INSTRUMENTS-1:0]              size_pointer,
    input  logic                [NUM_INSTRUMENTS-1:0]              size_flag,
    input  logic                [NUM_INSTRUMENTS-1:0][EPOCH_W-1:0] size_epoch,
    input  logic                [NUM_INSTRUMENTS-1:0]              size_parity_inhibit,
    output logic                                                   host_book_clear,
    output logic                [         ADDR_W-1:0]              host_book_clear_addr,
    output logic                                                   host_inst_we,
    output logic                [         ADDR_W-1:0]              host_inst_waddr,
    output tbt_book_inst_t                                         host_inst_wdata,
    output logic                                                   host_refresh,
    output logic                [      NUM_LANES-1:0]              host_refresh_lanes,
    output tbt_limit_upd_t      [      NUM_LANES-1:0]              book_lane_limit,
    output tbt_remap_t          [      NUM_LANES-1:0]              book_lane_remap,
    output tbt_slot_upd_t                                          book_risk_slot_upd,
    input  logic                                                   risk_book_slot_done,
    input  logic                                                   price_we,
    input  logic                                                   size_we,
    output logic                                                   inject_price_parity,
    output logic                                                   inject_size_parity,
    output logic                                                   inject_limit_parity,
    output logic                                                   inject_route_parity,
    input  logic                                                   count_band,
    input  logic                                                   count_crossed,
    input  logic                                                   count_parity
);

  // Register offsets
  localparam logic [HOST_ADDR_W-1:0] INST_CHANNEL = 16'h0000;
  localparam logic [HOST_ADDR_W-1:0] INST_SLOTS = 16'h0004;
  localparam logic [HOST_ADDR_W-1:0] INST_BAND_LOW = 16'h0008;
  localparam logic [HOST_ADDR_W-1:0] INST_BAND_HIGH = 16'h000C;
  localparam logic [HOST_ADDR_W-1:0] INST_MAX_QTY = 16'h0010;
  localparam logic [HOST_ADDR_W-1:0] INST_MAX_POSITION = 16'h0014;
  localparam logic [HOST_ADDR_W-1:0] INST_MAX_NOTIONAL_LO = 16'h0018;
  localparam logic [HOST_ADDR_W-1:0] INST_MAX_NOTIONAL_HI = 16'h001C;
  localparam logic [HOST_ADDR_W-1:0] INST_COLLAR_LO = 16'h0020;
  localparam logic [HOST_ADDR_W-1:0] INST_COLLAR_HI = 16'h0024;
  localparam logic [HOST_ADDR_W-1:0] INST_COMMIT = 16'h0030;
  localparam logic [HOST_ADDR_W-1:0] INST_READ = 16'h0034;
  localparam logic [HOST_ADDR_W-1:0] BOOK_READ = 16'h0040;
  localparam logic [HOST_ADDR_W-1:0] BOOK_CLEAR = 16'h0044;
  localparam logic [HOST_ADDR_W-1:0] BOOK_FLAGS = 16'h0048;
  localparam logic [HOST_ADDR_W-1:0] PARITY_INJECT = 16'h004C;
  localparam logic [HOST_ADDR_W-1:0] BOOK_BID_PRICE = 16'h0050;
  localparam logic [HOST_ADDR_W-1:0] BOOK_ASK_PRICE = 16'h0054;
  localparam logic [HOST_ADDR_W-1:0] BOOK_BID_SIZE = 16'h0058;
  localparam logic [HOST_ADDR_W-1:0] BOOK_ASK_SIZE = 16'h005C;
  localparam logic [HOST_ADDR_W-1:0] SPEC_BID_PRICE = 16'h0060;
  localparam logic [HOST_ADDR_W-1:0] SPEC_ASK_PRICE = 16'h0064;
  localparam logic [HOST_ADDR_W-1:0] SPEC_BID_SIZE = 16'h0068;
  localparam logic [HOST_ADDR_W-1:0] SPEC_ASK_SIZE = 16'h006C;
  localparam logic [HOST_ADDR_W-1:0] BAND_COUNT = 16'h0080;
  localparam logic [HOST_ADDR_W-1:0] CROSSED_COUNT = 16'h0084;
  localparam logic [HOST_ADDR_W-1:0] PARITY_COUNT = 16'h0088;

  typedef enum logic [3:0] {
    HOST_IDLE,
    HOST_INST_WAIT,
    HOST_INST_DATA,
    HOST_BOOK_WAIT,
    HOST_BOOK_DATA,
    HOST_BOOK_GROUP,
    HOST_BOOK_SELECT,
    HOST_CLEAR_WAIT,
    HOST_INST_WRITE,
    HOST_MARK_OLD,
    HOST_MARK_NEW,
    HOST_SLOT_WAIT,
    HOST_REFRESH_WAIT,
    HOST_REFRESH_READ,
    HOST_REFRESH_SEND,
    HOST_ANSWER
  } host_state_e;

  host_state_e                           state;
  tbt_book_inst_t                        staging;
  logic                  [   ADDR_W-1:0] target;
  logic                                  target_in_range;
  logic                                  target_valid;
  logic                                  commit;
  tbt_book_commit_mask_t                 mask;
  logic                                  answer_error;
  logic                  [         31:0] answer_data;
  tbt_top_t                              read_committed;
  tbt_top_t                              read_view;
  logic                  [         11:0] read_flags;
  logic                  [         31:0] band_count;
  logic                  [         31:0] crossed_count;
  logic                  [         31:0] parity_count;
  logic                  [          3:0] parity_inject;
  tbt_pair_slot_t        [NUM_LANES-1:0] old_slots;

  assign target_in_range = {1'b0, host_req.wdata[INST_W-1:0]} < (INST_W + 1)'(NUM_INSTRUMENTS);

  // Table accesses
  assign host_inst_re = (state == HOST_INST_WAIT) && !token_busy;
  assign host_inst_raddr = target;
  assign host_book_re = (state == HOST_BOOK_WAIT) && !token_busy && !size_busy && !pipe_busy;
  assign host_book_raddr = target;
  assign host_book_clear = (state == HOST_CLEAR_WAIT) && !token_busy && !size_busy && !pipe_busy;
  assign host_book_clear_addr = target;

  // The entry's valid bit is taken with the table read, so the wide select on
  // target stays off the parity and merge path into staging
  always_ff @(posedge clk) begin
    if (host_inst_re) begin
      target_valid <= inst_valid[target];
    end
  end

  // Commit merge
  logic           inst_old_bad;
  tbt_book_inst_t inst_old;

  logic           inst_old_route_bad;
  logic           inst_old_limit_bad;

  assign inst_old_route_bad = target_valid && (parity_of(
      512'({inst_rdata.entry.channel, inst_rdata.entry.session, inst_rdata.entry.slot})
  ) != inst_rdata.route_parity);
  assign inst_old_limit_bad = target_valid && (parity_of(
      512'({inst_rdata.entry.band_low, inst_rdata.entry.band_high, inst_rdata.entry.limits})
  ) != inst_rdata.limit_parity);
  assign inst_old_bad = inst_old_route_bad || inst_old_limit_bad;

  tbt_book_inst_t merged;

  always_comb begin
    inst_old = (target_valid && !inst_old_bad) ? inst_rdata.entry : '0;
    merged   = inst_old;
    if (mask.channel) begin
      merged.channel = staging.channel;
      merged.session = staging.session;
    end
    if (mask.slots) begin
      merged.slot = staging.slot;
    end
    if (mask.band) begin
      merged.band_low  = staging.band_low;
      merged.band_high = staging.band_high;
    end
    if (mask.max_qty) begin
      merged.limits.max_qty = staging.limits.max_qty;
    end
    if (mask.max_position) begin
      merged.limits.max_position = staging.limits.max_position;
    end
    if (mask.max_notional) begin
      merged.limits.max_notional = staging.limits.max_notional;
    end
    if (mask.collar) begin
      merged.limits.collar = staging.limits.collar;
    end
  end

  assign host_inst_we    = state == HOST_INST_WRITE;
  assign host_inst_waddr = target;

  // The merged entry is written one cycle after the read, which keeps the
  // parity tree off the RAM read path. The old slots stay trusted when only
  // the band or limits fail, so their lanes still get marks.
  always_ff @(posedge clk) begin
    if (state == HOST_INST_DATA) begin
      host_inst_wdata <= merged;
      old_slots       <= (target_valid && !inst_old_route_bad) ? inst_rdata.entry.slot : '0;
    end
  end

  // Lanes whose slot the commit moves
  logic [NUM_LANES-1:0] slot_moved;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      slot_moved[lane] = (old_slots[lane].valid != host_inst_wdata.slot[lane].valid)
          || (old_slots[lane].valid && (old_slots[lane].row != host_inst_wdata.slot[lane].row
                                        || old_slots[lane].leg != host_inst_wdata.slot[lane].leg));
      host_refresh_lanes[lane] = slot_moved[lane] && host_inst_wdata.slot[lane].valid;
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
            && ((state == HOST_MARK_OLD && old_slots[lane].valid)
                || (state == HOST_MARK_NEW && host_inst_wdata.slot[lane].valid));
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (state == HOST_MARK_OLD) begin
        remap_body[lane].row <= old_slots[lane].row;
        remap_body[lane].leg <= old_slots[lane].leg;
      end else if (state == HOST_MARK_NEW) begin
        remap_body[lane].row <= host_inst_wdata.slot[lane].row;
        remap_body[lane].leg <= host_inst_wdata.slot[lane].leg;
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
      slot_upd_valid <= host_inst_we && mask.slots;
    end
  end

  always_ff @(posedge clk) begin
    if (host_inst_we) begin
      slot_upd_body.valid      <= 1'b1;
      slot_upd_body.instrument <= INST_W'(target);
      slot_upd_body.slots      <= host_inst_wdata.slot;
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

  assign limit_send = (host_inst_we && !mask.slots
                       && (mask.max_qty || mask.max_position || mask.max_notional || mask.collar))
      || (state == HOST_SLOT_WAIT && risk_book_slot_done);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_valid <= '0;
    end else begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        limit_valid[lane] <= limit_send && host_inst_wdata.slot[lane].valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (limit_send) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        limit_body[lane].row    <= host_inst_wdata.slot[lane].row;
        limit_body[lane].leg    <= host_inst_wdata.slot[lane].leg;
        limit_body[lane].limits <= host_inst_wdata.limits;
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      book_lane_limit[lane]       = limit_body[lane];
      book_lane_limit[lane].valid = limit_valid[lane];
    end
  end

  // Refresh read, in the first cycle without a token
  assign host_refresh = (state == HOST_REFRESH_WAIT) && !token_busy;

  // Error injection
  assign inject_price_parity = parity_inject[0];
  assign inject_limit_parity = parity_inject[1];
  assign inject_route_parity = parity_inject[2];
  assign inject_size_parity = parity_inject[3];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_inject <= '0;
    end else if (state == HOST_IDLE && host_req.valid && host_req.write
                 && host_req.addr == PARITY_INJECT) begin
      parity_inject <= host_req.wdata[3:0];
    end else begin
      if (price_we) begin
        parity_inject[0] <= 1'b0;
      end
      if (host_inst_we) begin
        parity_inject[2:1] <= 2'b00;
      end
      if (size_we) begin
        parity_inject[3] <= 1'b0;
      end
    end
  end

  // Row read-back. The words are held for a cycle before the slot select and
  // the parity check. The rows' flags are selected in two steps, first within
  // groups of 32 rows and then among the groups, because a single select over
  // every row from the target register did not meet the clock.
  localparam int unsigned GROUP_ROWS = 32;
  localparam int unsigned NUM_GROUPS = (NUM_INSTRUMENTS + GROUP_ROWS - 1) / GROUP_ROWS;
  localparam int unsigned LOW_W = (NUM_INSTRUMENTS > GROUP_ROWS) ? $clog2(GROUP_ROWS) : ADDR_W;

  typedef struct packed {
    logic [EPOCH_W-1:0] epoch;
    logic               parity_inhibit;
    logic               pointer;
    logic               flag;
    logic               valid;
  } row_flags_t;

  tbt_book_word_t                  price_word;
  tbt_book_word_t                  size_word;
  row_flags_t                      price_word_flags;
  row_flags_t                      size_word_flags;
  row_flags_t     [NUM_GROUPS-1:0] price_group_flags;
  row_flags_t     [NUM_GROUPS-1:0] size_group_flags;
  logic           [    ADDR_W-1:0] select_row;
  logic                            price_bad;
  logic                            size_bad;

  // A copy of the target that only the flag select loads
  always_ff @(posedge clk) begin
    if (state == HOST_IDLE && host_req.valid) begin
      select_row <= ADDR_W'(host_req.wdata[INST_W-1:0]);
    end
  end

  always_ff @(posedge clk) begin
    if (state == HOST_BOOK_DATA) begin
      price_word <= price_rdata;
      size_word  <= size_rdata;
      for (int group = 0; group < NUM_GROUPS; group++) begin
        int row;
        row = group * GROUP_ROWS + int'(select_row[LOW_W-1:0]);
        price_group_flags[group] <= '0;
        size_group_flags[group]  <= '0;
        if (row < NUM_INSTRUMENTS) begin
          price_group_flags[group] <= '{
              epoch: price_epoch[row],
              parity_inhibit: price_parity_inhibit[row],
              pointer: price_pointer[row],
              flag: price_flag[row],
              valid: price_valid[row]
          };
          size_group_flags[group] <= '{
              epoch: size_epoch[row],
              parity_inhibit: size_parity_inhibit[row],
              pointer: size_pointer[row],
              flag: size_flag[row],
              valid: size_valid[row]
          };
        end
      end
    end
    if (state == HOST_BOOK_GROUP) begin
      price_word_flags <= price_group_flags[{1'b0, select_row}>>LOW_W];
      size_word_flags  <= size_group_flags[{1'b0, select_row}>>LOW_W];
    end
  end

  assign price_bad = price_word_flags.valid && (parity_of(
      512'({price_word.slot1, price_word.slot0})
  ) != price_word.parity);
  assign size_bad = size_word_flags.valid && (parity_of(
      512'({size_word.slot1, size_word.slot0})
  ) != size_word.parity);

  // Committed copy and newest view of a row, zero when unwritten or bad
  function automatic logic [2*BOOK_HALF_W-1:0] row_copies(input logic [2*BOOK_HALF_W-1:0] slots,
                                                          input logic pointer, input logic flag,
                                                          input logic usable);
    logic [BOOK_HALF_W-1:0] committed;
    logic [BOOK_HALF_W-1:0] view;
    committed = pointer ? slots[2*BOOK_HALF_W-1:BOOK_HALF_W] : slots[BOOK_HALF_W-1:0];
    view = pointer ? slots[BOOK_HALF_W-1:0] : slots[2*BOOK_HALF_W-1:BOOK_HALF_W];
    if (!flag) begin
      view = committed;
    end
    if (!usable) begin
      committed = '0;
      view = '0;
    end
    return {committed, view};
  endfunction

  // Register reads
  function automatic logic [31:0] slot_bits(input tbt_pair_slot_t [NUM_LANES-1:0] slots);
    logic [31:0] bits;
    bits = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      bits[8*lane+:8] = {slots[lane].valid, slots[lane].row, slots[lane].leg};
    end
    return bits;
  endfunction

  logic        read_hit;
  logic [31:0] read_data;

  always_comb begin
    read_hit  = 1'b1;
    read_data = '0;
    case (host_req.addr)
      INST_CHANNEL: read_data = 32'({staging.session, 2'b00, staging.channel});
      INST_SLOTS: read_data = slot_bits(staging.slot);
      INST_BAND_LOW: read_data = staging.band_low;
      INST_BAND_HIGH: read_data = staging.band_high;
      INST_MAX_QTY: read_data = staging.limits.max_qty;
      INST_MAX_POSITION: read_data = staging.limits.max_position;
      INST_MAX_NOTIONAL_LO: read_data = staging.limits.max_notional[31:0];
      INST_MAX_NOTIONAL_HI: read_data = staging.limits.max_notional[63:32];
      INST_COLLAR_LO: read_data = staging.limits.collar[31:0];
      INST_COLLAR_HI: read_data = 32'(staging.limits.collar[HPRICE_W-1:32]);
      BOOK_FLAGS: read_data = 32'(read_flags);
      PARITY_INJECT: read_data = 32'(parity_inject);
      BOOK_BID_PRICE: read_data = read_committed.bid_price;
      BOOK_ASK_PRICE: read_data = read_committed.ask_price;
      BOOK_BID_SIZE: read_data = read_committed.bid_size;
      BOOK_ASK_SIZE: read_data = read_committed.ask_size;
      SPEC_BID_PRICE: read_data = read_view.bid_price;
      SPEC_ASK_PRICE: read_data = read_view.ask_price;
      SPEC_BID_SIZE: read_data = read_view.bid_size;
      SPEC_ASK_SIZE: read_data = read_view.ask_size;
      BAND_COUNT: read_data = band_count;
      CROSSED_COUNT: read_data = crossed_count;
      PARITY_COUNT: read_data = parity_count;
      default: read_hit = 1'b0;
    endcase
  end

  // Request handling
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state        <= HOST_IDLE;
      commit       <= 1'b0;
      mask         <= '0;
      target       <= '0;
      answer_error <= 1'b0;
      answer_data  <= '0;
    end else begin
      case (state)
        HOST_IDLE: begin
          if (host_req.valid) begin
            answer_error <= 1'b0;
            answer_data  <= '0;
            target       <= ADDR_W'(host_req.wdata[INST_W-1:0]);
            state        <= HOST_ANSWER;
            if (host_req.write) begin
              case (host_req.addr)
                INST_CHANNEL, INST_SLOTS, INST_BAND_LOW, INST_BAND_HIGH, INST_MAX_QTY,
                INST_MAX_POSITION, INST_MAX_NOTIONAL_LO, INST_MAX_NOTIONAL_HI, INST_COLLAR_LO,
                INST_COLLAR_HI, PARITY_INJECT:
                ;
                INST_COMMIT, INST_READ: begin
                  commit <= host_req.addr == INST_COMMIT;
                  mask   <= (host_req.addr == INST_COMMIT) ? host_req.wdata[22:16] : '0;
                  if (target_in_range) begin
                    state <= HOST_INST_WAIT;
                  end else begin
                    answer_error <= 1'b1;
                  end
                end
                BOOK_READ, BOOK_CLEAR: begin
                  if (target_in_range) begin
                    state <= (host_req.addr == BOOK_READ) ? HOST_BOOK_WAIT : HOST_CLEAR_WAIT;
                  end else begin
                    answer_error <= 1'b1;
                  end
                end
                default: answer_error <= 1'b1;
              endcase
            end else begin
              answer_data  <= read_data;
              answer_error <= !read_hit;
            end
          end
        end
        HOST_INST_WAIT: begin
          if (host_inst_re) begin
            state <= HOST_INST_DATA;
          end
        end
        HOST_INST_DATA: begin
          answer_error <= inst_old_bad;
          if (!commit) begin
            state <= HOST_ANSWER;
          end else if (mask.slots) begin
            state <= HOST_MARK_OLD;
          end else begin
            state <= HOST_INST_WRITE;
          end
        end
        HOST_MARK_OLD: begin
          state <= HOST_MARK_NEW;
        end
        HOST_MARK_NEW: begin
          state <= HOST_INST_WRITE;
        end
        HOST_INST_WRITE: begin
          state <= mask.slots ? HOST_SLOT_WAIT : HOST_ANSWER;
        end
        HOST_SLOT_WAIT: begin
          if (risk_book_slot_done) begin
            state <= (host_refresh_lanes != '0) ? HOST_REFRESH_WAIT : HOST_ANSWER;
          end
        end
        HOST_REFRESH_WAIT: begin
          if (host_refresh) begin
            state <= HOST_REFRESH_READ;
          end
        end
        HOST_REFRESH_READ: begin
          state <= HOST_REFRESH_SEND;
        end
        HOST_REFRESH_SEND: begin
          state <= HOST_ANSWER;
        end
        HOST_BOOK_WAIT: begin
          if (host_book_re) begin
            state <= HOST_BOOK_DATA;
          end
        end
        HOST_BOOK_DATA: begin
          state <= HOST_BOOK_GROUP;
        end
        HOST_BOOK_GROUP: begin
          state <= HOST_BOOK_SELECT;
        end
        HOST_BOOK_SELECT: begin
          answer_error <= price_bad || size_bad;
          state        <= HOST_ANSWER;
        end
        HOST_CLEAR_WAIT: begin
          if (host_book_clear) begin
            state <= HOST_ANSWER;
          end
        end
        default: begin
          state <= HOST_IDLE;
        end
      endcase
    end
  end

  assign host_rsp.ready = state == HOST_ANSWER;
  assign host_rsp.error = answer_error;
  assign host_rsp.rdata = answer_data;

  // Staging registers, also loaded by INST_READ
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staging <= '0;
    end else if (state == HOST_INST_DATA && !commit && !inst_old_bad) begin
      staging <= inst_old;
    end else if (state == HOST_IDLE && host_req.valid && host_req.write) begin
      case (host_req.addr)
        INST_CHANNEL: begin
          staging.channel <= host_req.wdata[CHANNEL_W-1:0];
          staging.session <= host_req.wdata[4+:SESSION_W];
        end
        INST_SLOTS: begin
          for (int lane = 0; lane < NUM_LANES; lane++) begin
            staging.slot[lane] <= host_req.wdata[8*lane+:8];
          end
        end
        INST_BAND_LOW: staging.band_low <= host_req.wdata;
        INST_BAND_HIGH: staging.band_high <= host_req.wdata;
        INST_MAX_QTY: staging.limits.max_qty <= host_req.wdata;
        INST_MAX_POSITION: staging.limits.max_position <= host_req.wdata;
        INST_MAX_NOTIONAL_LO: staging.limits.max_notional[31:0] <= host_req.wdata;
        INST_MAX_NOTIONAL_HI: staging.limits.max_notional[63:32] <= host_req.wdata;
        INST_COLLAR_LO: staging.limits.collar[31:0] <= host_req.wdata;
        INST_COLLAR_HI: staging.limits.collar[HPRICE_W-1:32] <= host_req.wdata[HPRICE_W-33:0];
        default: ;
      endcase
    end
  end

  // Row read-back registers
  tbt_quote_t      price_committed;
  tbt_quote_t      price_view;
  tbt_book_sizes_t size_committed;
  tbt_book_sizes_t size_view;

  assign {price_committed, price_view} = row_copies(
      {
        price_word.slot1, price_word.slot0
      },
      price_word_flags.pointer,
      price_word_flags.flag,
      price_word_flags.valid && !price_bad
  );
  assign {size_committed, size_view} = row_copies(
      {
        size_word.slot1, size_word.slot0
      },
      size_word_flags.pointer,
      size_word_flags.flag,
      size_word_flags.valid && !size_bad
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_committed <= '0;
      read_view      <= '0;
      read_flags     <= '0;
    end else if (state == HOST_BOOK_SELECT) begin
      read_flags <= {
        size_word_flags.epoch,
        price_word_flags.epoch,
        size_word_flags.parity_inhibit,
        size_word_flags.pointer,
        size_word_flags.flag,
        size_word_flags.valid,
        price_word_flags.parity_inhibit,
        price_word_flags.pointer,
        price_word_flags.flag,
        price_word_flags.valid
      };
      read_committed <= '{
          bid_price: price_committed.bid_price,
          ask_price: price_committed.ask_price,
          bid_size: size_committed.bid_size,
          ask_size: size_committed.ask_size
      };
      read_view <= '{
          bid_price: price_view.bid_price,
          ask_price: price_view.ask_price,
          bid_size: size_view.bid_size,
          ask_size: size_view.ask_size
      };
    end
  end

  // Counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      band_count    <= '0;
      crossed_count <= '0;
      parity_count  <= '0;
    end else begin
      if (count_band) begin
        band_count <= band_count + 1'b1;
      end
      if (count_crossed) begin
        crossed_count <= crossed_count + 1'b1;
      end
      if (count_parity) begin
        parity_count <= parity_count + 1'b1;
      end
    end
  end

endmodule
