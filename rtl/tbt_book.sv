// Speculative top of book. A token reads its instrument row and book row in
// its first cycle, merges into the newest view of the row in the second, and
// shows the result to every lane while the merged row is placed for the write,
// which reaches the RAM one cycle later. Each book row keeps a committed and a
// speculative slot; the per-row pointer and flag live in flops so a verdict
// swaps or drops every flagged row at once. A leg remap sends its refresh down
// the same pipeline as a token that merges nothing and writes nothing.
module tbt_book
  import tbt_pkg::*;
  import tbt_book_pkg::*;
#(
    parameter int unsigned NUM_INSTRUMENTS = tbt_pkg::NUM_INSTRUMENTS,
    parameter int unsigned NUM_LANES       = tbt_pkg::NUM_LANES
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  tbt_host_req_t                  host_req,
    output tbt_host_rsp_t                  host_rsp,
    output tbt_event_t                     evt,
    output logic                           evt_valid,
    input  logic                           evt_ready,
    output logic                           evt_drop,
    input  tbt_msg_token_t                 ext_book_token,
    input  tbt_verdict_t                   arb_all_verdict,
    output tbt_book_lane_t [NUM_LANES-1:0] book_lane_msg,
    output tbt_limit_upd_t [NUM_LANES-1:0] book_lane_limit,
    output tbt_remap_t     [NUM_LANES-1:0] book_lane_remap,
    output tbt_slot_upd_t                  book_risk_slot_upd,
    input  logic                           risk_book_slot_done,
    output tbt_book_stat_t                 book_time_stat
);

  localparam int unsigned ADDR_W = (NUM_INSTRUMENTS > 1) ? $clog2(NUM_INSTRUMENTS) : 1;

  // One forwarded row write, as the row looks after it and its verdict
  typedef struct packed {
    logic              valid;
    logic [ADDR_W-1:0] addr;
    logic              flagged;
    tbt_top_t          view;
    tbt_top_t          committed;
  } book_fwd_t;

  // A forwarded write the RAM has taken, matched by a flag set a cycle early
  typedef struct packed {
    logic     valid;
    logic     flagged;
    tbt_top_t view;
    tbt_top_t committed;
  } book_row_t;

  // Host side of the window, defined in tbt_book_host
  logic                                    host_inst_re;
  logic              [         ADDR_W-1:0] host_inst_raddr;
  logic                                    host_book_re;
  logic              [         ADDR_W-1:0] host_book_raddr;
  logic                                    host_book_clear;
  logic              [         ADDR_W-1:0] host_book_clear_addr;
  logic                                    host_inst_we;
  logic              [         ADDR_W-1:0] host_inst_waddr;
  tbt_book_inst_t                          host_inst_wdata;
  logic                                    host_refresh;
  logic              [      NUM_LANES-1:0] host_refresh_lanes;
  logic                                    inject_book_parity;
  logic                                    inject_limit_parity;
  logic                                    inject_route_parity;

  // Per-row state
  logic              [NUM_INSTRUMENTS-1:0] row_valid;
  logic              [NUM_INSTRUMENTS-1:0] row_pointer;
  logic              [NUM_INSTRUMENTS-1:0] row_flag;
  logic              [NUM_INSTRUMENTS-1:0] row_parity_inhibit;
  logic              [NUM_INSTRUMENTS-1:0] inst_valid;

  tbt_book_verdict_t [                1:0] verdict_history;

  // Last two verdicts, to class late tokens
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_history <= '0;
    end else if (arb_all_verdict.valid) begin
      verdict_history[1] <= verdict_history[0];
      verdict_history[0] <= '{
          valid: 1'b1,
          good: arb_all_verdict.good,
          epoch: arb_all_verdict.epoch
      };
    end
  end

  // ---------------------------------------------------------------------------
  // Cycle 5: table reads

  logic                             token_in_range;
  logic                             token_take;
  logic                             inst_re;
  logic                [ADDR_W-1:0] inst_raddr;
  logic                             book_re;
  logic                [ADDR_W-1:0] book_raddr;
  tbt_book_inst_word_t              inst_rdata;
  tbt_book_word_t                   book_rdata;

  assign token_in_range = {1'b0, ext_book_token.instrument} < (INST_W + 1)'(NUM_INSTRUMENTS);
  assign token_take     = ext_book_token.valid && token_in_range;

  assign inst_re        = token_take || host_inst_re;
  assign inst_raddr     = token_take ? ADDR_W'(ext_book_token.instrument) : host_inst_raddr;
  assign book_re        = token_take || host_book_re || host_refresh;
  assign book_raddr     = token_take ? ADDR_W'(ext_book_token.instrument) : host_book_raddr;

  // A refresh enters as a size-only token with no sizes, so the merge leaves
  // the row as it is and the band check passes
  logic           read_take;
  tbt_msg_token_t read_token;

  assign read_take = token_take || host_refresh;

  always_comb begin
    read_token = ext_book_token;
    if (!token_take) begin
      read_token            = '0;
      read_token.kind       = TOK_SIZE_ONLY;
      read_token.instrument = INST_W'(host_book_raddr);
    end
  end

  tbt_book_inst_word_t host_inst_wword;

  assign host_inst_wword.entry = host_inst_wdata;
  assign host_inst_wword.route_parity = parity_of(
      512'({host_inst_wdata.channel, host_inst_wdata.session, host_inst_wdata.slot})
  ) ^ inject_route_parity;
  assign host_inst_wword.limit_parity = parity_of(
      512'({host_inst_wdata.band_low, host_inst_wdata.band_high, host_inst_wdata.limits})
  ) ^ inject_limit_parity;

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

  logic                        book_we;
  logic           [ADDR_W-1:0] book_waddr;
  tbt_book_word_t              book_wdata;

  tbt_ram_1r1w #(
      .DEPTH(NUM_INSTRUMENTS),
      .WIDTH($bits(tbt_book_word_t))
  ) u_book_ram (
      .clk  (clk),
      .we   (book_we),
      .waddr(book_waddr),
      .wdata(book_wdata),
      .re   (book_re),
      .raddr(book_raddr),
      .rdata(book_rdata)
  );

  // ---------------------------------------------------------------------------
  // Cycle 6: merge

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

  // Instrument entry, with the host write of the read cycle forwarded. A
  // refresh does not read the table, so its checks are off.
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

  logic           s1_inst_forwarded;
  tbt_book_inst_t s1_inst;
  logic           s1_inst_parity_error;
  logic           s1_route_error;
  logic           s1_limit_error;
  logic           s1_inst_ok;

  assign s1_inst_forwarded = inst_fwd_valid && (inst_fwd_addr == s1_addr);
  assign s1_inst = s1_inst_forwarded ? inst_fwd_entry : inst_rdata.entry;
  assign s1_route_error = s1_token.valid && !s1_inst_forwarded && inst_valid[s1_addr] && (parity_of(
      512'({inst_rdata.entry.channel, inst_rdata.entry.session, inst_rdata.entry.slot})
  ) != inst_rdata.route_parity);
  assign s1_limit_error = s1_token.valid && !s1_inst_forwarded && inst_valid[s1_addr] && (parity_of(
      512'({inst_rdata.entry.band_low, inst_rdata.entry.band_high, inst_rdata.entry.limits})
  ) != inst_rdata.limit_parity);
  assign s1_inst_parity_error = s1_route_error || s1_limit_error;
  assign s1_inst_ok = inst_valid[s1_addr] && !s1_inst_parity_error;

  // Newest view of the book row: the write decided in cycle 7, then the one
  // waiting for the RAM, then the one the RAM took last cycle, then the RAM
  book_fwd_t               s2_fwd;
  book_fwd_t               last_fwd;
  book_row_t               older_fwd;
  logic      [ ADDR_W-1:0] s2_addr;
  logic      [EPOCH_W-1:0] s2_epoch;
  logic                    good_now;
  logic                    bad_now;

  assign good_now = arb_all_verdict.valid && arb_all_verdict.good;
  assign bad_now  = arb_all_verdict.valid && !arb_all_verdict.good;

  logic     s1_book_parity_error;
  tbt_top_t ram_committed;
  tbt_top_t ram_view;
  tbt_top_t base_view;
  tbt_top_t base_committed;

  logic     s1_book_forwarded;

  // Row matches against the writes in flight, compared a cycle early
  logic     s1_match_write;
  logic     s1_match_last;
  logic     s1_match_older;
  logic     s1_hit_write;
  logic     s1_hit_last;
  logic     s1_hit_older;

  always_ff @(posedge clk) begin
    if (read_take) begin
      s1_match_write <= ADDR_W'(read_token.instrument) == s1_addr;
      s1_match_last  <= ADDR_W'(read_token.instrument) == s2_addr;
      s1_match_older <= ADDR_W'(read_token.instrument) == last_fwd.addr;
    end
  end

  assign s1_hit_write = s2_fwd.valid && s1_match_write;
  assign s1_hit_last = last_fwd.valid && s1_match_last;
  assign s1_hit_older = older_fwd.valid && s1_match_older;
  assign s1_book_forwarded = s1_hit_write || s1_hit_last || s1_hit_older;

  // Whether the row is still speculative after this cycle's verdict, and the
  // epoch that wrote it. Every verdict clears every flag, so all flagged rows
  // share one writer epoch, kept in one register.
  logic               s1_flagged;
  logic [EPOCH_W-1:0] spec_epoch;
  logic [EPOCH_W-1:0] s1_spec_epoch;

  assign s1_flagged = s1_hit_write ? s2_fwd.flagged
      : (row_flag[s1_addr] && !arb_all_verdict.valid && !s1_book_parity_error);
  assign s1_spec_epoch = (s1_hit_write && s2_fwd.flagged) ? s2_epoch : spec_epoch;
  assign s1_book_parity_error = !s1_book_forwarded && row_valid[s1_addr] && (parity_of(
      512'({book_rdata.slot1, book_rdata.slot0})
  ) != book_rdata.parity);

  always_comb begin
    ram_committed = row_pointer[s1_addr] ? book_rdata.slot1 : book_rdata.slot0;
    ram_view      = row_flag[s1_addr] ? (row_pointer[s1_addr] ? book_rdata.slot0 : book_rdata.slot1)
                                      : ram_committed;
    if (row_flag[s1_addr] && good_now) begin
      ram_committed = ram_view;
    end
    if (row_flag[s1_addr] && bad_now) begin
      ram_view = ram_committed;
    end
    if (!row_valid[s1_addr] || s1_book_parity_error) begin
      ram_view      = '0;
      ram_committed = '0;
    end

    base_view      = ram_view;
    base_committed = ram_committed;
    if (s1_hit_older) begin
      base_view      = (older_fwd.flagged && bad_now) ? older_fwd.committed : older_fwd.view;
      base_committed = (older_fwd.flagged && good_now) ? older_fwd.view : older_fwd.committed;
    end
    if (s1_hit_last) begin
      base_view      = (last_fwd.flagged && bad_now) ? last_fwd.committed : last_fwd.view;
      base_committed = (last_fwd.flagged && good_now) ? last_fwd.view : last_fwd.committed;
    end
    if (s1_hit_write) begin
      base_view      = s2_fwd.view;
      base_committed = s2_fwd.committed;
    end
  end

  // Merge the token into the row
  tbt_top_t s1_new;
  logic     s1_band_fail;
  logic     s1_size_only;
  logic     s1_bid_priced;
  logic     s1_ask_priced;

  assign s1_size_only = s1_token.kind == TOK_SIZE_ONLY;
  assign s1_bid_priced = (s1_token.kind == TOK_TWO_SIDED)
      || (s1_token.kind == TOK_ONE_SIDED && s1_token.side == SIDE_BID);
  assign s1_ask_priced = (s1_token.kind == TOK_TWO_SIDED)
      || (s1_token.kind == TOK_ONE_SIDED && s1_token.side == SIDE_ASK);

  always_comb begin
    s1_new = base_view;
    if (s1_bid_priced) begin
      s1_new.bid_price = s1_token.bid_price;
    end
    if (s1_ask_priced) begin
      s1_new.ask_price = s1_token.ask_price;
    end
    if (s1_token.bid_size_valid) begin
      s1_new.bid_size = s1_token.bid_size;
    end
    if (s1_token.ask_size_valid) begin
      s1_new.ask_size = s1_token.ask_size;
    end
  end

  assign s1_band_fail =
      (s1_bid_priced && (s1_token.bid_price < s1_inst.band_low || s1_token.bid_price > s1_inst.band_high))
      || (s1_ask_priced && (s1_token.ask_price < s1_inst.band_low || s1_token.ask_price > s1_inst.band_high));

  // Outcome of the token
  logic s1_squash;
  logic s1_closed;
  logic s1_apply;
  logic s1_crossed;
  logic s1_newly_crossed;

  assign s1_squash = epoch_bad(s1_token.epoch, arb_all_verdict, verdict_history);
  assign s1_closed = !s1_refresh && (epoch_closed_good(
      s1_token.epoch, verdict_history
  ) || (good_now && arb_all_verdict.epoch == s1_token.epoch));
  assign s1_apply = s1_token.valid && !s1_squash && s1_inst_ok && !s1_band_fail;

  // A token whose entry fails only in the band or limits is not merged, but
  // its slots are good, so it still tells the lanes to inhibit the leg
  logic s1_inhibit_only;

  assign s1_inhibit_only = s1_token.valid && !s1_squash && inst_valid[s1_addr] && !s1_route_error
      && s1_limit_error;
  assign s1_crossed = top_crossed(s1_new.bid_price, s1_new.ask_price);
  assign s1_newly_crossed = s1_crossed && !top_crossed(base_view.bid_price, base_view.ask_price);

  // ---------------------------------------------------------------------------
  // Cycle 7: lane messages and the row write

  logic     s2_valid;
  tbt_top_t s2_view;
  tbt_top_t s2_committed;
  logic     s2_parity_error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid        <= 1'b0;
      s2_parity_error <= 1'b0;
    end else begin
      s2_valid        <= s1_apply;
      s2_parity_error <= (s1_token.valid || s1_refresh) && s1_book_parity_error;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_token.valid || s1_refresh) begin
      s2_addr      <= s1_addr;
      s2_epoch     <= s1_token.epoch;
      s2_view      <= s1_new;
      s2_committed <= base_committed;
    end
  end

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
      msg_valid     <= s1_apply || s1_inhibit_only;
      refresh_valid <= s1_refresh ? host_refresh_lanes : '0;
    end
  end

  // A refresh takes the entry the host is committing, not the table
  assign s1_msg_channel = s1_refresh ? host_inst_wdata.channel : s1_inst.channel;
  assign s1_msg_session = s1_refresh ? host_inst_wdata.session : s1_inst.session;
  assign s1_msg_slot    = s1_refresh ? host_inst_wdata.slot : s1_inst.slot;

  // The row's parity inhibit, with the one the read ahead of us sets in this
  // cycle forwarded, so a token right behind the one that finds the error is
  // inhibited too
  logic s1_parity_inhibit;

  assign s1_parity_inhibit = row_parity_inhibit[s1_addr] || (s2_parity_error && s1_match_write)
      || s1_book_parity_error;

  always_ff @(posedge clk) begin
    if (s1_token.valid || s1_refresh) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        msg_body[lane].valid <= 1'b1;
        msg_body[lane].size_only <= s1_size_only && !s1_refresh;
        msg_body[lane].epoch <= s1_refresh ? s1_spec_epoch : s1_token.epoch;
        msg_body[lane].channel <= s1_msg_channel;
        msg_body[lane].replay <= s1_token.replay;
        msg_body[lane].stamp <= s1_token.stamp;
        msg_body[lane].instrument <= s1_token.instrument;
        msg_body[lane].session <= s1_msg_session;
        msg_body[lane].slot <= s1_msg_slot[lane];
        msg_body[lane].inhibit <= s1_crossed || s1_parity_inhibit || s1_limit_error;
        msg_body[lane].refresh <= s1_refresh;
        msg_body[lane].speculative <= s1_refresh && s1_flagged;
        msg_body[lane].top <= s1_limit_error ? base_view : s1_new;
        msg_body[lane].committed <= (s1_closed && !s1_limit_error) ? s1_new : base_committed;
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      book_lane_msg[lane]       = msg_body[lane];
      book_lane_msg[lane].valid = msg_valid || refresh_valid[lane];
    end
  end

  // Where the write lands: a closed epoch writes the committed slot, an open
  // one the other slot. A verdict for its own epoch in this cycle is applied
  // to the write directly.
  logic s2_squash;
  logic s2_closed_before;
  logic s2_closing_now;
  logic s2_write;
  logic s2_target;

  assign s2_squash        = epoch_bad(s2_epoch, arb_all_verdict, verdict_history);
  assign s2_closed_before = epoch_closed_good(s2_epoch, verdict_history);
  assign s2_closing_now   = good_now && arb_all_verdict.epoch == s2_epoch && !s2_closed_before;
  assign s2_write         = s2_valid && !s2_squash;
  assign s2_target        = s2_closed_before ? row_pointer[s2_addr] : !row_pointer[s2_addr];

  // The slot order does not change the parity, so the XOR tree runs beside
  // the slot select and both end in the write register.
  tbt_book_word_t s2_wdata;

  always_comb begin
    s2_wdata.slot0  = s2_target ? s2_committed : s2_view;
    s2_wdata.slot1  = s2_target ? s2_view : s2_committed;
    s2_wdata.parity = parity_of(512'({s2_view, s2_committed}));
  end

  // Row write, one cycle after the flags
  logic                        s3_we;
  logic           [ADDR_W-1:0] s3_addr;
  tbt_book_word_t              s3_wdata;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_we <= 1'b0;
    end else begin
      s3_we <= s2_write;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_write) begin
      s3_addr  <= s2_addr;
      s3_wdata <= s2_wdata;
    end
  end

  always_comb begin
    book_we           = s3_we;
    book_waddr        = s3_addr;
    book_wdata        = s3_wdata;
    book_wdata.parity = s3_wdata.parity ^ inject_book_parity;
  end

  // Writer epoch of the flagged rows
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spec_epoch <= '0;
    end else if (s2_write && s2_fwd.flagged) begin
      spec_epoch <= s2_epoch;
    end
  end

  always_comb begin
    s2_fwd.valid     = s2_write;
    s2_fwd.addr      = s2_addr;
    s2_fwd.flagged   = !s2_closed_before && !s2_closing_now;
    s2_fwd.view      = s2_view;
    s2_fwd.committed = s2_fwd.flagged ? s2_committed : s2_view;
  end

  logic      last_fwd_valid;
  book_fwd_t last_fwd_body;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_fwd_valid <= 1'b0;
    end else begin
      last_fwd_valid <= s2_fwd.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_fwd.valid) begin
      last_fwd_body <= s2_fwd;
    end
  end

  always_comb begin
    last_fwd       = last_fwd_body;
    last_fwd.valid = last_fwd_valid;
  end

  // The write the RAM took last cycle is not in a read of that cycle. It
  // gets the verdict of that cycle here, as the row's flops did.
  logic      older_fwd_valid;
  book_row_t older_fwd_body;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      older_fwd_valid <= 1'b0;
    end else begin
      older_fwd_valid <= last_fwd.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (last_fwd.valid) begin
      older_fwd_body.valid <= 1'b1;
      older_fwd_body.flagged <= last_fwd.flagged && !arb_all_verdict.valid;
      older_fwd_body.view <= (last_fwd.flagged && bad_now) ? last_fwd.committed : last_fwd.view;
      older_fwd_body.committed <= (last_fwd.flagged && good_now) ? last_fwd.view : last_fwd.committed;
    end
  end

  always_comb begin
    older_fwd       = older_fwd_body;
    older_fwd.valid = older_fwd_valid;
  end

  // Row flags
  tbt_book_rows #(
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS)
  ) u_rows (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s2_write            (s2_write),
      .s2_addr             (s2_addr),
      .s2_closing_now      (s2_closing_now),
      .s2_closed_before    (s2_closed_before),
      .s2_target           (s2_target),
      .s2_parity_error     (s2_parity_error),
      .host_book_clear     (host_book_clear),
      .host_book_clear_addr(host_book_clear_addr),
      .good_now            (good_now),
      .bad_now             (bad_now),
      .row_valid           (row_valid),
      .row_pointer         (row_pointer),
      .row_flag            (row_flag),
      .row_parity_inhibit  (row_parity_inhibit)
  );

  // ---------------------------------------------------------------------------
  // Events

  tbt_event_t       s2_event;
  logic             s2_event_valid;
  logic       [3:0] s1_event_flags;

  assign s1_event_flags = {1'b0, s1_route_error, s1_limit_error, s1_book_parity_error};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_event_valid <= 1'b0;
    end else begin
      s2_event_valid <= (s1_token.valid && !s1_squash
          && (s1_inst_parity_error || s1_book_parity_error
              || (s1_inst_ok && (s1_band_fail || s1_newly_crossed))))
          || (s1_refresh && s1_book_parity_error);
    end
  end

  always_ff @(posedge clk) begin
    if (s1_token.valid || s1_refresh) begin
      s2_event.unit <= UNIT_BOOK;
      s2_event.flags <= s1_event_flags;
      s2_event.id <= 16'(s1_token.instrument);
      s2_event.aux <= {
        s1_token.stamp, 2'd0, s1_token.template_id, s1_token.channel, s1_token.epoch
      };
      if (s1_event_flags != '0) begin
        s2_event.code  <= EVT_PARITY;
        s2_event.data0 <= '0;
        s2_event.data1 <= '0;
      end else if (s1_band_fail) begin
        s2_event.code  <= EVT_BAND;
        s2_event.data0 <= {s1_token.bid_price, s1_token.ask_price};
        s2_event.data1 <= {s1_inst.band_low, s1_inst.band_high};
      end else begin
        s2_event.code  <= EVT_CROSSED;
        s2_event.data0 <= {s1_new.bid_price, s1_new.ask_price};
        s2_event.data1 <= {s1_new.bid_size, s1_new.ask_size};
      end
    end
  end

  logic       event_push_ready;
  logic [2:0] event_count;

  tbt_fifo #(
      .DEPTH(4),
      .WIDTH($bits(tbt_event_t))
  ) u_event_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(s2_event_valid),
      .push_ready(event_push_ready),
      .push_data (s2_event),
      .pop_valid (evt_valid),
      .pop_ready (evt_ready),
      .pop_data  (evt),
      .count     (event_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_drop <= 1'b0;
    end else begin
      evt_drop <= s2_event_valid && !event_push_ready;
    end
  end

  // Error counts to the statistics unit, one cycle after the counters
  tbt_book_stat_t stat_next;

  assign stat_next.band    = s2_event_valid && s2_event.code == EVT_BAND;
  assign stat_next.crossed = s2_event_valid && s2_event.code == EVT_CROSSED;
  assign stat_next.parity  = s2_event_valid && s2_event.code == EVT_PARITY;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      book_time_stat <= '0;
    end else begin
      book_time_stat <= stat_next;
    end
  end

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
      .pipe_busy           (s1_token.valid || s2_valid || s3_we),
      .host_inst_re        (host_inst_re),
      .host_inst_raddr     (host_inst_raddr),
      .host_book_re        (host_book_re),
      .host_book_raddr     (host_book_raddr),
      .inst_rdata          (inst_rdata),
      .inst_valid          (inst_valid),
      .book_rdata          (book_rdata),
      .row_valid           (row_valid),
      .row_pointer         (row_pointer),
      .row_flag            (row_flag),
      .row_parity_inhibit  (row_parity_inhibit),
      .host_book_clear     (host_book_clear),
      .host_book_clear_addr(host_book_clear_addr),
      .host_inst_we        (host_inst_we),
      .host_inst_waddr     (host_inst_waddr),
      .host_inst_wdata     (host_inst_wdata),
      .host_refresh        (host_refresh),
      .host_refresh_lanes  (host_refresh_lanes),
      .book_lane_limit     (book_lane_limit),
      .book_lane_remap     (book_lane_remap),
      .book_risk_slot_upd  (book_risk_slot_upd),
      .risk_book_slot_done (risk_book_slot_done),
      .book_we             (book_we),
      .inject_book_parity  (inject_book_parity),
      .inject_limit_parity (inject_limit_parity),
      .inject_route_parity (inject_route_parity),
      .count_band          (stat_next.band),
      .count_crossed       (stat_next.crossed),
      .count_parity        (stat_next.parity)
  );

  // Instrument valid bits: a commit makes the entry whole
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inst_valid <= '0;
    end else if (host_inst_we) begin
      inst_valid[host_inst_waddr] <= 1'b1;
    end
  end

endmodule
