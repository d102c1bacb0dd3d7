// Size path of the book. A size token goes through its own row array in the
// same cycles as a price token, so its rows commit and roll back with the
// frame. The instrument RAM's read port belongs to the price path, so the
// channel check reads a flop copy of each entry's channel and the band check
// reads a RAM copy of each entry's band, both written at every commit. A
// token whose prices fail the band writes nothing, as its price token does.
module tbt_book_size
  import tbt_pkg::*;
  import tbt_book_pkg::*;
#(
    parameter  int unsigned NUM_INSTRUMENTS = tbt_pkg::NUM_INSTRUMENTS,
    localparam int unsigned ADDR_W          = (NUM_INSTRUMENTS > 1) ? $clog2(NUM_INSTRUMENTS) : 1
) (
    input  logic                                                     clk,
    input  logic                                                     rst_n,
    input  tbt_verdict_t                                             verdict,
    input  tbt_size_token_t                                          ext_book_size,
    input  logic                [NUM_INSTRUMENTS-1:0]                inst_valid,
    input  logic                [NUM_INSTRUMENTS-1:0][CHANNEL_W-1:0] inst_channel,
    input  logic                                                     band_we,
    input  logic                [         ADDR_W-1:0]                band_waddr,
    input  tbt_book_band_word_t                                      band_wdata,
    input  logic                                                     host_book_re,
    input  logic                [         ADDR_W-1:0]                host_book_raddr,
    input  logic                                                     host_book_clear,
    input  logic                [         ADDR_W-1:0]                host_book_clear_addr,
    input  logic                                                     inject_parity,
    output tbt_book_word_t                                           size_rdata,
    output logic                [NUM_INSTRUMENTS-1:0]                size_valid,
    output logic                [NUM_INSTRUMENTS-1:0]                size_pointer,
    output logic                [NUM_INSTRUMENTS-1:0]                size_flag,
    output logic                [NUM_INSTRUMENTS-1:0][  EPOCH_W-1:0] size_epoch,
    output logic                [NUM_INSTRUMENTS-1:0]                size_parity_inhibit,
    output logic                                                     size_we,
    output logic                                                     size_busy,
    output tbt_event_t                                               s2_size_event,
    output logic                                                     s2_size_event_valid
);

  // Cycle 6: token and RAM read
  logic size_in_range;
  logic size_open;
  logic size_take;

  assign size_in_range = {1'b0, ext_book_size.instrument} < (INST_W + 1)'(NUM_INSTRUMENTS);
  assign size_open = ext_book_size.open && !verdict.good[ext_book_size.epoch];
  assign size_take = ext_book_size.valid && size_in_range
      && !(ext_book_size.open && verdict.bad[ext_book_size.epoch]);

  // Band copy, read beside the size row. A commit in the read cycle is
  // forwarded, as on the price path.
  tbt_book_band_word_t               band_rdata;
  logic                              s1_band_forwarded;
  logic                [PRICE_W-1:0] band_fwd_low;
  logic                [PRICE_W-1:0] band_fwd_high;

  tbt_ram_1r1w #(
      .DEPTH(NUM_INSTRUMENTS),
      .WIDTH($bits(tbt_book_band_word_t))
  ) u_band_ram (
      .clk  (clk),
      .we   (band_we),
      .waddr(band_waddr),
      .wdata(band_wdata),
      .re   (size_take),
      .raddr(ADDR_W'(ext_book_size.instrument)),
      .rdata(band_rdata)
  );

  always_ff @(posedge clk) begin
    if (size_take) begin
      s1_band_forwarded <= band_we && (band_waddr == ADDR_W'(ext_book_size.instrument));
    end
  end

  always_ff @(posedge clk) begin
    if (band_we) begin
      band_fwd_low  <= band_wdata.band_low;
      band_fwd_high <= band_wdata.band_high;
    end
  end

  tbt_size_token_t                 s1_size;
  tbt_size_token_t                 s1_size_body;
  logic                            s1_size_valid;
  logic                            s1_size_entry_valid;
  logic            [CHANNEL_W-1:0] s1_size_entry_channel;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_size_valid <= 1'b0;
    end else begin
      s1_size_valid <= size_take;
    end
  end

  always_ff @(posedge clk) begin
    if (size_take) begin
      s1_size_body      <= ext_book_size;
      s1_size_body.open <= size_open;
    end
  end

  always_comb begin
    s1_size       = s1_size_body;
    s1_size.valid = s1_size_valid;
  end

  // Cycle 7: channel check, band check and merge
  logic               s1_size_live;
  logic               s1_size_open;
  logic               s1_size_foreign;
  logic               s1_band_parity;
  logic               s1_band_copy_bad;
  logic               s1_band_fail;
  logic               s1_size_take;
  logic [PRICE_W-1:0] s1_band_low;
  logic [PRICE_W-1:0] s1_band_high;

  // The entry is looked up from the registered token, as on the price path
  assign s1_size_entry_valid = inst_valid[ADDR_W'(s1_size.instrument)];
  assign s1_size_entry_channel = inst_channel[ADDR_W'(s1_size.instrument)];
  assign s1_size_live = s1_size.valid && !(s1_size.open && verdict.bad[s1_size.epoch]);
  assign s1_size_open = s1_size.open && !verdict.good[s1_size.epoch];
  assign s1_size_foreign = s1_size_live && s1_size_entry_valid
      && (s1_size_entry_channel != s1_size.channel);

  // The band copy is trusted only with good parity. A token that finds it
  // bad is dropped without reading its row, so one event reports one fault.
  assign s1_band_low = s1_band_forwarded ? band_fwd_low : band_rdata.band_low;
  assign s1_band_high = s1_band_forwarded ? band_fwd_high : band_rdata.band_high;
  assign s1_band_parity = parity_of(512'({band_rdata.band_low, band_rdata.band_high}));
  assign s1_band_copy_bad = s1_size_live && s1_size_entry_valid && !s1_size_foreign
      && !s1_band_forwarded && (s1_band_parity != band_rdata.parity);

  // Same rule as the price path, on the sides the token carries
  assign s1_band_fail =
      (s1_size.bid_valid && (s1_size.bid_price < s1_band_low || s1_size.bid_price > s1_band_high))
      || (s1_size.ask_valid && (s1_size.ask_price < s1_band_low || s1_size.ask_price > s1_band_high));

  assign s1_size_take = s1_size_live && s1_size_entry_valid && !s1_size_foreign
      && !s1_band_copy_bad && !s1_band_fail;

  logic                              size_re;
  logic            [     ADDR_W-1:0] size_raddr;
  logic            [BOOK_HALF_W-1:0] s1_size_mask;
  tbt_book_sizes_t                   s1_size_data;
  logic                              s1_size_parity_error;

  // The host reads only in a cycle without a size token, so the RAM address
  // follows the token's valid bit. The forwarding compares take the token's
  // instrument alone.
  assign size_re      = size_take || host_book_re;
  assign size_raddr   = ext_book_size.valid ? ADDR_W'(ext_book_size.instrument) : host_book_raddr;
  assign s1_size_mask = {{SIZE_W{s1_size.bid_valid}}, {SIZE_W{s1_size.ask_valid}}};
  assign s1_size_data = '{bid_size: s1_size.bid_size, ask_size: s1_size.ask_size};

  // The array's merge results are not needed: only the host reads sizes
  /* verilator lint_off PINCONNECTEMPTY */
  tbt_book_array #(
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS)
  ) u_array (
      .clk               (clk),
      .rst_n             (rst_n),
      .verdict           (verdict),
      .ram_re            (size_re),
      .ram_raddr         (size_raddr),
      .read_valid        (size_take),
      .read_addr         (ADDR_W'(ext_book_size.instrument)),
      .ram_rdata         (size_rdata),
      .s1_check          (s1_size_live && !s1_size_foreign && !s1_band_copy_bad),
      .s1_take           (s1_size_take),
      .s1_open           (s1_size_open),
      .s1_epoch          (s1_size.epoch),
      .s1_mask           (s1_size_mask),
      .s1_data           (s1_size_data),
      .s1_base           (),
      .s1_new_top        (),
      .s1_parity_error   (s1_size_parity_error),
      .s1_parity_inhibit (),
      .inject_parity     (inject_parity),
      .ram_we            (size_we),
      .host_clear        (host_book_clear),
      .host_clear_addr   (host_book_clear_addr),
      .row_valid         (size_valid),
      .row_pointer       (size_pointer),
      .row_flag          (size_flag),
      .row_epoch         (size_epoch),
      .row_parity_inhibit(size_parity_inhibit),
      .busy              (size_busy)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Cycle 8: event
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_size_event_valid <= 1'b0;
    end else begin
      s2_size_event_valid <= s1_size_foreign || s1_band_copy_bad || s1_size_parity_error;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_size.valid) begin
      s2_size_event.unit  <= UNIT_BOOK;
      s2_size_event.flags <= {1'b1, 1'b0, s1_band_copy_bad, 1'b0};
      s2_size_event.id    <= 16'(s1_size.instrument);
      s2_size_event.aux   <= {22'd0, s1_size.channel, 5'd0, s1_size_open, s1_size.epoch};
      s2_size_event.data1 <= {s1_size.bid_size, s1_size.ask_size};
      if (s1_size_foreign) begin
        s2_size_event.code  <= EVT_CHANNEL_MISMATCH;
        s2_size_event.flags <= 4'b1000;
        s2_size_event.data0 <= {30'd0, s1_size.channel, 30'd0, s1_size_entry_channel};
      end else begin
        s2_size_event.code  <= EVT_PARITY;
        s2_size_event.data0 <= '0;
        s2_size_event.data1 <= '0;
      end
    end
  end

endmodule
