// Row read-back of the host window. A BOOK_READ holds both RAM words and
// both rows' flags, then checks parity and picks the committed copy and the
// newest view into the registers that the host reads.
module tbt_book_readback
  import tbt_pkg::*;
  import tbt_book_pkg::*;
#(
    parameter  int unsigned NUM_INSTRUMENTS = tbt_pkg::NUM_INSTRUMENTS,
    localparam int unsigned ADDR_W          = (NUM_INSTRUMENTS > 1) ? $clog2(NUM_INSTRUMENTS) : 1
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic                                              word_load,
    input  logic                                              group_load,
    input  logic                                              select_load,
    input  logic           [         ADDR_W-1:0]              select_row,
    input  tbt_book_word_t                                    price_rdata,
    input  logic           [NUM_INSTRUMENTS-1:0]              price_valid,
    input  logic           [NUM_INSTRUMENTS-1:0]              price_pointer,
    input  logic           [NUM_INSTRUMENTS-1:0]              price_flag,
    input  logic           [NUM_INSTRUMENTS-1:0][EPOCH_W-1:0] price_epoch,
    input  logic           [NUM_INSTRUMENTS-1:0]              price_parity_inhibit,
    input  tbt_book_word_t                                    size_rdata,
    input  logic           [NUM_INSTRUMENTS-1:0]              size_valid,
    input  logic           [NUM_INSTRUMENTS-1:0]              size_pointer,
    input  logic           [NUM_INSTRUMENTS-1:0]              size_flag,
    input  logic           [NUM_INSTRUMENTS-1:0][EPOCH_W-1:0] size_epoch,
    input  logic           [NUM_INSTRUMENTS-1:0]              size_parity_inhibit,
    output logic                                              read_bad,
    output tbt_top_t                                          read_committed,
    output tbt_top_t                                          read_view,
    output logic           [               11:0]              read_flags
);

  // The words are held for a cycle before the slot select and the parity
  // check. The rows' flags are selected in two steps, first within
  // groups of 32 rows and then among the groups, because a single select over
  // every row from one register did not meet the clock.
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
  logic                            price_bad;
  logic                            size_bad;

  always_ff @(posedge clk) begin
    if (word_load) begin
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
    if (group_load) begin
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

  assign read_bad = price_bad || size_bad;

  // Read-back registers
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
    end else if (select_load) begin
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

endmodule
