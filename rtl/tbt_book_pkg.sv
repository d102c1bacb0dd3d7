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

  // A verdict kept to class late tokens
  typedef struct packed {
    logic               valid;
    logic               good;
    logic [EPOCH_W-1:0] epoch;
  } tbt_book_verdict_t;

  // Epoch state of a token from the verdict of this cycle and the last two
  function automatic logic epoch_bad(input logic [EPOCH_W-1:0] epoch, input tbt_verdict_t now,
                                     input tbt_book_verdict_t [1:0] history);
    logic bad;
    bad = now.valid && !now.good && (now.epoch == epoch);
    for (int i = 0; i < 2; i++) begin
      bad |= history[i].valid && !history[i].good && (history[i].epoch == epoch);
    end
    return bad;
  endfunction

  function automatic logic epoch_closed_good(input logic [EPOCH_W-1:0] epoch,
                                             input tbt_book_verdict_t [1:0] history);
    logic good;
    good = 1'b0;
    for (int i = 0; i < 2; i++) begin
      good |= history[i].valid && history[i].good && (history[i].epoch == epoch);
    end
    return good;
  endfunction

  function automatic logic top_crossed(input logic [PRICE_W-1:0] bid,
                                       input logic [PRICE_W-1:0] ask);
    return (bid != '0) && (ask != '0) && (bid >= ask);
  endfunction

endpackage
