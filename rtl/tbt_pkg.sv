// Shared widths, records and helper functions of Tabiteuea-T2T
package tbt_pkg;

  // Default sizes (every one is also a parameter of tbt_top)
  localparam int unsigned NUM_INSTRUMENTS = 1024;
  localparam int unsigned NUM_PAIRS = 256;
  localparam int unsigned NUM_LANES = 4;
  localparam int unsigned NUM_SESSIONS = 4;
  localparam int unsigned NUM_CHANNELS = 4;
  localparam int unsigned REPLAY_BYTES = 16384;
  localparam int unsigned REPLAY_FRAMES = 16;
  localparam int unsigned NUM_TEMPLATES = 16;
  localparam int unsigned ORDER_QUEUE_DEPTH = 16;

  // Field widths; records are sized for the largest configuration
  localparam int unsigned XGMII_DATA_W = 64;
  localparam int unsigned XGMII_CTRL_W = 8;
  localparam int unsigned MRG_DATA_W = 128;
  localparam int unsigned MRG_BYTES = MRG_DATA_W / 8;
  localparam int unsigned OFFSET_W = 16;
  localparam int unsigned INST_W = 10;
  localparam int unsigned PAIR_W = 8;
  localparam int unsigned LANE_W = 2;
  localparam int unsigned ROW_W = PAIR_W - LANE_W;
  localparam int unsigned SESSION_W = 2;
  localparam int unsigned CHANNEL_W = 2;
  localparam int unsigned TEMPLATE_W = 4;
  localparam int unsigned NUM_EPOCHS = 4;
  localparam int unsigned EPOCH_W = $clog2(NUM_EPOCHS);
  localparam int unsigned SEQ_W = 32;
  localparam int unsigned PRICE_W = 32;
  localparam int unsigned HPRICE_W = PRICE_W + 1;
  localparam int unsigned SIZE_W = 32;
  localparam int unsigned QTY_W = 32;
  localparam int unsigned POS_W = 32;
  localparam int unsigned NOTIONAL_W = 64;
  localparam int unsigned TIME_W = 64;
  localparam int unsigned QUEUE_IDX_W = $clog2(ORDER_QUEUE_DEPTH);
  localparam int unsigned STAMP_W = 16;
  localparam int unsigned NUM_EVT_SOURCES = 11;

  // Events a unit drops in one cycle, and their sum over the units and the control unit's queue
  localparam int unsigned UNIT_DROP_W = 4;
  localparam int unsigned EVT_DROP_SUM_W = $clog2(NUM_EVT_SOURCES * ((1 << UNIT_DROP_W) - 1) + 2);
  typedef logic [UNIT_DROP_W-1:0] tbt_unit_drop_t;

  // Epoch pool: a frame on the merged stream holds one id until its verdict has been applied
  typedef logic [NUM_EPOCHS-1:0] tbt_emask_t;

  // Frame contexts of the merged stream
  localparam int unsigned NUM_CTX = 3;
  localparam int unsigned CTX_W = 2;
  localparam int unsigned CTX_LIVE_A = 0;
  localparam int unsigned CTX_LIVE_B = 1;
  localparam int unsigned CTX_BUF = 2;

  // Pair arithmetic
  localparam int unsigned BETA_W = 32;
  localparam int unsigned BETA_FRAC = 24;
  localparam int unsigned MU_W = 48;
  localparam int unsigned MU_FRAC = 24;
  localparam int unsigned RECIP_W = 32;
  localparam int unsigned RECIP_FRAC = 16;
  localparam int unsigned R_W = 66;
  localparam int unsigned Z_EXACT_W = 98;
  localparam int unsigned Z_EXACT_FRAC = 40;
  localparam int unsigned ZREP_W = 24;
  localparam int unsigned ZREP_FRAC = 16;
  localparam int unsigned THRESH_W = 24;

  // Main-path budget in cycles, from the input of each unit to its output
  localparam int unsigned LAT_RX_MAC = 2;
  localparam int unsigned LAT_LINE_ARB = 1;
  localparam int unsigned LAT_EXTRACT_FIELD = 2;
  localparam int unsigned LAT_EXTRACT_MERGE = 1;
  localparam int unsigned LAT_EXTRACT = LAT_EXTRACT_FIELD + LAT_EXTRACT_MERGE;
  localparam int unsigned LAT_BOOK = 2;
  localparam int unsigned LAT_LANE_ROW = 2;
  localparam int unsigned LAT_LANE_R = 5;
  localparam int unsigned LAT_LANE_Z = 4;
  localparam int unsigned LAT_LANE_DECIDE = 2;
  localparam int unsigned LAT_LANE = LAT_LANE_ROW + LAT_LANE_R + LAT_LANE_Z + LAT_LANE_DECIDE;
  localparam int unsigned LAT_RISK = 2;
  localparam int unsigned LAT_ORDER_TX = 3;
  // An early token's orders are held this long before they start
  localparam int unsigned LAT_EARLY_HOLD = LAT_EXTRACT_MERGE;
  localparam int unsigned LAT_TICK_TO_TRADE = LAT_RX_MAC + LAT_LINE_ARB + LAT_EXTRACT + LAT_BOOK
      + LAT_LANE + LAT_RISK + LAT_ORDER_TX;

  // XGMII control characters
  localparam logic [7:0] XGMII_IDLE = 8'h07;
  localparam logic [7:0] XGMII_START = 8'hFB;
  localparam logic [7:0] XGMII_TERM = 8'hFD;
  localparam logic [7:0] XGMII_ERROR = 8'hFE;
  localparam logic [7:0] ETH_PREAMBLE = 8'h55;
  localparam logic [7:0] ETH_SFD = 8'hD5;
  localparam logic [31:0] CRC32_POLY_REFLECTED = 32'hEDB8_8320;
  localparam logic [31:0] CRC32_RESIDUE = 32'hDEBB_20E3;

  // Minimum message length in bytes
  localparam int unsigned MSG_MIN_BYTES = 16;

  // Host register windows, address bits [19:16] of the AXI4-Lite byte address
  localparam int unsigned HOST_ADDR_W = 16;
  localparam int unsigned AXIL_ADDR_W = 20;

  // Longest wait of a host access for a cycle that its datapath leaves free. An access that finds
  // none in time answers with an error and changes nothing, so traffic never holds the port.
  localparam int unsigned HOST_WAIT_CYCLES = 256;
  typedef enum logic [3:0] {
    WIN_CTRL = 4'h0,
    WIN_RX_A = 4'h1,
    WIN_RX_B = 4'h2,
    WIN_ARB = 4'h3,
    WIN_EXTRACT = 4'h4,
    WIN_BOOK = 4'h5,
    WIN_LANE = 4'h6,
    WIN_RISK = 4'h7,
    WIN_ORDER = 4'h8,
    WIN_TIME = 4'h9
  } tbt_window_e;

  // Event sources
  typedef enum logic [3:0] {
    UNIT_CTRL = 4'h0,
    UNIT_RX_A = 4'h1,
    UNIT_RX_B = 4'h2,
    UNIT_ARB = 4'h3,
    UNIT_EXTRACT = 4'h4,
    UNIT_BOOK = 4'h5,
    UNIT_LANE = 4'h6,
    UNIT_RISK = 4'h7,
    UNIT_ORDER = 4'h8,
    UNIT_TIME = 4'h9
  } tbt_unit_e;

  // Event source index at the control unit
  localparam int unsigned EVT_SRC_RX_A = 0;
  localparam int unsigned EVT_SRC_RX_B = 1;
  localparam int unsigned EVT_SRC_ARB = 2;
  localparam int unsigned EVT_SRC_EXTRACT = 3;
  localparam int unsigned EVT_SRC_BOOK = 4;
  localparam int unsigned EVT_SRC_LANE0 = 5;
  localparam int unsigned EVT_SRC_RISK = 9;
  localparam int unsigned EVT_SRC_ORDER = 10;

  // Event codes
  typedef enum logic [7:0] {
    EVT_NONE = 8'h00,
    EVT_FRAME_BAD = 8'h01,
    EVT_GAP = 8'h02,
    EVT_STALE = 8'h03,
    EVT_REPLAY = 8'h04,
    EVT_MSG_SHORT = 8'h10,
    EVT_MSG_OVERRUN = 8'h11,
    EVT_BAND = 8'h20,
    EVT_CROSSED = 8'h21,
    EVT_PARITY = 8'h22,
    EVT_CHANNEL_MISMATCH = 8'h23,
    EVT_TRIGGER = 8'h30,
    EVT_RISK_FAIL = 8'h31,
    EVT_PENDING_TIMEOUT = 8'h32,
    EVT_UNVERIFIED_SEND = 8'h33,
    EVT_SHADOW = 8'h34,
    EVT_ORDER_SENT = 8'h40,
    EVT_ORDER_ABORT = 8'h41,
    EVT_HOST_FRAME_DROP = 8'h42,
    EVT_KILL = 8'h50,
    EVT_HEARTBEAT_LAPSE = 8'h51
  } tbt_evt_code_e;

  // One event as a unit raises it; the control unit appends the time of day
  typedef struct packed {
    tbt_evt_code_e code;
    tbt_unit_e     unit;
    logic [3:0]    flags;
    logic [15:0]   id;
    logic [31:0]   aux;
    logic [63:0]   data0;
    logic [63:0]   data1;
  } tbt_event_t;

  // Host access to a unit's register window; req holds until rsp.ready
  typedef struct packed {
    logic                   valid;
    logic                   write;
    logic [HOST_ADDR_W-1:0] addr;
    logic [31:0]            wdata;
  } tbt_host_req_t;

  typedef struct packed {
    logic        ready;
    logic        error;
    logic [31:0] rdata;
  } tbt_host_rsp_t;

  // Receive MAC to arbiter: one word as received, with its payload bytes marked
  typedef struct packed {
    logic                      valid;
    logic [XGMII_DATA_W-1:0]   data;
    logic [XGMII_DATA_W/8-1:0] keep;
    logic [OFFSET_W-1:0]       offset;
    logic                      sof;
    logic                      eof;
    logic [CHANNEL_W-1:0]      channel;
  } tbt_rx_beat_t;

  // Sequence field of a matched frame, in the cycle its last byte is on the beat
  typedef struct packed {
    logic                 valid;
    logic [CHANNEL_W-1:0] channel;
    logic [SEQ_W-1:0]     seq;
  } tbt_rx_seq_t;

  // Where the datagram header keeps its sequence number
  typedef struct packed {
    logic [7:0] offset;
    logic [3:0] width;
    logic       big_endian;
  } tbt_seq_cfg_t;

  // Why a frame is bad
  typedef struct packed {
    logic fcs;
    logic xgmii_error;
    logic ip_checksum;
    logic ip_header;
    logic udp_length;
    logic runt;
    logic oversize;
    logic truncated;
  } tbt_rx_reason_t;

  // Frame verdict, registered once in the cycle after the FCS word
  typedef struct packed {
    logic           valid;
    logic           good;
    tbt_rx_reason_t reason;
  } tbt_rx_verdict_t;

  // Arbiter to extractor: one context's part of a merged beat. The live parts carry up to 8 bytes
  // in lanes 0 to 7; the buffer part carries up to 16 bytes, less 8 for each live part that holds a
  // frame. open: the frame's epoch has no verdict applied yet.
  typedef struct packed {
    logic                  valid;
    logic [MRG_DATA_W-1:0] data;
    logic [MRG_BYTES-1:0]  keep;
    logic [OFFSET_W-1:0]   offset;
    logic                  sof;
    logic                  eof;
    logic [CHANNEL_W-1:0]  channel;
    logic [EPOCH_W-1:0]    epoch;
    logic                  open;
    logic                  replay;
  } tbt_mrg_part_t;

  // Merged beat, indexed by context (CTX_LIVE_A, CTX_LIVE_B, CTX_BUF)
  typedef tbt_mrg_part_t [NUM_CTX-1:0] tbt_mrg_beat_t;

  // Verdict broadcast to every state unit: ids of the pool whose frames ended good or bad this
  // cycle. The two masks never share a bit. Every record holding an id or a mask applies them in
  // the cycle they are shown.
  typedef struct packed {
    tbt_emask_t good;
    tbt_emask_t bad;
  } tbt_verdict_t;

  // Channel status from the arbiter
  typedef struct packed {
    logic stale;
    logic gap;
    logic verify_mode;
  } tbt_chan_status_t;

  // Extractor to book: one price token a cycle at most on the decision path
  typedef enum logic [1:0] {
    TOK_ONE_SIDED = 2'd0,
    TOK_TWO_SIDED = 2'd1
  } tbt_token_kind_e;

  typedef enum logic {
    SIDE_BID = 1'b0,
    SIDE_ASK = 1'b1
  } tbt_side_e;

  // early: line A's token of a cycle in which both live contexts decided one; it is shown one
  // cycle ahead of the nominal time and its orders are held LAT_EARLY_HOLD cycles
  typedef struct packed {
    logic                  valid;
    tbt_token_kind_e       kind;
    tbt_side_e             side;
    logic                  early;
    logic [EPOCH_W-1:0]    epoch;
    logic                  open;
    logic [CHANNEL_W-1:0]  channel;
    logic [CTX_W-1:0]      ctx;
    logic                  replay;
    logic [TEMPLATE_W-1:0] template_id;
    logic [STAMP_W-1:0]    stamp;
    logic [INST_W-1:0]     instrument;
    logic [PRICE_W-1:0]    bid_price;
    logic [PRICE_W-1:0]    ask_price;
  } tbt_msg_token_t;

  // Extractor to book's size path: every size field, one token a cycle at most, never on the
  // decision path. bid_price and ask_price are the prices of the message's price token (zero for
  // a side the message does not carry), so that the book can drop the sizes of a quote whose
  // prices the band check drops.
  typedef struct packed {
    logic                 valid;
    logic                 bid_valid;
    logic                 ask_valid;
    logic [EPOCH_W-1:0]   epoch;
    logic                 open;
    logic [CHANNEL_W-1:0] channel;
    logic [INST_W-1:0]    instrument;
    logic [SIZE_W-1:0]    bid_size;
    logic [SIZE_W-1:0]    ask_size;
    logic [PRICE_W-1:0]   bid_price;
    logic [PRICE_W-1:0]   ask_price;
  } tbt_size_token_t;

  // Prices of one top of book
  typedef struct packed {
    logic [PRICE_W-1:0] bid_price;
    logic [PRICE_W-1:0] ask_price;
  } tbt_quote_t;

  // Top of book
  typedef struct packed {
    logic [PRICE_W-1:0] bid_price;
    logic [PRICE_W-1:0] ask_price;
    logic [SIZE_W-1:0]  bid_size;
    logic [SIZE_W-1:0]  ask_size;
  } tbt_top_t;

  // Pair slot of an instrument row, one per lane
  typedef enum logic {
    LEG_A = 1'b0,
    LEG_B = 1'b1
  } tbt_leg_e;

  typedef struct packed {
    logic             valid;
    logic [ROW_W-1:0] row;
    tbt_leg_e         leg;
  } tbt_pair_slot_t;

  // Per-instrument risk limits, copied into the pair rows of its legs
  typedef struct packed {
    logic [QTY_W-1:0]      max_qty;
    logic [POS_W-1:0]      max_position;
    logic [NOTIONAL_W-1:0] max_notional;
    logic [HPRICE_W-1:0]   collar;
  } tbt_limits_t;

  // Book to one pair lane: the message's instrument as a leg of that lane
  typedef struct packed {
    logic                 valid;
    logic                 early;
    logic [EPOCH_W-1:0]   epoch;
    logic                 open;
    logic [CHANNEL_W-1:0] channel;
    logic                 replay;
    logic [STAMP_W-1:0]   stamp;
    logic [INST_W-1:0]    instrument;
    logic [SESSION_W-1:0] session;
    tbt_pair_slot_t       slot;
    logic                 inhibit;
    logic                 refresh;
    logic                 speculative;
    tbt_quote_t           top;
    tbt_quote_t           committed;
  } tbt_book_lane_t;

  // Pair slots of one instrument as the host commits them, book to risk gate
  typedef struct packed {
    logic                           valid;
    logic [INST_W-1:0]              instrument;
    tbt_pair_slot_t [NUM_LANES-1:0] slots;
  } tbt_slot_upd_t;

  // A pair leg whose instrument changes, book to one lane
  typedef struct packed {
    logic             valid;
    logic [ROW_W-1:0] row;
    tbt_leg_e         leg;
  } tbt_remap_t;

  // Limit fan-out from the instrument table into one lane
  typedef struct packed {
    logic             valid;
    logic [ROW_W-1:0] row;
    tbt_leg_e         leg;
    tbt_limits_t      limits;
  } tbt_limit_upd_t;

  // Pair trigger state machine
  typedef enum logic [2:0] {
    PAIR_FLAT = 3'd0,
    PAIR_ENTRY_PENDING = 3'd1,
    PAIR_LONG = 3'd2,
    PAIR_SHORT = 3'd3,
    PAIR_EXIT_PENDING = 3'd4,
    PAIR_HALTED = 3'd5
  } tbt_pair_state_e;

  typedef enum logic [1:0] {
    MODE_OFF = 2'd0,
    MODE_SHADOW = 2'd1,
    MODE_LEAD_LEG = 2'd2,
    MODE_BOTH_LEGS = 2'd3
  } tbt_pair_mode_e;

  typedef enum logic [1:0] {
    PRICE_SEL_BID = 2'd0,
    PRICE_SEL_ASK = 2'd1,
    PRICE_SEL_MID = 2'd2
  } tbt_price_sel_e;

  typedef enum logic [1:0] {
    ACT_NONE = 2'd0,
    ACT_ENTER_LONG = 2'd1,
    ACT_ENTER_SHORT = 2'd2,
    ACT_EXIT = 2'd3
  } tbt_action_e;

  typedef enum logic [2:0] {
    HCMD_NONE = 3'd0,
    HCMD_CONFIRM_FILL = 3'd1,
    HCMD_REJECT = 3'd2,
    HCMD_CLEAR_HALT = 3'd3,
    HCMD_FORCE_STATE = 3'd4
  } tbt_host_cmd_e;

  // Host pair command, entering a lane between messages
  typedef struct packed {
    logic             valid;
    tbt_host_cmd_e    cmd;
    logic [ROW_W-1:0] row;
    tbt_pair_state_e  force_state;
  } tbt_pair_cmd_t;

  // Risk fail reasons, one bit each
  typedef struct packed {
    logic inhibit;
    logic price;
    logic qty;
    logic notional;
    logic collar;
    logic position;
    logic pair_tokens;
    logic global_tokens;
    logic queue_full;
    logic kill;
    logic heartbeat;
  } tbt_risk_reason_t;

  // One leg order as a lane proposes it
  typedef enum logic {
    ORDER_BUY  = 1'b0,
    ORDER_SELL = 1'b1
  } tbt_order_side_e;

  typedef struct packed {
    logic                 valid;
    logic [INST_W-1:0]    instrument;
    logic [SESSION_W-1:0] session;
    tbt_order_side_e      side;
    logic [QTY_W-1:0]     qty;
    logic [PRICE_W-1:0]   price;
    logic [POS_W:0]       headroom;
    tbt_risk_reason_t     precheck_fail;
  } tbt_leg_order_t;

  // Lane to risk gate, at the decision. dep: the deciding message's own open epoch and every open
  // epoch whose speculative state the decision read; replay: the deciding message came from a
  // buffer, so its orders are not timed in the histogram
  typedef struct packed {
    logic                 valid;
    logic                 early;
    logic                 replay;
    tbt_emask_t           dep;
    logic [EPOCH_W-1:0]   epoch;
    logic [CHANNEL_W-1:0] channel;
    logic [STAMP_W-1:0]   stamp;
    logic [PAIR_W-1:0]    pair;
    tbt_action_e          action;
    logic                 shadow;
    tbt_leg_order_t [1:0] leg;
    logic [ZREP_W-1:0]    z_report;
    logic                 z_saturated;
  } tbt_lane_action_t;

  localparam int unsigned NUM_RISK_REASONS = $bits(tbt_risk_reason_t);

  // Risk gate back to the lane
  typedef struct packed {
    logic             valid;
    logic [ROW_W-1:0] row;
    tbt_emask_t       dep;
    logic             pass;
    tbt_risk_reason_t reason;
  } tbt_risk_result_t;

  // Order queue entry, a flop table in the order builder. dep: ids still without a verdict that
  // the order depends on (verified when empty); verify: the deciding channel's verify mode;
  // last_leg: the action's last order, so that its legs start back to back; replay: as in the
  // lane's action
  typedef struct packed {
    logic                    valid;
    logic                    started;
    logic                    verify;
    logic                    early;
    logic                    replay;
    logic                    last_leg;
    tbt_emask_t              dep;
    logic [EPOCH_W-1:0]      epoch;
    logic [CHANNEL_W-1:0]    channel;
    logic [INST_W-1:0]       instrument;
    logic signed [QTY_W-1:0] qty;
    logic [PRICE_W-1:0]      price;
    logic [PAIR_W-1:0]       pair;
    logic [SESSION_W-1:0]    session;
    logic [STAMP_W-1:0]      stamp;
  } tbt_order_entry_t;

  // Committed positions of one pair's legs, read by its lane
  typedef struct packed {
    logic             valid;
    logic [ROW_W-1:0] row;
  } tbt_pos_read_t;

  typedef struct packed {
    logic signed [POS_W-1:0] leg_a;
    logic signed [POS_W-1:0] leg_b;
  } tbt_pos_pair_t;

  // Order state changes reported when an order's FCS leaves or its frame is aborted
  typedef struct packed {
    logic                    valid;
    logic                    aborted;
    logic [INST_W-1:0]       instrument;
    logic signed [QTY_W-1:0] qty;
    logic [PAIR_W-1:0]       pair;
    logic [SESSION_W-1:0]    session;
    tbt_emask_t              dep;
  } tbt_order_done_t;

  // Error counts of one cycle, from each unit to time and statistics
  typedef struct packed {
    logic [1:0] duplicate;
    logic       gap;
    logic       stale;
  } tbt_arb_stat_t;

  typedef struct packed {
    logic foreign;
    logic parity;
    logic crossed;
    logic band;
  } tbt_book_stat_t;

  typedef struct packed {
    logic                                  parity;
    logic [NUM_RISK_REASONS-1:0][LANE_W:0] fails;
  } tbt_risk_stat_t;

  typedef struct packed {
    logic aborted;
    logic unverified;
    logic parity;
  } tbt_order_stat_t;

  // CRC-32 (IEEE 802.3, reflected) over the bytes of a word selected by keep, lane 0 first
  function automatic logic [31:0] crc32_bytes(input logic [31:0] crc, input logic [63:0] data,
                                              input logic [7:0] keep);
    logic [31:0] next;
    next = crc;
    for (int b = 0; b < 8; b++) begin
      if (keep[b]) begin
        next = next ^ {24'd0, data[8*b+:8]};
        for (int k = 0; k < 8; k++) begin
          next = next[0] ? ((next >> 1) ^ CRC32_POLY_REFLECTED) : (next >> 1);
        end
      end
    end
    return next;
  endfunction

  // Ones'-complement 16-bit sum with end-around carry
  function automatic logic [15:0] ones_add16(input logic [15:0] a, input logic [15:0] b);
    logic [16:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return sum[15:0] + {15'd0, sum[16]};
  endfunction

  // Even parity over a vector
  function automatic logic parity_of(input logic [511:0] value);
    return ^value;
  endfunction

endpackage
