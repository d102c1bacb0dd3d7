// Table layouts of the book
package tbt_book_pkg;

  import tbt_pkg::*;

  // Channel, session and slots of an instrument entry, the part that names
  // its pairs
  typedef struct packed {
    logic [CHANNEL_W-1:0]           channel;
    logic [SESSION_W-1:0]           session;
    tbt_pair_slot_t [NUM_LANES-1:0] slot;
  } tbt_book_route_t;

  // Instrument table entry
  typedef struct packed {
    tbt_book_route_t    route;
    logic [PRICE_W-1:0] band_low;
    logic [PRICE_W-1:0] band_high;
    tbt_limits_t        limits;
  } tbt_book_inst_t;

  // The route part is stored twice, each copy with its own parity bit, so a
  // single-bit fault still leaves one copy that names the pairs to inhibit.
  // The band and limits have a parity bit of their own.
  typedef struct packed {
    logic            route_parity;
    logic            limit_parity;
    tbt_book_inst_t  entry;
    logic            copy_parity;
    tbt_book_route_t route_copy;
  } tbt_book_inst_word_t;

  // The size path's copy of an entry's band, written at every commit with a
  // parity bit of its own
  typedef struct packed {
    logic               parity;
    logic [PRICE_W-1:0] band_low;
    logic [PRICE_W-1:0] band_high;
  } tbt_book_band_word_t;

  // Sizes of one top of book
  typedef struct packed {
    logic [SIZE_W-1:0] bid_size;
    logic [SIZE_W-1:0] ask_size;
  } tbt_book_sizes_t;

  localparam int unsigned BOOK_HALF_W = $bits(tbt_quote_t);

  // Price and size rows have the same shape: two slots and a parity bit.
  // Slot 0 holds the committed copy whenever the row pointer is clear.
  typedef struct packed {
    logic                   parity;
    logic [BOOK_HALF_W-1:0] slot1;
    logic [BOOK_HALF_W-1:0] slot0;
  } tbt_book_word_t;

  // Commit field mask, bits [22:16] of INST_COMMIT
  typedef struct packed {
    logic collar;
    logic max_notional;
    logic max_position;
    logic max_qty;
    logic band;
    logic slots;
    logic channel;
  } tbt_book_commit_mask_t;

  // Row state read or forwarded for one token: both copies, and the open
  // epoch that wrote the speculative one while flagged is set
  typedef struct packed {
    logic                   flagged;
    logic [EPOCH_W-1:0]     epoch;
    logic [BOOK_HALF_W-1:0] view;
    logic [BOOK_HALF_W-1:0] committed;
  } tbt_book_state_t;

  // A verdict on the writer makes the speculative copy committed or drops it
  function automatic tbt_book_state_t apply_verdict(input tbt_book_state_t state,
                                                    input tbt_verdict_t verdict);
    tbt_book_state_t next;
    next = state;
    if (state.flagged && verdict.good[state.epoch]) begin
      next.committed = state.view;
      next.flagged   = 1'b0;
    end else if (state.flagged && verdict.bad[state.epoch]) begin
      next.view    = state.committed;
      next.flagged = 1'b0;
    end
    return next;
  endfunction

  function automatic logic top_crossed(input logic [PRICE_W-1:0] bid,
                                       input logic [PRICE_W-1:0] ask);
    return (bid != '0) && (ask != '0) && (bid >= ask);
  endfunction

endpackage
