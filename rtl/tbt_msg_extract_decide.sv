// Field mux and token decisions for one message window. The window holds the
// message bytes seen so far by message offset, and seg tells which of them the
// current beat delivered, so a field lands in the beat whose range holds its last
// byte. The price token goes out when the last of type, instrument, side and
// prices lands, and the size token when the last of the sizes has landed too.
module tbt_msg_extract_decide
  import tbt_pkg::*;
  import tbt_msg_extract_pkg::*;
#(
    parameter int unsigned NUM_TEMPLATES   = tbt_pkg::NUM_TEMPLATES,
    parameter int unsigned NUM_INSTRUMENTS = tbt_pkg::NUM_INSTRUMENTS
) (
    input  logic                  [     MSG_WINDOW_BYTES-1:0][7:0] window,
    input  tbt_msg_seg_t                                           seg,
    input  logic                                                   type_known,
    input  logic                                                   matched,
    input  logic                  [$clog2(NUM_TEMPLATES)-1:0]      template_id,
    input  logic                                                   two_sided,
    input  logic                  [                      7:0]      bid_code,
    input  logic                  [                      7:0]      ask_code,
    input  logic                  [         WINDOW_IDX_W-1:0]      side_offset,
    input  tbt_template_derived_t                                  derived,
    input  logic                  [         WINDOW_IDX_W-1:0]      type_offset,
    output tbt_msg_token_t                                         token,
    output tbt_size_token_t                                        size_token,
    output logic                                                   unknown_type,
    output logic                                                   bad_instrument,
    output logic                                                   bad_side
);

  // Low 32 bits of a field, from the window bytes picked at commit
  function automatic logic [31:0] field_value(input logic [MSG_WINDOW_BYTES-1:0][7:0] bytes,
                                              input tbt_field_bytes_t pick);
    logic [31:0] value;
    for (int b = 0; b < 4; b++) begin
      value[8*b+:8] = pick.present[b] ? bytes[pick.index[b]] : 8'd0;
    end
    return value;
  endfunction

  function automatic logic lands_now(input logic [15:0] low, input logic [15:0] high,
                                     input logic [15:0] pos);
    return (pos >= low) && (pos < high);
  endfunction

  // Deciding byte: the last of type, instrument, side and prices
  logic [15:0] decide_end;
  logic decided;
  logic decided_now;

  always_comb begin
    decide_end = 16'(later(derived.decide_end, 9'(type_offset)));
    decided = type_known && matched && (decide_end < seg.high);
    decided_now = decided && (decide_end >= seg.low);
  end

  // Field values
  logic [31:0] instrument;
  logic [7:0] side_code;
  logic [31:0] price1;
  logic [31:0] size1;
  logic [31:0] price2;
  logic [31:0] size2;
  logic side_bid;
  logic side_ask;
  logic instrument_bad;
  logic side_bad;
  logic usable;

  always_comb begin
    instrument = field_value(window, derived.instrument);
    side_code = window[side_offset];
    price1 = field_value(window, derived.price1);
    size1 = field_value(window, derived.size1);
    price2 = field_value(window, derived.price2);
    size2 = field_value(window, derived.size2);
    side_bid = side_code == bid_code;
    side_ask = !side_bid && (side_code == ask_code);
    instrument_bad = instrument >= 32'(NUM_INSTRUMENTS);
    side_bad = !two_sided && !side_bid && !side_ask;
    usable = seg.valid && !seg.dead && !instrument_bad && !side_bad;
  end

  // Size token, once the sizes and every field of the price token have landed
  logic [15:0] size_end;
  logic size_now;

  always_comb begin
    size_end = 16'(later(derived.size_end, 9'(type_offset)));
    size_now = type_known && matched && lands_now(seg.low, seg.high, size_end);
  end

  always_comb begin
    token = '0;
    token.valid = usable && decided_now;
    token.kind = two_sided ? TOK_TWO_SIDED : TOK_ONE_SIDED;
    token.side = (!two_sided && side_ask) ? SIDE_ASK : SIDE_BID;
    token.template_id = TEMPLATE_W'(template_id);
    token.instrument = INST_W'(instrument);
    if (two_sided) begin
      token.bid_price = price1;
      token.ask_price = price2;
    end else if (side_ask) begin
      token.ask_price = price1;
    end else begin
      token.bid_price = price1;
    end

    size_token = '0;
    size_token.valid = usable && size_now;
    size_token.instrument = INST_W'(instrument);
    size_token.bid_price = token.bid_price;
    size_token.ask_price = token.ask_price;
    if (two_sided) begin
      size_token.bid_valid = 1'b1;
      size_token.ask_valid = 1'b1;
      size_token.bid_size  = size1;
      size_token.ask_size  = size2;
    end else if (side_ask) begin
      size_token.ask_valid = 1'b1;
      size_token.ask_size  = size1;
    end else begin
      size_token.bid_valid = 1'b1;
      size_token.bid_size  = size1;
    end

    unknown_type = seg.valid && !seg.dead && type_known && !matched &&
        lands_now(seg.low, seg.high, 16'(type_offset));
    bad_instrument = seg.valid && !seg.dead && decided_now && instrument_bad;
    bad_side = seg.valid && !seg.dead && decided_now && !instrument_bad && side_bad;
  end

  // The price end only serves the qualify bit
  logic unused_ok;
  assign unused_ok = ^derived.price_end;

endmodule
