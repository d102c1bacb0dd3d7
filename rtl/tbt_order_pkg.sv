// Records local to the order builder
package tbt_order_pkg;
  import tbt_pkg::*;

  localparam int unsigned BODY_BYTES = 64;
  localparam int unsigned BODY_W = 8 * BODY_BYTES;
  localparam int unsigned HEADER_BYTES = 54;
  localparam int unsigned HEADER_W = 8 * HEADER_BYTES;
  localparam int unsigned HEADER_STAGE_WORDS = 14;
  localparam int unsigned BODY_STAGE_WORDS = BODY_BYTES / 4;
  localparam int unsigned PATCH_OFFSET_W = 6;

  // Host frame store: 4 KB of 64-bit words
  localparam int unsigned STORE_WORDS = 512;
  localparam int unsigned STORE_ADDR_W = $clog2(STORE_WORDS);
  localparam int unsigned STORE_DESCS = 8;
  localparam int unsigned FRAME_LEN_W = STORE_ADDR_W + 4;
  localparam int unsigned WORD_INDEX_W = STORE_ADDR_W + 2;

  // Order frame layout
  localparam logic [15:0] ORDER_IP_TOTAL_LEN = 16'd104;
  localparam logic [15:0] ORDER_TCP_LEN = 16'd84;
  localparam int unsigned ORDER_LAST_WORD = 15;
  localparam int unsigned ORDER_LAST_BYTES = 6;

  // Fixed offsets of an untagged Ethernet, IPv4 and TCP frame
  localparam int unsigned OFS_IP_TOTAL_LEN = 16;
  localparam int unsigned OFS_IP_ID = 18;
  localparam int unsigned OFS_IP_CSUM = 24;
  localparam int unsigned OFS_TCP_SEQ = 38;
  localparam int unsigned OFS_TCP_CSUM = 50;

  // Orders whose last FCS byte left before every id of their dep had a verdict. Sixteen cover
  // the orders that can leave during one frame of the default MAX_FRAME_LEN.
  localparam int unsigned STANDING_SLOTS = 16;

  // Abort reasons, carried in the event flags
  typedef enum logic [3:0] {
    ABORT_NONE = 4'd0,
    ABORT_VERDICT = 4'd1,
    ABORT_BODY_PARITY = 4'd2,
    ABORT_HEADER_PARITY = 4'd3,
    ABORT_NO_HEADER = 4'd4,
    ABORT_STORE_PARITY = 4'd5
  } tbt_abort_e;

  // The queue's next order, as the builder needs it
  typedef struct packed {
    logic [INST_W-1:0]       instrument;
    logic signed [QTY_W-1:0] qty;
    logic [PRICE_W-1:0]      price;
    logic [PAIR_W-1:0]       pair;
    logic [SESSION_W-1:0]    session;
    logic [EPOCH_W-1:0]      epoch;
    logic [STAMP_W-1:0]      stamp;
    tbt_emask_t              dep;
    logic                    replay;
  } tbt_order_next_t;

  // Where the order's fields go in the body
  typedef struct packed {
    logic [PATCH_OFFSET_W-1:0] side_offset;
    logic [7:0]                buy_code;
    logic [7:0]                sell_code;
    logic [PATCH_OFFSET_W-1:0] price_offset;
    logic [PATCH_OFFSET_W-1:0] size_offset;
    logic [PATCH_OFFSET_W-1:0] id_offset;
    logic                      little_endian;
  } tbt_patch_desc_t;

  // One bank of a session header, with the sums of its fixed fields
  typedef struct packed {
    logic                valid;
    logic                parity;
    tbt_patch_desc_t     patch;
    logic [15:0]         ip_sum;
    logic [15:0]         tcp_sum;
    logic [HEADER_W-1:0] header;
  } tbt_session_bank_t;

  // One stored host frame
  typedef struct packed {
    logic [STORE_ADDR_W-1:0] first;
    logic [FRAME_LEN_W-1:0]  bytes;
    logic [SESSION_W-1:0]    session;
    logic                    patch;
    logic [31:0]             old_seq;
    logic [15:0]             old_csum;
    logic [15:0]             payload;
  } tbt_host_desc_t;

  // Word from the frame mux to the transmit MAC
  typedef enum logic [1:0] {
    WORD_IDLE  = 2'd0,
    WORD_START = 2'd1,
    WORD_DATA  = 2'd2,
    WORD_TAIL  = 2'd3
  } tbt_word_kind_e;

  typedef struct packed {
    tbt_word_kind_e kind;
    logic [63:0]    data;
    logic [31:0]    data_crc;
    logic [3:0]     bytes;
    logic           last;
    logic           error;
  } tbt_tx_word_t;

endpackage
