// Table layouts of the book
package tbt_book_pkg;

  import tbt_pkg::*;

  // Instrument table entry
  typedef struct packed {
    logic [CHANNEL_W-1:0]           channel;
    logic [SESSION_W-1:0]           session;
    tbt_pair_slot_t [NUM_LANES-1:0] slot;
    logic [PRICE_W-1:0]             band_low;
    logic [PRICE_W-1:0]             band_high;
    tbt_limits_t                    limits;
  } tbt_book_inst_t;

  // Two parity bits, so a fault in the band or limits still leaves the slots
  // trusted and the lanes can be told. Route covers channel, session and
  // slots, limit covers the band and the limits.
  typedef struct packed {
    logic           route_parity;
    logic           limit_parity;
    tbt_book_inst_t entry;
  } tbt_book_inst_word_t;

  // Book row: two slots, the pointer and flag are flops
  typedef struct packed {
    logic     parity;
    tbt_top_t slot1;
    tbt_top_t slot0;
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

endpackage
