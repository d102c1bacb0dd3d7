// Records shared by the message extractor's own modules
package tbt_msg_extract_pkg;

  import tbt_pkg::*;

  localparam int unsigned MSG_WINDOW_BYTES = 64;
  localparam int unsigned WINDOW_IDX_W = $clog2(MSG_WINDOW_BYTES);
  localparam int unsigned MRG_LANE_W = $clog2(MRG_BYTES);
  localparam int unsigned WAIT_QUEUE_DEPTH = 8;
  localparam int unsigned SIZE_SKID_DEPTH = 16;
  localparam int unsigned SIZE_READY_LIMIT = 4;
  localparam int unsigned QUALIFY_PRICE_END = 15;
  localparam int unsigned LIVE_LANES = 8;

  // Where a field sits in a message
  typedef struct packed {
    logic       big_endian;
    logic [3:0] width;
    logic [7:0] offset;
  } tbt_field_desc_t;

  // One template as four host words, word 0 in the low bits
  typedef struct packed {
    logic [2:0]      reserved_size2;
    tbt_field_desc_t size2;
    logic [2:0]      reserved_price2;
    tbt_field_desc_t price2;
    logic [2:0]      reserved_size1;
    tbt_field_desc_t size1;
    logic [2:0]      reserved_price1;
    tbt_field_desc_t price1;
    logic [2:0]      reserved_side;
    tbt_field_desc_t side;
    logic [2:0]      reserved_instrument;
    tbt_field_desc_t instrument;
    logic            valid;
    logic            two_sided;
    logic [5:0]      reserved;
    logic [7:0]      ask_code;
    logic [7:0]      bid_code;
    logic [7:0]      type_code;
  } tbt_template_t;

  // Window index of each of a field's four kept bytes, least significant first
  typedef struct packed {
    logic [3:0]                   present;
    logic [3:0][WINDOW_IDX_W-1:0] index;
  } tbt_field_bytes_t;

  // What the token decision needs of a template, worked out when the template is committed
  typedef struct packed {
    logic [8:0]       decide_end;
    logic [8:0]       price_end;
    logic [8:0]       size_end;
    tbt_field_bytes_t instrument;
    tbt_field_bytes_t price1;
    tbt_field_bytes_t size1;
    tbt_field_bytes_t price2;
    tbt_field_bytes_t size2;
  } tbt_template_derived_t;

  // Message offset of a field's last byte, with widths outside 1 to 8 counted as the nearest
  function automatic logic [3:0] field_width(input logic [3:0] width);
    return (width == 4'd0) ? 4'd1 : (width > 4'd8) ? 4'd8 : width;
  endfunction

  function automatic logic [8:0] field_end(input logic [7:0] offset, input logic [3:0] width);
    return 9'(offset) + 9'(field_width(width)) - 9'd1;
  endfunction

  function automatic tbt_field_bytes_t field_bytes(input logic [12:0] desc);
    logic [3:0] width;
    width = field_width(desc[11:8]);
    for (int b = 0; b < 4; b++) begin
      field_bytes.present[b] = 4'(b) < width;
      if (desc[12]) begin
        field_bytes.index[b] = WINDOW_IDX_W'(desc[7:0] + 8'(width) - 8'd1 - 8'(b));
      end else begin
        field_bytes.index[b] = WINDOW_IDX_W'(desc[7:0] + 8'(b));
      end
    end
  endfunction

  function automatic logic [8:0] later(input logic [8:0] a, input logic [8:0] b);
    return (a > b) ? a : b;
  endfunction

  // Message bytes that one beat delivered to one message context
  typedef struct packed {
    logic        valid;
    logic        dead;
    logic [15:0] low;
    logic [15:0] high;
  } tbt_msg_seg_t;

  // Datagram and message fields shared by every template
  typedef struct packed {
    logic [7:0]              header_len;
    tbt_seq_cfg_t            seq;
    logic [3:0]              len_offset;
    logic                    len_wide;
    logic                    len_big_endian;
    logic [WINDOW_IDX_W-1:0] type_offset;
  } tbt_extract_cfg_t;

endpackage
