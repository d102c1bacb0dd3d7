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

  // Message in the lane, cycle 9
  typedef struct packed {
    logic [EPOCH_W-1:0]   epoch;
    logic [CHANNEL_W-1:0] channel;
    logic [INST_W-1:0]    instrument;
    logic [SESSION_W-1:0] session;
    tbt_pair_slot_t       slot;
    logic                 inhibit;
    tbt_quote_t           top;
    tbt_quote_t           committed;
  } tbt_lane_msg_t;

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
    logic                 replay;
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

  // Where a version's deadline comes from after the updates of one cycle: its own version, the
  // version below it that the decision copied, or the deadline that the decision or the host wrote
  typedef enum logic [1:0] {
    DEADLINE_KEEP   = 2'd0,
    DEADLINE_COPY   = 2'd1,
    DEADLINE_DECIDE = 2'd2,
    DEADLINE_HOST   = 2'd3
  } tbt_lane_deadline_from_e;

  typedef struct packed {
    tbt_lane_versions_t                         versions;
    tbt_lane_deadline_from_e [NUM_VERSIONS-1:0] deadline_from;
  } tbt_lane_chain_t;

  function automatic tbt_emask_t epoch_bit(input logic [EPOCH_W-1:0] epoch);
    return tbt_emask_t'(1) << epoch;
  endfunction

  // Version selects by a 2-bit index, written out so that index 3 reads version 0 and not past
  // the end of the arrays
  function automatic tbt_lane_pair_t version_value(input tbt_lane_pair_t [NUM_VERSIONS-1:0] value,
                                                   input logic [1:0] index);
    case (index)
      2'd1: return value[1];
      2'd2: return value[2];
      default: return value[0];
    endcase
  endfunction

  function automatic tbt_emask_t version_mask(input tbt_emask_t [NUM_VERSIONS-1:0] mask,
                                              input logic [1:0] index);
    case (index)
      2'd1: return mask[1];
      2'd2: return mask[2];
      default: return mask[0];
    endcase
  endfunction

  function automatic logic version_bit(input logic [NUM_VERSIONS-1:0] bits,
                                       input logic [1:0] index);
    case (index)
      2'd1: return bits[1];
      2'd2: return bits[2];
      default: return bits[0];
    endcase
  endfunction

  function automatic logic [1:0] version_source(input logic [NUM_VERSIONS-1:0][1:0] source,
                                                input logic [1:0] index);
    case (index)
      2'd1: return source[1];
      2'd2: return source[2];
      default: return source[0];
    endcase
  endfunction

  // Newest version left after the bad mask, so that its value need not wait for the collapse
  function automatic logic [1:0] newest_kept(
      input logic [1:0] count, input tbt_emask_t [NUM_VERSIONS-1:1] mask, input tbt_emask_t bad);
    logic [1:0] kept;
    kept = count;
    if ((count != 2'd0) && ((mask[1] & bad) != '0)) begin
      kept = 2'd0;
    end else if ((count == 2'd2) && ((mask[2] & bad) != '0)) begin
      kept = 2'd1;
    end
    return kept;
  endfunction

  // Verdict on the versions of one pair: drop every version that holds a bad id, clear the good
  // ids, promote the newest version whose mask is empty, and keep the newer of two equal masks.
  // source[k] names the version whose value ends up at index k.
  typedef struct packed {
    tbt_lane_versions_t           versions;
    logic [NUM_VERSIONS-1:0][1:0] source;
  } tbt_lane_settled_t;

  function automatic tbt_lane_settled_t collapse(input tbt_lane_versions_t versions,
                                                 input tbt_verdict_t verdict);
    logic [NUM_VERSIONS-1:0][1:0] source;
    tbt_lane_versions_t next;
    logic [1:0] kept;
    tbt_emask_t older;
    tbt_emask_t newer;
    next = versions;
    source = {2'd2, 2'd1, 2'd0};
    kept = newest_kept(versions.count, versions.mask[NUM_VERSIONS-1:1], verdict.bad);
    older = versions.mask[1] & ~verdict.good;
    newer = versions.mask[2] & ~verdict.good;
    next.count = kept;
    next.mask[1] = older;
    next.mask[2] = newer;
    if (kept == 2'd1) begin
      if (older == '0) begin
        next.value[0] = versions.value[1];
        source[0] = 2'd1;
        next.count = 2'd0;
      end
    end else if (kept == 2'd2) begin
      if (newer == '0) begin
        next.value[0] = versions.value[2];
        source[0] = 2'd2;
        next.count = 2'd0;
      end else if (older == '0) begin
        next.value[0] = versions.value[1];
        next.value[1] = versions.value[2];
        next.mask[1] = newer;
        source[0] = 2'd1;
        source[1] = 2'd2;
        next.count = 2'd1;
      end else if (older == newer) begin
        next.value[1] = versions.value[2];
        source[1] = 2'd2;
        next.count = 2'd1;
      end
    end
    for (int k = 0; k < NUM_VERSIONS; k++) begin
      if (k > int'(next.count)) begin
        next.mask[k] = '0;
      end
    end
    next.mask[0] = '0;
    return '{versions: next, source: source};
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

  // Timeout scan on the versions of one pair
  function automatic tbt_lane_versions_t scan_versions(
      input tbt_lane_versions_t versions, input logic hit, input logic [NUM_VERSIONS-1:0] expired,
      input logic [NUM_VERSIONS-1:0] halts);
    tbt_lane_versions_t next;
    next = versions;
    if (hit) begin
      for (int k = 0; k < NUM_VERSIONS; k++) begin
        if (expired[k]) begin
          next.value[k].deadline_active = 1'b0;
        end
        if (halts[k]) begin
          next.value[k].halt = 1'b1;
        end
      end
    end
    return next;
  endfunction

  // Versions read for an update, which never reads a deadline
  function automatic tbt_lane_versions_t without_deadlines(input tbt_lane_versions_t versions);
    tbt_lane_versions_t next;
    next = versions;
    for (int k = 0; k < NUM_VERSIONS; k++) begin
      next.value[k].deadline = '0;
    end
    return next;
  endfunction

  // Whether an operation writes a slot's deadline, and the deadline it writes
  function automatic logic writes_deadline(input tbt_pair_state_e state, input tbt_lane_op_e kind,
                                           input tbt_pair_state_e target);
    case (kind)
      OP_ACT:     return 1'b1;
      OP_CONFIRM: return state == PAIR_EXIT_PENDING;
      OP_FORCE:   return target != PAIR_HALTED;
      default:    return 1'b0;
    endcase
  endfunction

  function automatic logic [DEADLINE_W-1:0] written_deadline(
      input tbt_lane_op_e kind, input logic [DEADLINE_W-1:0] cooldown_end,
      input logic [DEADLINE_W-1:0] deadline);
    return (kind == OP_CONFIRM) ? cooldown_end : deadline;
  endfunction

  // The mid is added up on entry and kept in the mirror, so the merge cycle only selects
  function automatic logic [HPRICE_W-1:0] leg_price(
      input logic [PRICE_W-1:0] bid, input logic [PRICE_W-1:0] ask, input logic [HPRICE_W-1:0] mid,
      input tbt_price_sel_e select);
    case (select)
      PRICE_SEL_BID: return {bid, 1'b0};
      PRICE_SEL_ASK: return {ask, 1'b0};
      default:       return mid;
    endcase
  endfunction

  // A zero side is absent, and the mid needs both sides
  function automatic logic leg_present(input logic [PRICE_W-1:0] bid, input logic [PRICE_W-1:0] ask,
                                       input tbt_price_sel_e select);
    case (select)
      PRICE_SEL_BID: return bid != '0;
      PRICE_SEL_ASK: return ask != '0;
      default:       return (bid != '0) && (ask != '0);
    endcase
  endfunction

  // Verdict on a message in flight: a bad id drops its decision, and good ids leave its mask
  function automatic tbt_lane_ctx_t ctx_verdict(input tbt_lane_ctx_t ctx,
                                                input tbt_verdict_t verdict);
    tbt_lane_ctx_t next;
    next = ctx;
    if ((ctx.dep & verdict.bad) != '0) begin
      next.valid = 1'b0;
    end
    next.dep = ctx.dep & ~verdict.good;
    return next;
  endfunction

endpackage
