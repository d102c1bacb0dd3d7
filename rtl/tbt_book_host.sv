// Host window of the book: instrument staging and commit, row read-back and
// clear of both arrays, counters. Table reads and refreshes take the first
// cycle without a token, under book_ext_hold while the budget of lost cycles
// allows and otherwise at the end of the extractor's stretch. Row reads and
// clears wait for an empty port and pipeline. An access that finds no cycle
// within HOST_WAIT_CYCLES of its request answers with an error and changes
// nothing. A commit that selects the slots also runs the leg remap: marks to
// the lanes, the slot copy to the risk gate and the limit fan-out, then it
// answers, and one refresh read through the token pipeline follows before the
// next request is taken.
module tbt_book_host
  import tbt_pkg::*;
  import tbt_book_pkg::*;
#(
    parameter  int unsigned NUM_INSTRUMENTS = tbt_pkg::NUM_INSTRUMENTS,
    parameter  int unsigned NUM_LANES       = tbt_pkg::NUM_LANES,
    localparam int unsigned ADDR_W          = (NUM_INSTRUMENTS > 1) ? $clog2(NUM_INSTRUMENTS) : 1,
    localparam int unsigned LOW_W           = (ADDR_W + 1) / 2,
    localparam int unsigned LOW_ROWS        = 1 << LOW_W,
    localparam int unsigned HIGH_ROWS       = 1 << (ADDR_W - LOW_W)
) (
    input  logic                                                   clk,
    input  logic                                                   rst_n,
    input  tbt_host_req_t                                          host_req,
    output tbt_host_rsp_t                                          host_rsp,
    input  logic                                                   token_busy,
    input  logic                                                   verdict_bad,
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
    output logic                [         ADDR_W-1:0]              host_band_waddr,
    output logic                [       LOW_ROWS-1:0]              host_inst_wlow,
    output logic                [      HIGH_ROWS-1:0]              host_inst_whigh,
    output tbt_book_inst_t                                         host_inst_wdata,
    output logic                                                   host_refresh,
    output logic                                                   book_ext_hold,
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
    output logic                                                   inject_copy_parity,
    output logic                                                   inject_band_parity,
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
    HOST_ANSWER
  } host_state_e;

  typedef enum logic [1:0] {
    REFRESH_IDLE,
    REFRESH_WAIT,
    REFRESH_READ,
    REFRESH_SEND
  } refresh_state_e;

  host_state_e                           state;
  refresh_state_e                        refresh_state;
  tbt_book_inst_t                        staging;
  logic                                  request_take;
  logic                  [   ADDR_W-1:0] request_row;
  logic                  [   ADDR_W-1:0] inst_row;
  logic                  [   ADDR_W-1:0] write_row;
  logic                  [   ADDR_W-1:0] valid_row;
  logic                  [   ADDR_W-1:0] book_row;
  logic                  [   ADDR_W-1:0] select_row;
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
  logic                  [          5:0] parity_inject;
  tbt_pair_slot_t        [NUM_LANES-1:0] old_slots;

  assign target_in_range = {1'b0, host_req.wdata[INST_W-1:0]} < (INST_W + 1)'(NUM_INSTRUMENTS);
  assign request_take = state == HOST_IDLE && host_req.valid && refresh_state == REFRESH_IDLE;
  assign request_row = ADDR_W'(host_req.wdata[INST_W-1:0]);

  // Age of the request on the port, from the first cycle it is shown. An access
  // still without its cycle when the age reaches HOST_WAIT_CYCLES - 1 gives up
  // and answers with an error in the next cycle.
  localparam int unsigned AGE_W = $clog2(HOST_WAIT_CYCLES);

  logic [AGE_W-1:0] request_age;
  logic             wait_over;

  assign wait_over = request_age == AGE_W'(HOST_WAIT_CYCLES - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_age <= '0;
    end else if (!host_req.valid || host_rsp.ready) begin
      request_age <= '0;
    end else if (!wait_over) begin
      request_age <= request_age + 1'b1;
    end
  end

  // Instrument number copies. Each group of readers has its own copy, loaded
  // only by the commands that use it, so no copy drives more than one wide
  // decode or select. The different loads also keep synthesis from joining
  // the copies again.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inst_row <= '0;
    end else if (request_take && host_req.write
                 && (host_req.addr == INST_COMMIT || host_req.addr == INST_READ)) begin
      inst_row <= request_row;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      book_row <= '0;
    end else if (request_take && host_req.write
                 && (host_req.addr == BOOK_READ || host_req.addr == BOOK_CLEAR
                     || host_req.addr == INST_COMMIT)) begin
      book_row <= request_row;
    end
  end

  // The entry write also takes the row number as two one-hot halves, so the
  // entry valid bits and channel copies need one AND gate each
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_row       <= '0;
      host_inst_wlow  <= '0;
      host_inst_whigh <= '0;
    end else if (state == HOST_INST_DATA) begin
      write_row       <= inst_row;
      host_inst_wlow  <= LOW_ROWS'(1) << inst_row[LOW_W-1:0];
      host_inst_whigh <= HIGH_ROWS'(1) << (inst_row >> LOW_W);
    end
  end

  // The size path's band copy and its forwarding compare take a row number
  // of their own, so they add no load to the instrument RAM's write address.
  // It loads on commits only, which keeps synthesis from joining it with
  // write_row.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_band_waddr <= '0;
    end else if (state == HOST_INST_DATA && commit) begin
      host_band_waddr <= inst_row;
    end
  end

  always_ff @(posedge clk) begin
    if (request_take) begin
      valid_row <= request_row;
    end
  end

  always_ff @(posedge clk) begin
    if (request_take && host_req.write && host_req.addr == BOOK_READ) begin
      select_row <= request_row;
    end
  end

  // Cycles lost to the hold. A cycle is lost when the cycle before showed a token under
  // the hold and this one shows none, so the host takes a cycle a waiting token could
  // have had. A stretch ends in a cycle without a token that was not kept and follows an
  // empty bad mask, because only then are all the extractor's queues known to be empty.
  logic       kept;
  logic       bad_last;
  logic       stretch_end;
  logic [1:0] lost_count;
  logic [1:0] lost_now;
  logic       budget_one;
  logic       budget_two;

  assign stretch_end = !token_busy && !kept && !bad_last;
  assign lost_now = stretch_end ? 2'd0 : lost_count + 2'(kept && !token_busy);
  assign budget_one = lost_now < 2'd2;
  assign budget_two = lost_now == 2'd0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kept       <= 1'b0;
      bad_last   <= 1'b0;
      lost_count <= '0;
    end else begin
      kept       <= book_ext_hold && token_busy;
      bad_last   <= verdict_bad;
      lost_count <= lost_now;
    end
  end

  // An access without the hold takes the stretch's end only, which costs nothing and
  // gives the budget back. Such an access never follows a kept cycle.
  logic host_free;

  assign host_free = !token_busy && (book_ext_hold || !(kept || bad_last));

  // Table accesses
  assign host_inst_re = (state == HOST_INST_WAIT) && host_free;
  assign host_inst_raddr = inst_row;
  assign host_book_re = (state == HOST_BOOK_WAIT) && !token_busy && !size_busy && !pipe_busy;
  assign host_book_raddr = book_row;
  assign host_book_clear = (state == HOST_CLEAR_WAIT) && !token_busy && !size_busy && !pipe_busy;
  assign host_book_clear_addr = book_row;

  // The entry's valid bit is taken with the table read, so the wide select
  // stays off the parity and merge path into staging
  always_ff @(posedge clk) begin
    if (host_inst_re) begin
      target_valid <= inst_valid[valid_row];
    end
  end

  // Commit merge. The route part comes from whichever copy has good parity,
  // and only a fault in both copies leaves it untrusted.
  logic            inst_old_bad;
  tbt_book_inst_t  inst_old;
  tbt_book_route_t inst_old_route;
  logic            inst_old_first_bad;
  logic            inst_old_copy_bad;
  logic            inst_old_route_bad;
  logic            inst_old_limit_bad;

  assign inst_old_first_bad = target_valid && (parity_of(
      512'(inst_rdata.entry.route)
  ) != inst_rdata.route_parity);
  assign inst_old_copy_bad = target_valid && (parity_of(
      512'(inst_rdata.route_copy)
  ) != inst_rdata.copy_parity);
  assign inst_old_route_bad = inst_old_first_bad && inst_old_copy_bad;
  assign inst_old_limit_bad = target_valid && (parity_of(
      512'({inst_rdata.entry.band_low, inst_rdata.entry.band_high, inst_rdata.entry.limits})
  ) != inst_rdata.limit_parity);
  assign inst_old_bad = inst_old_first_bad || inst_old_copy_bad || inst_old_limit_bad;
  assign inst_old_route = inst_old_first_bad ? inst_rdata.route_copy : inst_rdata.entry.route;

  tbt_book_inst_t merged;

  always_comb begin
    inst_old = '0;
    if (target_valid && !inst_old_route_bad) begin
      inst_old.route = inst_old_route;
    end
    if (target_valid && !inst_old_limit_bad) begin
      inst_old.band_low  = inst_rdata.entry.band_low;
      inst_old.band_high = inst_rdata.entry.band_high;
      inst_old.limits    = inst_rdata.entry.limits;
    end
    merged = inst_old;
    if (mask.channel) begin
      merged.route.channel = staging.route.channel;
      merged.route.session = staging.route.session;
    end
    if (mask.slots) begin
      merged.route.slot = staging.route.slot;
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
  assign host_inst_waddr = write_row;

  // The merged entry is written one cycle after the read, which keeps the
  // parity tree off the RAM read path. The old slots stay trusted when only
  // the band or limits fail, so their lanes still get marks.
  always_ff @(posedge clk) begin
    if (state == HOST_INST_DATA) begin
      host_inst_wdata <= merged;
      old_slots       <= inst_old.route.slot[NUM_LANES-1:0];
    end
  end

  // Leg remap
  tbt_book_remap #(
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS),
      .NUM_LANES      (NUM_LANES)
  ) u_remap (
      .clk                (clk),
      .rst_n              (rst_n),
      .mark_old           (state == HOST_MARK_OLD),
      .mark_new           (state == HOST_MARK_NEW),
      .slot_wait          (state == HOST_SLOT_WAIT),
      .commit_slots       (mask.slots),
      .commit_limits      (mask.max_qty || mask.max_position || mask.max_notional || mask.collar),
      .old_slots          (old_slots),
      .host_inst_we       (host_inst_we),
      .host_inst_waddr    (write_row),
      .new_slots          (host_inst_wdata.route.slot),
      .new_limits         (host_inst_wdata.limits),
      .host_refresh_lanes (host_refresh_lanes),
      .book_lane_remap    (book_lane_remap),
      .book_risk_slot_upd (book_risk_slot_upd),
      .risk_book_slot_done(risk_book_slot_done),
      .book_lane_limit    (book_lane_limit)
  );

  // Refresh read
  assign host_refresh = (refresh_state == REFRESH_WAIT) && host_free;

  // The hold is raised for an access that has the budget, and then stays set until the
  // access takes its cycle or gives up, that cycle included. A commit's table read needs
  // two cycles left, so that its refresh always has one. The hold comes from a flop of
  // its own so that the extractor sees it early in the cycle.
  logic hold_next;

  always_comb begin
    case (state)
      HOST_IDLE:
      hold_next = request_take && host_req.write && target_in_range && !wait_over
          && (((host_req.addr == INST_COMMIT) && budget_two)
              || ((host_req.addr == INST_READ) && budget_one));
      HOST_INST_WAIT: hold_next = book_ext_hold && !host_inst_re && !wait_over;
      HOST_SLOT_WAIT: hold_next = risk_book_slot_done && (host_refresh_lanes != '0) && budget_one;
      default: hold_next = 1'b0;
    endcase
    if (refresh_state == REFRESH_WAIT) begin
      hold_next = book_ext_hold && !host_refresh;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      book_ext_hold <= 1'b0;
    end else begin
      book_ext_hold <= hold_next;
    end
  end

  // Error injection
  assign inject_price_parity = parity_inject[0];
  assign inject_limit_parity = parity_inject[1];
  assign inject_route_parity = parity_inject[2];
  assign inject_size_parity  = parity_inject[3];
  assign inject_copy_parity  = parity_inject[4];

  // The size path's band copy belongs to the band and limits part, so the
  // limits bit reaches it too. Bit 5 reaches the copy alone.
  assign inject_band_parity  = parity_inject[1] || parity_inject[5];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_inject <= '0;
    end else if (request_take && host_req.write && host_req.addr == PARITY_INJECT) begin
      parity_inject <= host_req.wdata[5:0];
    end else begin
      if (price_we) begin
        parity_inject[0] <= 1'b0;
      end
      if (host_inst_we) begin
        parity_inject[2:1] <= 2'b00;
        parity_inject[5:4] <= 2'b00;
      end
      if (size_we) begin
        parity_inject[3] <= 1'b0;
      end
    end
  end

  // Row read-back
  logic read_bad;

  tbt_book_readback #(
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS)
  ) u_readback (
      .clk                 (clk),
      .rst_n               (rst_n),
      .word_load           (state == HOST_BOOK_DATA),
      .group_load          (state == HOST_BOOK_GROUP),
      .select_load         (state == HOST_BOOK_SELECT),
      .select_row          (select_row),
      .price_rdata         (price_rdata),
      .price_valid         (price_valid),
      .price_pointer       (price_pointer),
      .price_flag          (price_flag),
      .price_epoch         (price_epoch),
      .price_parity_inhibit(price_parity_inhibit),
      .size_rdata          (size_rdata),
      .size_valid          (size_valid),
      .size_pointer        (size_pointer),
      .size_flag           (size_flag),
      .size_epoch          (size_epoch),
      .size_parity_inhibit (size_parity_inhibit),
      .read_bad            (read_bad),
      .read_committed      (read_committed),
      .read_view           (read_view),
      .read_flags          (read_flags)
  );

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
      INST_CHANNEL: read_data = 32'({staging.route.session, 2'b00, staging.route.channel});
      INST_SLOTS: read_data = slot_bits(staging.route.slot[NUM_LANES-1:0]);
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

  // Request handling. A request held back by an owed refresh, or taken too
  // late for its cycle, gives up in the same way as one that waited for it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state        <= HOST_IDLE;
      commit       <= 1'b0;
      mask         <= '0;
      answer_error <= 1'b0;
      answer_data  <= '0;
    end else begin
      case (state)
        HOST_IDLE: begin
          if (request_take) begin
            answer_error <= 1'b0;
            answer_data  <= '0;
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
                  if (target_in_range && !wait_over) begin
                    state <= HOST_INST_WAIT;
                  end else begin
                    answer_error <= 1'b1;
                  end
                end
                BOOK_READ, BOOK_CLEAR: begin
                  if (target_in_range && !wait_over) begin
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
          end else if (host_req.valid && wait_over) begin
            answer_error <= 1'b1;
            answer_data  <= '0;
            state        <= HOST_ANSWER;
          end
        end
        HOST_INST_WAIT: begin
          if (host_inst_re) begin
            state <= HOST_INST_DATA;
          end else if (wait_over) begin
            answer_error <= 1'b1;
            state        <= HOST_ANSWER;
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
            state <= HOST_ANSWER;
          end
        end
        HOST_BOOK_WAIT: begin
          if (host_book_re) begin
            state <= HOST_BOOK_DATA;
          end else if (wait_over) begin
            answer_error <= 1'b1;
            state        <= HOST_ANSWER;
          end
        end
        HOST_BOOK_DATA: begin
          state <= HOST_BOOK_GROUP;
        end
        HOST_BOOK_GROUP: begin
          state <= HOST_BOOK_SELECT;
        end
        HOST_BOOK_SELECT: begin
          answer_error <= read_bad;
          state        <= HOST_ANSWER;
        end
        HOST_CLEAR_WAIT: begin
          if (host_book_clear) begin
            state <= HOST_ANSWER;
          end else if (wait_over) begin
            answer_error <= 1'b1;
            state        <= HOST_ANSWER;
          end
        end
        default: begin
          state <= HOST_IDLE;
        end
      endcase
    end
  end

  // Refresh of a slot commit, after the commit's answer. The next request waits
  // until the record is out.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refresh_state <= REFRESH_IDLE;
    end else begin
      case (refresh_state)
        REFRESH_IDLE: begin
          if (state == HOST_SLOT_WAIT && risk_book_slot_done && host_refresh_lanes != '0) begin
            refresh_state <= REFRESH_WAIT;
          end
        end
        REFRESH_WAIT: begin
          if (host_refresh) begin
            refresh_state <= REFRESH_READ;
          end
        end
        REFRESH_READ: begin
          refresh_state <= REFRESH_SEND;
        end
        default: begin
          refresh_state <= REFRESH_IDLE;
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
    end else if (request_take && host_req.write) begin
      case (host_req.addr)
        INST_CHANNEL: begin
          staging.route.channel <= host_req.wdata[CHANNEL_W-1:0];
          staging.route.session <= host_req.wdata[4+:SESSION_W];
        end
        INST_SLOTS: begin
          for (int lane = 0; lane < NUM_LANES; lane++) begin
            staging.route.slot[lane] <= host_req.wdata[8*lane+:8];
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
