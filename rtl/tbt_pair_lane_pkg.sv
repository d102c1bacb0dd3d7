// Records private to the pair lane
package tbt_pair_lane_pkg;

  import tbt_pkg::*;

  localparam int unsigned AGGRESSION_W = 16;
  localparam int unsigned DEADLINE_W = 32;
  localparam int unsigned TOTAL_W = POS_W + 6;
  localparam int unsigned HEADROOM_W = POS_W + 1;
  localparam int unsigned NB_W = BETA_W + 1;
  localparam int unsigned NMU_W = MU_W + 1;

  // Parity error sources of one message, also the bits of PARITY_INJECT
  localparam int unsigned PERR_MIRROR = 0;
  localparam int unsigned PERR_PARAM = 1;
  localparam int unsigned PERR_LIMIT = 2;
  localparam int unsigned NUM_PERR = 3;

  // Pair parameters, one bank
  typedef struct packed {
    logic signed [BETA_W-1:0] beta;
    logic signed [MU_W-1:0]   mu;
    logic [RECIP_W-1:0]       recip;
    logic [THRESH_W-1:0]      entry;
    logic [THRESH_W-1:0]      exit_level;
    logic [THRESH_W-1:0]      hysteresis;
    logic [QTY_W-1:0]         qty_a;
    logic [QTY_W-1:0]         qty_b;
    logic [AGGRESSION_W-1:0]  aggression;
    logic [DEADLINE_W-1:0]    cooldown;
    logic [DEADLINE_W-1:0]    timeout;
    tbt_pair_mode_e           mode;
    tbt_price_sel_e           select_a;
    tbt_price_sel_e           select_b;
  } tbt_lane_param_t;

  typedef struct packed {
    tbt_lane_param_t param;
    logic            parity;
  } tbt_lane_param_entry_t;

  typedef struct packed {
    tbt_limits_t limits;
    logic        parity;
  } tbt_lane_limit_entry_t;

  // Mirror of one leg in one slot
  typedef struct packed {
    logic                 valid;
    logic [INST_W-1:0]    instrument;
    logic [SESSION_W-1:0] session;
    logic [CHANNEL_W-1:0] channel;
    logic                 inhibit;
    logic [PRICE_W-1:0]   bid;
    logic [PRICE_W-1:0]   ask;
    logic [HPRICE_W-1:0]  mid;
    logic                 parity;
  } tbt_lane_leg_t;

  // Committed top of a leg, the centre of its collar
  typedef struct packed {
    logic [PRICE_W-1:0] bid;
    logic [PRICE_W-1:0] ask;
  } tbt_lane_committed_t;

  // Mirror word: two slots of both legs, indexed [slot][leg]
  typedef tbt_lane_leg_t [1:0][1:0] tbt_lane_mirror_t;

  // A refresh record entering the lane, for the remap marks
  typedef struct packed {
    logic             valid;
    logic [ROW_W-1:0] row;
    tbt_leg_e         leg;
  } tbt_lane_refresh_t;

  // Trigger state of one pair in one slot
  typedef struct packed {
    tbt_pair_state_e       state;
    logic                  short_side;
    logic                  armed;
    logic                  halt;
    logic                  in_flight;
    logic                  deadline_active;
    logic [DEADLINE_W-1:0] deadline;
  } tbt_lane_pair_t;

  // Message context carried beside the math. dep: the message's own open epoch and the open
  // writer of the other leg's mirror entry it read
  typedef struct packed {
    logic                 valid;
    logic                 early;
    tbt_emask_t           dep;
    logic [EPOCH_W-1:0]   epoch;
    logic [CHANNEL_W-1:0] channel;
    logic [STAMP_W-1:0]   stamp;
    logic [ROW_W-1:0]     row;
    logic                 z_valid;
    logic                 inhibit;
    logic [CHANNEL_W-1:0] channel_a;
    logic [CHANNEL_W-1:0] channel_b;
    logic [INST_W-1:0]    instrument_a;
    logic [INST_W-1:0]    instrument_b;
    logic [SESSION_W-1:0] session_a;
    logic [SESSION_W-1:0] session_b;
    tbt_pair_mode_e       mode;
    logic [QTY_W-1:0]     qty_a;
    logic [QTY_W-1:0]     qty_b;
    logic [2:0]           parity_error;
  } tbt_lane_ctx_t;

  // Exact compares of z against the thresholds
  typedef struct packed {
    logic at_or_above_entry;
    logic at_or_below_minus_entry;
    logic at_or_above_minus_exit;
    logic at_or_below_exit;
    logic inside_rearm;
  } tbt_lane_compare_t;

  // Pre-check result of one leg order in one direction
  typedef struct packed {
    logic [PRICE_W-1:0] price;
    tbt_risk_reason_t   fail;
  } tbt_lane_precheck_t;

  // Per-pair state operations, applied in one cycle in this order of priority
  typedef enum logic [3:0] {
    OP_NONE = 4'd0,
    OP_ARM = 4'd1,
    OP_ACT = 4'd2,
    OP_RISK_PASS = 4'd3,
    OP_RISK_FAIL = 4'd4,
    OP_CONFIRM = 4'd5,
    OP_REJECT = 4'd6,
    OP_CLEAR_HALT = 4'd7,
    OP_FORCE = 4'd8,
    OP_HALT = 4'd9
  } tbt_lane_op_e;

  typedef struct packed {
    tbt_lane_op_e          kind;
    tbt_pair_state_e       state;
    logic                  short_side;
    logic                  armed;
    logic                  in_flight;
    logic                  deadline_active;
    logic [DEADLINE_W-1:0] deadline;
    logic [DEADLINE_W-1:0] cooldown_end;
  } tbt_lane_op_t;

  typedef struct packed {
    logic [ROW_W-1:0] row;
    tbt_emask_t       dep;
    tbt_lane_op_t     op;
  } tbt_lane_update_t;

  // Trigger state of one pair: the committed version and up to two speculative ones, the newer's
  // mask a strict superset of the older's. Index 0 is the committed version, count the newest.
  localparam int unsigned NUM_VERSIONS = 3;

  typedef struct packed {
    tbt_lane_pair_t [NUM_VERSIONS-1:0] value;
    tbt_emask_t [NUM_VERSIONS-1:0]     mask;
    logic [1:0]                        count;
  } tbt_lane_versions_t;

  function automatic tbt_emask_t epoch_bit(input logic [EPOCH_W-1:0] epoch);
    return tbt_emask_t'(1) << epoch;
  endfunction

  // Deadline reached, modulo the counter width: now - deadline is below 2^31
  function automatic logic deadline_reached(input logic [DEADLINE_W-1:0] now,
                                            input logic [DEADLINE_W-1:0] deadline);
    logic [DEADLINE_W-1:0] diff;
    diff = now - deadline;
    return !diff[DEADLINE_W-1];
  endfunction

  // One operation on one slot of a pair
  function automatic tbt_lane_pair_t apply_update(input tbt_lane_pair_t slot,
                                                  input tbt_lane_op_t update);
    tbt_lane_pair_t next;
    next = slot;
    case (update.kind)
      OP_ARM: begin
        next.armed = next.armed | update.armed;
      end
      OP_ACT: begin
        next.state           = update.state;
        next.short_side      = update.short_side;
        next.armed           = 1'b0;
        next.in_flight       = update.in_flight;
        next.deadline_active = update.deadline_active;
        next.deadline        = update.deadline;
      end
      OP_RISK_PASS: begin
        next.in_flight = 1'b0;
      end
      OP_RISK_FAIL: begin
        next.in_flight = 1'b0;
        next.armed     = 1'b0;
        if (slot.state == PAIR_ENTRY_PENDING) begin
          next.state           = PAIR_FLAT;
          next.deadline_active = 1'b0;
        end else if (slot.state == PAIR_EXIT_PENDING) begin
          next.state           = slot.short_side ? PAIR_SHORT : PAIR_LONG;
          next.deadline_active = 1'b0;
        end
      end
      OP_CONFIRM: begin
        if (slot.state == PAIR_ENTRY_PENDING) begin
          next.state           = slot.short_side ? PAIR_SHORT : PAIR_LONG;
          next.deadline_active = 1'b0;
        end else if (slot.state == PAIR_EXIT_PENDING) begin
          next.state           = PAIR_FLAT;
          next.armed           = 1'b0;
          next.deadline_active = 1'b1;
          next.deadline        = update.cooldown_end;
        end
      end
      OP_REJECT: begin
        if (slot.state == PAIR_ENTRY_PENDING) begin
          next.state           = PAIR_FLAT;
          next.armed           = 1'b0;
          next.deadline_active = 1'b0;
        end else if (slot.state == PAIR_EXIT_PENDING) begin
          next.state           = slot.short_side ? PAIR_SHORT : PAIR_LONG;
          next.deadline_active = 1'b0;
        end
      end
      OP_CLEAR_HALT: begin
        if (slot.halt || (slot.state == PAIR_HALTED)) begin
          next.halt            = 1'b0;
          next.state           = PAIR_FLAT;
          next.armed           = 1'b0;
          next.deadline_active = 1'b0;
        end
      end
      OP_FORCE: begin
        if (update.state == PAIR_HALTED) begin
          next.halt = 1'b1;
        end else begin
          next.halt  = 1'b0;
          next.state = update.state;
          if ((update.state == PAIR_LONG) || (update.state == PAIR_SHORT)) begin
            next.short_side = update.state == PAIR_SHORT;
          end
          next.armed           = 1'b0;
          next.deadline_active = update.deadline_active;
          next.deadline        = update.deadline;
        end
      end
      OP_HALT: begin
        next.halt = 1'b1;
      end
      default: begin
      end
    endcase
    return next;
  endfunction

endpackage
