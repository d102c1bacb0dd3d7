// Speculative top of book. A price token reads its instrument entry and its
// price row in its first cycle, merges into the newest view of the row in the
// second, and shows the result to every lane in the third while the row write
// is decided against that cycle's verdict. Sizes come on their own port and go
// through a second array of the same shape, which only the host reads. A leg
// remap sends its refresh down the price pipeline as a read that merges
// nothing and writes nothing, in a cycle without a token that book_ext_hold
// keeps free of waiting tokens when the budget of lost cycles allows.
module tbt_book
  import tbt_pkg::*;
  import tbt_book_pkg::*;
#(
    parameter int unsigned NUM_INSTRUMENTS = tbt_pkg::NUM_INSTRUMENTS,
    parameter int unsigned NUM_LANES       = tbt_pkg::NUM_LANES
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  tbt_host_req_t                   host_req,
    output tbt_host_rsp_t                   host_rsp,
    output tbt_event_t                      evt,
    output logic                            evt_valid,
    input  logic                            evt_ready,
    output tbt_unit_drop_t                  evt_drop,
    input  tbt_msg_token_t                  ext_book_token,
    input  tbt_size_token_t                 ext_book_size,
    output logic                            book_ext_hold,
    input  tbt_verdict_t                    arb_all_verdict,
    output tbt_book_lane_t  [NUM_LANES-1:0] book_lane_msg,
    output tbt_limit_upd_t  [NUM_LANES-1:0] book_lane_limit,
    output tbt_remap_t      [NUM_LANES-1:0] book_lane_remap,
    output tbt_slot_upd_t                   book_risk_slot_upd,
    input  logic                            risk_book_slot_done,
    output tbt_book_stat_t                  book_time_stat
);

  localparam int unsigned ADDR_W = (NUM_INSTRUMENTS > 1) ? $clog2(NUM_INSTRUMENTS) : 1;
  localparam int unsigned LOW_W = (ADDR_W + 1) / 2;
  localparam int unsigned LOW_ROWS = 1 << LOW_W;
  localparam int unsigned HIGH_ROWS = 1 << (ADDR_W - LOW_W);

  // Host side of the window, defined in tbt_book_host
  logic                                                host_inst_re;
  logic           [         ADDR_W-1:0]                host_inst_raddr;
  logic                                                host_book_re;
  logic           [         ADDR_W-1:0]                host_book_raddr;
  logic                                                host_book_clear;
  logic           [         ADDR_W-1:0]                host_book_clear_addr;
  logic                                                host_inst_we;
  logic           [         ADDR_W-1:0]                host_inst_waddr;
  logic           [         ADDR_W-1:0]                host_band_waddr;
  logic           [       LOW_ROWS-1:0]                host_inst_wlow;
  logic           [      HIGH_ROWS-1:0]                host_inst_whigh;
  tbt_book_inst_t                                      host_inst_wdata;
  logic                                                host_refresh;
  logic           [      NUM_LANES-1:0]                host_refresh_lanes;
  logic                                                inject_price_parity;
  logic                                                inject_size_parity;
  logic                                                inject_limit_parity;
  logic                                                inject_route_parity;
  logic                                                inject_copy_parity;
  logic                                                inject_band_parity;

  // Per-row state of both arrays
  logic           [NUM_INSTRUMENTS-1:0]                price_valid;
  logic           [NUM_INSTRUMENTS-1:0]                price_pointer;
  logic           [NUM_INSTRUMENTS-1:0]                price_flag;
  logic           [NUM_INSTRUMENTS-1:0][  EPOCH_W-1:0] price_epoch;
  logic           [NUM_INSTRUMENTS-1:0]                price_parity_inhibit;
  logic           [NUM_INSTRUMENTS-1:0]                size_valid;
  logic           [NUM_INSTRUMENTS-1:0]                size_pointer;
  logic           [NUM_INSTRUMENTS-1:0]                size_flag;
  logic           [NUM_INSTRUMENTS-1:0][  EPOCH_W-1:0] size_epoch;
  logic           [NUM_INSTRUMENTS-1:0]                size_parity_inhibit;

  // Entry valid bits and a flop copy of each entry's channel for the size path
  logic           [NUM_INSTRUMENTS-1:0]                inst_valid;
  logic           [NUM_INSTRUMENTS-1:0][CHANNEL_W-1:0] inst_channel;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inst_valid   <= '0;
      inst_channel <= '0;
    end else if (host_inst_we) begin
      for (int entry = 0; entry < NUM_INSTRUMENTS; entry++) begin
        if (host_inst_wlow[entry&(LOW_ROWS-1)] && host_inst_whigh[entry>>LOW_W]) begin
          inst_valid[entry]   <= 1'b1;
          inst_channel[entry] <= host_inst_wdata.route.channel;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cycle 6: table reads of a price token

  logic                             token_in_range;
  logic                             token_squash;
  logic                             token_take;
  logic                             token_open;
  logic                             inst_re;
  logic                [ADDR_W-1:0] inst_raddr;
  tbt_book_inst_word_t              inst_rdata;

  assign token_in_range = {1'b0, ext_book_token.instrument} < (INST_W + 1)'(NUM_INSTRUMENTS);
  assign token_squash = ext_book_token.open && arb_all_verdict.bad[ext_book_token.epoch];
  assign token_open = ext_book_token.open && !arb_all_verdict.good[ext_book_token.epoch];
  assign token_take = ext_book_token.valid && token_in_range && !token_squash;

  // A table read or a refresh takes only a cycle without a token, so the RAM
  // address follows the port's valid bit alone, and the verdict stays off it
  assign inst_re = token_take || host_inst_re;
  assign inst_raddr = ext_book_token.valid ? ADDR_W'(ext_book_token.instrument) : host_inst_raddr;

  // A refresh enters as a token that carries no price, so the merge leaves
  // the row as it is
  logic                        read_take;
  logic                        price_re;
  logic           [ADDR_W-1:0] price_raddr;
  tbt_msg_token_t              read_token;

  assign read_take   = token_take || host_refresh;
  assign price_re    = read_take || host_book_re;
  assign price_raddr = ext_book_token.valid ? ADDR_W'(ext_book_token.instrument) : host_book_raddr;

  // The forwarding compares get an address of their own, which the select on
  // the taken token keeps apart from the heavily loaded RAM address
  logic [ADDR_W-1:0] read_addr;

  assign read_addr = token_take ? ADDR_W'(ext_book_token.instrument) : host_book_raddr;

  always_comb begin
    read_token      = ext_book_token;
    read_token.open = token_open;
    if (!token_take) begin
      read_token            = '0;
      read_token.instrument = INST_W'(host_book_raddr);
    end
  end

  tbt_book_inst_word_t host_inst_wword;

  assign host_inst_wword.entry = host_inst_wdata;
  assign host_inst_wword.route_parity = parity_of(
      512'(host_inst_wdata.route)
  ) ^ inject_route_parity;
  assign host_inst_wword.limit_parity = parity_of(
      512'({host_inst_wdata.band_low, host_inst_wdata.band_high, host_inst_wdata.limits})
  ) ^ inject_limit_parity;
  assign host_inst_wword.route_copy = host_inst_wdata.route;
  assign host_inst_wword.copy_parity = parity_of(512'(host_inst_wdata.route)) ^ inject_copy_parity;

  tbt_ram_1r1w #(
      .DEPTH(NUM_INSTRUMENTS),
      .WIDTH($bits(tbt_book_inst_word_t))
  ) u_inst_ram (
      .clk  (clk),
      .we   (host_inst_we),
      .waddr(host_inst_waddr),
      .wdata(host_inst_wword),
      .re   (inst_re),
      .raddr(inst_raddr),
      .rdata(inst_rdata)
  );

  // ---------------------------------------------------------------------------
  // Cycle 7: merge of a price token

  tbt_msg_token_t s1_token;
  tbt_msg_token_t s1_token_body;
  logic           s1_token_valid;
  logic           s1_refresh;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_token_valid <= 1'b0;
      s1_refresh     <= 1'b0;
    end else begin
      s1_token_valid <= token_take;
      s1_refresh     <= host_refresh;
    end
  end

  always_ff @(posedge clk) begin
    if (read_take) begin
      s1_token_body <= read_token;
    end
  end

  always_comb begin
    s1_token       = s1_token_body;
    s1_token.valid = s1_token_valid;
  end

  logic [ADDR_W-1:0] s1_addr;
  assign s1_addr = ADDR_W'(s1_token.instrument);

  // Instrument entry, with the host write of the read cycle forwarded
  logic                        inst_fwd_valid;
  logic           [ADDR_W-1:0] inst_fwd_addr;
  tbt_book_inst_t              inst_fwd_entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inst_fwd_valid <= 1'b0;
    end else begin
      inst_fwd_valid <= host_inst_we;
    end
  end

  always_ff @(posedge clk) begin
    if (host_inst_we) begin
      inst_fwd_addr  <= host_inst_waddr;
      inst_fwd_entry <= host_inst_wdata;
    end
  end

  logic            s1_inst_forwarded;
  tbt_book_inst_t  s1_inst;
  tbt_book_route_t s1_route;
  logic            s1_route_checked;
  logic            s1_first_bad;
  logic            s1_copy_bad;
  logic            s1_route_error;
  logic            s1_route_fault;
  logic            s1_limit_parity;
  logic            s1_limit_error;
  logic            s1_foreign;
  logic            s1_inst_ok;

  // Route part from whichever copy has good parity. Both copies failing
  // leaves no trusted channel or slots, so the token is dropped.
  assign s1_inst_forwarded = inst_fwd_valid && (inst_fwd_addr == s1_addr);
  assign s1_route_checked = s1_token.valid && !s1_inst_forwarded && inst_valid[s1_addr];
  assign s1_first_bad = parity_of(512'(inst_rdata.entry.route)) != inst_rdata.route_parity;
  assign s1_copy_bad = parity_of(512'(inst_rdata.route_copy)) != inst_rdata.copy_parity;
  assign s1_route_error = s1_route_checked && s1_first_bad && s1_copy_bad;
  assign s1_route = s1_first_bad ? inst_rdata.route_copy : inst_rdata.entry.route;

  always_comb begin
    s1_inst = inst_rdata.entry;
    s1_inst.route = s1_route;
    if (s1_inst_forwarded) begin
      s1_inst = inst_fwd_entry;
    end
  end

  assign s1_limit_parity = s1_token.valid && !s1_inst_forwarded && inst_valid[s1_addr] && (parity_of(
      512'({inst_rdata.entry.band_low, inst_rdata.entry.band_high, inst_rdata.entry.limits})
  ) != inst_rdata.limit_parity);

  // A token of another channel is dropped before the row is looked at. Only
  // the parity over the channel itself goes ahead of it.
  assign s1_foreign = s1_token.valid && inst_valid[s1_addr] && !s1_route_error
      && (s1_inst.route.channel != s1_token.channel);
  assign s1_limit_error = s1_limit_parity && !s1_foreign;
  assign s1_route_fault = s1_route_checked && (s1_first_bad != s1_copy_bad) && !s1_foreign;
  assign s1_inst_ok = inst_valid[s1_addr] && !s1_route_error && !s1_limit_error && !s1_foreign;

  // Epoch of the token after this cycle's verdict
  logic s1_squash;
  logic s1_open;
  logic s1_live;

  assign s1_squash = s1_token.open && arb_all_verdict.bad[s1_token.epoch];
  assign s1_open   = s1_token.open && !arb_all_verdict.good[s1_token.epoch];
  assign s1_live   = s1_token.valid && !s1_squash;

  // Fields the token carries, and the band check
  logic s1_bid_priced;
  logic s1_ask_priced;
  logic s1_band_fail;

  assign s1_bid_priced = (s1_token.kind == TOK_TWO_SIDED)
      || (s1_token.kind == TOK_ONE_SIDED && s1_token.side == SIDE_BID);
  assign s1_ask_priced = (s1_token.kind == TOK_TWO_SIDED)
      || (s1_token.kind == TOK_ONE_SIDED && s1_token.side == SIDE_ASK);
  assign s1_band_fail =
      (s1_bid_priced && (s1_token.bid_price < s1_inst.band_low || s1_token.bid_price > s1_inst.band_high))
      || (s1_ask_priced && (s1_token.ask_price < s1_inst.band_low || s1_token.ask_price > s1_inst.band_high));

  logic                              s1_price_check;
  logic                              s1_price_take;
  logic            [BOOK_HALF_W-1:0] s1_price_mask;
  tbt_quote_t                        s1_price_data;
  tbt_book_state_t                   s1_price_base;
  tbt_quote_t                        s1_new_view;
  tbt_quote_t                        s1_new_committed;
  logic                              s1_price_parity_error;
  logic                              s1_parity_inhibit;
  logic                              price_we;
  logic                              price_busy;
  tbt_book_word_t                    price_rdata;

  assign s1_price_check = (s1_live && !s1_foreign) || s1_refresh;
  assign s1_price_take = s1_live && s1_inst_ok && !s1_band_fail;
  assign s1_price_mask = {
    {PRICE_W{s1_bid_priced && !s1_refresh}}, {PRICE_W{s1_ask_priced && !s1_refresh}}
  };
  assign s1_price_data = '{bid_price: s1_token.bid_price, ask_price: s1_token.ask_price};

  tbt_book_array #(
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS)
  ) u_price (
      .clk               (clk),
      .rst_n             (rst_n),
      .verdict           (arb_all_verdict),
      .ram_re            (price_re),
      .ram_raddr         (price_raddr),
      .read_valid        (read_take),
      .read_addr         (read_addr),
      .ram_rdata         (price_rdata),
      .s1_check          (s1_price_check),
      .s1_take           (s1_price_take),
      .s1_open           (s1_open && !s1_refresh),
      .s1_epoch          (s1_token.epoch),
      .s1_mask           (s1_price_mask),
      .s1_data           (s1_price_data),
      .s1_base           (s1_price_base),
      .s1_new_top        ({s1_new_view, s1_new_committed}),
      .s1_parity_error   (s1_price_parity_error),
      .s1_parity_inhibit (s1_parity_inhibit),
      .inject_parity     (inject_price_parity),
      .ram_we            (price_we),
      .host_clear        (host_book_clear),
      .host_clear_addr   (host_book_clear_addr),
      .row_valid         (price_valid),
      .row_pointer       (price_pointer),
      .row_flag          (price_flag),
      .row_epoch         (price_epoch),
      .row_parity_inhibit(price_parity_inhibit),
      .busy              (price_busy)
  );

  // A token whose entry fails only in the band or limits is not merged, but
  // its slots are good, so it still tells the lanes to inhibit the leg
  logic       s1_inhibit_only;
  tbt_quote_t s1_top;
  tbt_quote_t s1_committed;
  tbt_quote_t s1_base_top;
  logic       s1_crossed;
  logic       s1_newly_crossed;

  assign s1_inhibit_only = s1_live && inst_valid[s1_addr] && !s1_route_error && s1_limit_error;
  assign s1_base_top = s1_price_base.view;
  assign s1_top = s1_limit_error ? s1_price_base.view : s1_new_view;
  assign s1_committed = s1_limit_error ? s1_price_base.committed : s1_new_committed;
  assign s1_crossed = top_crossed(s1_top.bid_price, s1_top.ask_price);
  assign s1_newly_crossed = s1_crossed && !top_crossed(
      s1_base_top.bid_price, s1_base_top.ask_price
  );

  // ---------------------------------------------------------------------------
  // Cycle 8: lane messages

  logic                           msg_valid;
  logic           [NUM_LANES-1:0] refresh_valid;
  tbt_book_lane_t [NUM_LANES-1:0] msg_body;
  logic           [CHANNEL_W-1:0] s1_msg_channel;
  logic           [SESSION_W-1:0] s1_msg_session;
  tbt_pair_slot_t [NUM_LANES-1:0] s1_msg_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msg_valid     <= 1'b0;
      refresh_valid <= '0;
    end else begin
      msg_valid     <= s1_price_take || s1_inhibit_only;
      refresh_valid <= s1_refresh ? host_refresh_lanes : '0;
    end
  end

  // A refresh takes the entry the host is committing, not the table
  assign s1_msg_channel = s1_refresh ? host_inst_wdata.route.channel : s1_inst.route.channel;
  assign s1_msg_session = s1_refresh ? host_inst_wdata.route.session : s1_inst.route.session;
  assign s1_msg_slot = s1_refresh ? host_inst_wdata.route.slot[NUM_LANES-1:0]
      : s1_inst.route.slot[NUM_LANES-1:0];

  always_ff @(posedge clk) begin
    if (s1_token.valid || s1_refresh) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        msg_body[lane].valid <= 1'b1;
        msg_body[lane].early <= s1_token.early;
        msg_body[lane].epoch <= s1_refresh ? s1_price_base.epoch : s1_token.epoch;
        msg_body[lane].open <= s1_refresh ? s1_price_base.flagged : s1_open;
        msg_body[lane].channel <= s1_msg_channel;
        msg_body[lane].replay <= s1_token.replay;
        msg_body[lane].stamp <= s1_token.stamp;
        msg_body[lane].instrument <= s1_token.instrument;
        msg_body[lane].session <= s1_msg_session;
        msg_body[lane].slot <= s1_msg_slot[lane];
        msg_body[lane].inhibit <= s1_crossed || s1_parity_inhibit || s1_limit_error
            || s1_route_fault;
        msg_body[lane].refresh <= s1_refresh;
        msg_body[lane].speculative <= s1_refresh && s1_price_base.flagged;
        msg_body[lane].top <= s1_top;
        msg_body[lane].committed <= s1_committed;
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      book_lane_msg[lane]       = msg_body[lane];
      book_lane_msg[lane].valid = msg_valid || refresh_valid[lane];
    end
  end

  // ---------------------------------------------------------------------------
  // Size path

  logic                size_we;
  logic                size_busy;
  tbt_book_word_t      size_rdata;
  tbt_event_t          s2_size_event;
  logic                s2_size_event_valid;
  tbt_book_band_word_t host_band_wword;

  assign host_band_wword.band_low = host_inst_wdata.band_low;
  assign host_band_wword.band_high = host_inst_wdata.band_high;
  assign host_band_wword.parity = parity_of(
      512'({host_inst_wdata.band_low, host_inst_wdata.band_high})
  ) ^ inject_band_parity;

  tbt_book_size #(
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS)
  ) u_sizes (
      .clk                 (clk),
      .rst_n               (rst_n),
      .verdict             (arb_all_verdict),
      .ext_book_size       (ext_book_size),
      .inst_valid          (inst_valid),
      .inst_channel        (inst_channel),
      .band_we             (host_inst_we),
      .band_waddr          (host_band_waddr),
      .band_wdata          (host_band_wword),
      .host_book_re        (host_book_re),
      .host_book_raddr     (host_book_raddr),
      .host_book_clear     (host_book_clear),
      .host_book_clear_addr(host_book_clear_addr),
      .inject_parity       (inject_size_parity),
      .size_rdata          (size_rdata),
      .size_valid          (size_valid),
      .size_pointer        (size_pointer),
      .size_flag           (size_flag),
      .size_epoch          (size_epoch),
      .size_parity_inhibit (size_parity_inhibit),
      .size_we             (size_we),
      .size_busy           (size_busy),
      .s2_size_event       (s2_size_event),
      .s2_size_event_valid (s2_size_event_valid)
  );

  // ---------------------------------------------------------------------------
  // Events

  tbt_event_t       s2_event;
  logic             s2_event_valid;
  logic       [3:0] s1_event_flags;
  logic       [7:0] s1_event_epoch;

  assign s1_event_flags = {
    1'b0, s1_route_error || s1_route_fault, s1_limit_error, s1_price_parity_error
  };
  assign s1_event_epoch = {4'd0, s1_token.early, s1_open, s1_token.epoch};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_event_valid <= 1'b0;
    end else begin
      s2_event_valid <= (s1_live && (s1_route_error || s1_foreign || s1_limit_error
                                     || s1_route_fault || s1_price_parity_error
                                     || (s1_inst_ok && (s1_band_fail || s1_newly_crossed))))
          || (s1_refresh && s1_price_parity_error);
    end
  end

  always_ff @(posedge clk) begin
    if (s1_token.valid || s1_refresh) begin
      s2_event.unit <= UNIT_BOOK;
      s2_event.flags <= s1_event_flags;
      s2_event.id <= 16'(s1_token.instrument);
      s2_event.aux <= {
        s1_token.stamp, s1_token.ctx, s1_token.template_id, s1_token.channel, s1_event_epoch
      };
      if (s1_route_error) begin
        s2_event.code  <= EVT_PARITY;
        s2_event.data0 <= '0;
        s2_event.data1 <= '0;
      end else if (s1_foreign) begin
        s2_event.code  <= EVT_CHANNEL_MISMATCH;
        s2_event.flags <= '0;
        s2_event.data0 <= {30'd0, s1_token.channel, 30'd0, s1_inst.route.channel};
        s2_event.data1 <= {s1_token.bid_price, s1_token.ask_price};
      end else if (s1_event_flags != '0) begin
        s2_event.code  <= EVT_PARITY;
        s2_event.data0 <= '0;
        s2_event.data1 <= '0;
      end else if (s1_band_fail) begin
        s2_event.code  <= EVT_BAND;
        s2_event.data0 <= {s1_token.bid_price, s1_token.ask_price};
        s2_event.data1 <= {s1_inst.band_low, s1_inst.band_high};
      end else begin
        s2_event.code  <= EVT_CROSSED;
        s2_event.data0 <= {s1_top.bid_price, s1_top.ask_price};
        s2_event.data1 <= {s1_base_top.bid_price, s1_base_top.ask_price};
      end
    end
  end

  logic count_band;
  logic count_crossed;
  logic count_parity;

  tbt_book_events u_events (
      .clk                (clk),
      .rst_n              (rst_n),
      .s2_event           (s2_event),
      .s2_event_valid     (s2_event_valid),
      .s2_size_event      (s2_size_event),
      .s2_size_event_valid(s2_size_event_valid),
      .evt                (evt),
      .evt_valid          (evt_valid),
      .evt_ready          (evt_ready),
      .evt_drop           (evt_drop),
      .count_band         (count_band),
      .count_crossed      (count_crossed),
      .count_parity       (count_parity),
      .book_time_stat     (book_time_stat)
  );

  // ---------------------------------------------------------------------------
  // Host window

  tbt_book_host #(
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS),
      .NUM_LANES      (NUM_LANES)
  ) u_host (
      .clk                 (clk),
      .rst_n               (rst_n),
      .host_req            (host_req),
      .host_rsp            (host_rsp),
      .token_busy          (ext_book_token.valid),
      .verdict_bad         (arb_all_verdict.bad != '0),
      .size_busy           (ext_book_size.valid),
      .pipe_busy           (s1_token.valid || price_busy || size_busy),
      .host_inst_re        (host_inst_re),
      .host_inst_raddr     (host_inst_raddr),
      .host_book_re        (host_book_re),
      .host_book_raddr     (host_book_raddr),
      .inst_rdata          (inst_rdata),
      .inst_valid          (inst_valid),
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
      .host_book_clear     (host_book_clear),
      .host_book_clear_addr(host_book_clear_addr),
      .host_inst_we        (host_inst_we),
      .host_inst_waddr     (host_inst_waddr),
      .host_band_waddr     (host_band_waddr),
      .host_inst_wlow      (host_inst_wlow),
      .host_inst_whigh     (host_inst_whigh),
      .host_inst_wdata     (host_inst_wdata),
      .host_refresh        (host_refresh),
      .book_ext_hold       (book_ext_hold),
      .host_refresh_lanes  (host_refresh_lanes),
      .book_lane_limit     (book_lane_limit),
      .book_lane_remap     (book_lane_remap),
      .book_risk_slot_upd  (book_risk_slot_upd),
      .risk_book_slot_done (risk_book_slot_done),
      .price_we            (price_we),
      .size_we             (size_we),
      .inject_price_parity (inject_price_parity),
      .inject_size_parity  (inject_size_parity),
      .inject_limit_parity (inject_limit_parity),
      .inject_route_parity (inject_route_parity),
      .inject_copy_parity  (inject_copy_parity),
      .inject_band_parity  (inject_band_parity),
      .count_band          (count_band),
      .count_crossed       (count_crossed),
      .count_parity        (count_parity)
  );

endmodule
