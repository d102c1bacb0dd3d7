// Standing orders, pair halts and the unit's events. An order whose last FCS byte left while its
// dep was not empty waits in a small table with what is left of its dep. When the table is full,
// the order is kept by its pair instead: each pair has a mask of the ids its spilled orders still
// wait for, so nothing ever waits for room. Good verdicts clear bits and retire the entries that
// empty, and a bad one halts the pair and reports an unverified send, one pair a cycle. Every
// event source has a one-entry holding register in front of the output register. An event that
// finds its register full is dropped and counted on evt_drop, and an unverified send waits.
module tbt_order_events
  import tbt_pkg::*;
  import tbt_order_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input tbt_verdict_t arb_all_verdict,

    input logic                       build_events_end,
    input logic                       build_events_order,
    input logic                       build_events_aborted,
    input tbt_abort_e                 build_events_reason,
    input logic       [   PAIR_W-1:0] build_events_pair,
    input logic       [   INST_W-1:0] build_events_instrument,
    input logic       [  EPOCH_W-1:0] build_events_epoch,
    input tbt_emask_t                 build_events_dep,
    input logic       [  STAMP_W-1:0] build_events_stamp,
    input logic       [SESSION_W-1:0] build_events_session,
    input logic       [         31:0] build_events_order_id,
    input logic       [   TIME_W-1:0] build_events_tod,
    input logic       [  STAMP_W-1:0] build_events_latency,

    input logic                   store_events_drop,
    input logic [  SESSION_W-1:0] store_events_drop_session,
    input logic [FRAME_LEN_W-1:0] store_events_drop_bytes,

    output logic                        ord_lane_halt_valid,
    output logic           [PAIR_W-1:0] ord_lane_halt_pair,
    output logic                        events_host_unverified,
    output tbt_event_t                  evt,
    output logic                        evt_valid,
    input  logic                        evt_ready,
    output tbt_unit_drop_t              evt_drop
);

  localparam int unsigned SOURCES = 4;
  localparam int unsigned SRC_END = 0;
  localparam int unsigned SRC_PARITY = 1;
  localparam int unsigned SRC_DROP = 2;
  localparam int unsigned SRC_UNVERIFIED = 3;

  localparam int unsigned SLOT_W = $clog2(STANDING_SLOTS);
  localparam int unsigned PAIRS = 1 << PAIR_W;

  typedef struct packed {
    logic                 valid;
    logic                 halt;
    tbt_emask_t           dep;
    logic [EPOCH_W-1:0]   epoch;
    logic [PAIR_W-1:0]    pair;
    logic [SESSION_W-1:0] session;
    logic [INST_W-1:0]    instrument;
    logic [31:0]          order_id;
  } standing_t;

  standing_t  [STANDING_SLOTS-1:0] slot_q;
  tbt_emask_t [         PAIRS-1:0] pair_dep_q;
  logic       [         PAIRS-1:0] pair_halt_q;
  tbt_event_t [       SOURCES-1:0] held_q;
  logic       [       SOURCES-1:0] held_valid_q;

  logic                            record;
  logic                            record_slot;
  logic                            record_pair;
  logic                            sent_unverified;
  logic                            record_bad;
  tbt_emask_t                      record_dep;
  logic       [          SLOT_W:0] free_count;
  logic       [        SLOT_W-1:0] free_index;
  logic                            drain;
  logic                            drain_open;
  logic                            slot_halt;
  logic                            slot_drain;
  logic       [        SLOT_W-1:0] drain_index;
  logic                            pair_halt;
  logic                            pair_drain;
  logic       [        PAIR_W-1:0] pair_drain_index;
  logic                            parity_abort;
  logic       [       SOURCES-1:0] arrive;
  tbt_event_t [       SOURCES-1:0] arriving;
  logic                            out_load;
  logic       [       SOURCES-1:0] take;
  logic       [       SOURCES-1:0] lost;
  logic       [   UNIT_DROP_W-1:0] lost_count;
  logic       [              31:0] end_aux;

  // A sent order whose dep is not empty stands. The verdicts shown in the cycle the order
  // completes count as seen, for the table and for the flag of ORDER_SENT alike.
  assign record_dep = build_events_dep & ~arb_all_verdict.good;
  assign sent_unverified = record_dep != '0;
  assign record = build_events_end && build_events_order && !build_events_aborted
      && sent_unverified;
  assign record_bad = (build_events_dep & arb_all_verdict.bad) != '0;
  assign parity_abort = build_events_end && build_events_aborted
      && ((build_events_reason == ABORT_BODY_PARITY) || (build_events_reason == ABORT_HEADER_PARITY)
          || (build_events_reason == ABORT_STORE_PARITY));

  always_comb begin
    free_count  = '0;
    free_index  = '0;
    slot_halt   = 1'b0;
    drain_index = '0;
    for (int i = STANDING_SLOTS - 1; i >= 0; i--) begin
      if (!slot_q[i].valid) begin
        free_index = SLOT_W'(i);
      end
      if (slot_q[i].valid && slot_q[i].halt) begin
        slot_halt   = 1'b1;
        drain_index = SLOT_W'(i);
      end
    end
    for (int i = 0; i < STANDING_SLOTS; i++) begin
      free_count = free_count + (SLOT_W + 1)'(!slot_q[i].valid);
    end
  end

  always_comb begin
    pair_halt = 1'b0;
    pair_drain_index = '0;
    for (int p = PAIRS - 1; p >= 0; p--) begin
      if (pair_halt_q[p]) begin
        pair_halt = 1'b1;
        pair_drain_index = PAIR_W'(p);
      end
    end
  end

  // Table entries drain ahead of spilled pairs. A parity halt has the port this cycle, and the
  // drain needs its event register free.
  always_comb begin
    drain_open = 1'b1;
    if (parity_abort && build_events_order) begin
      drain_open = 1'b0;
    end
    if (held_valid_q[SRC_UNVERIFIED] && !take[SRC_UNVERIFIED]) begin
      drain_open = 1'b0;
    end
  end

  assign slot_drain = slot_halt && drain_open;
  assign pair_drain = pair_halt && !slot_halt && drain_open;
  assign drain = slot_drain || pair_drain;

  // A standing order takes a table entry while one is free at the start of its cycle, and
  // otherwise joins its pair's mask
  assign record_slot = record && (free_count != '0);
  assign record_pair = record && (free_count == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= '0;
    end else begin
      for (int i = 0; i < STANDING_SLOTS; i++) begin
        if (slot_q[i].valid && !slot_q[i].halt) begin
          if ((slot_q[i].dep & arb_all_verdict.bad) != '0) begin
            slot_q[i].halt <= 1'b1;
          end else begin
            slot_q[i].dep <= slot_q[i].dep & ~arb_all_verdict.good;
            if ((slot_q[i].dep & ~arb_all_verdict.good) == '0) begin
              slot_q[i].valid <= 1'b0;
            end
          end
        end
      end
      if (slot_drain) begin
        slot_q[drain_index].valid <= 1'b0;
        slot_q[drain_index].halt  <= 1'b0;
      end
      if (record_slot) begin
        slot_q[free_index].valid <= 1'b1;
        slot_q[free_index].halt <= record_bad;
        slot_q[free_index].dep <= record_bad ? build_events_dep : record_dep;
        slot_q[free_index].epoch <= build_events_epoch;
        slot_q[free_index].pair <= build_events_pair;
        slot_q[free_index].session <= build_events_session;
        slot_q[free_index].instrument <= build_events_instrument;
        slot_q[free_index].order_id <= build_events_order_id;
      end
    end
  end

  // Orders kept by pair
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_dep_q  <= '0;
      pair_halt_q <= '0;
    end else begin
      // A halt raised in the cycle of its pair's drain is a new one and stays set
      if (pair_drain) begin
        pair_halt_q[pair_drain_index] <= 1'b0;
      end
      for (int p = 0; p < PAIRS; p++) begin
        if ((pair_dep_q[p] & arb_all_verdict.bad) != '0) begin
          pair_dep_q[p]  <= '0;
          pair_halt_q[p] <= 1'b1;
        end else begin
          pair_dep_q[p] <= pair_dep_q[p] & ~arb_all_verdict.good;
        end
      end
      if (record_pair) begin
        if (record_bad) begin
          pair_halt_q[build_events_pair] <= 1'b1;
        end else if ((pair_dep_q[build_events_pair] & arb_all_verdict.bad) != '0) begin
          pair_dep_q[build_events_pair] <= record_dep;
        end else begin
          pair_dep_q[build_events_pair] <= (pair_dep_q[build_events_pair]
              & ~arb_all_verdict.good) | record_dep;
        end
      end
    end
  end

  // Pair halts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ord_lane_halt_valid <= 1'b0;
      ord_lane_halt_pair <= '0;
      events_host_unverified <= 1'b0;
    end else begin
      ord_lane_halt_valid <= (parity_abort && build_events_order) || drain;
      events_host_unverified <= drain;
      if (parity_abort && build_events_order) begin
        ord_lane_halt_pair <= build_events_pair;
      end else if (slot_drain) begin
        ord_lane_halt_pair <= slot_q[drain_index].pair;
      end else if (pair_drain) begin
        ord_lane_halt_pair <= pair_drain_index;
      end
    end
  end

  // Event records
  assign end_aux = {6'd0, build_events_instrument, 6'd0, build_events_session, build_events_pair};

  always_comb begin
    arriving = '0;
    arrive   = '0;
    for (int s = 0; s < SOURCES; s++) begin
      arriving[s].unit = UNIT_ORDER;
    end

    arrive[SRC_END] = build_events_end && build_events_order;
    arriving[SRC_END].code = build_events_aborted ? EVT_ORDER_ABORT : EVT_ORDER_SENT;
    arriving[SRC_END].flags = build_events_aborted ? build_events_reason : {3'd0, sent_unverified};
    arriving[SRC_END].id = build_events_order_id[15:0];
    arriving[SRC_END].aux = end_aux;
    arriving[SRC_END].data0 = build_events_tod;
    arriving[SRC_END].data1 = {build_events_latency, build_events_stamp, build_events_order_id};
    if (build_events_aborted) begin
      arriving[SRC_END].data1 = {
        16'd0, 8'(build_events_dep), 8'(build_events_epoch), build_events_order_id
      };
    end

    arrive[SRC_PARITY] = parity_abort;
    arriving[SRC_PARITY].code = EVT_PARITY;
    arriving[SRC_PARITY].flags = build_events_reason;
    arriving[SRC_PARITY].id = (build_events_reason == ABORT_BODY_PARITY)
        ? 16'(build_events_instrument) : 16'(build_events_session);
    arriving[SRC_PARITY].aux = build_events_order ? end_aux : 32'(build_events_session) << 8;

    arrive[SRC_DROP] = store_events_drop;
    arriving[SRC_DROP].code = EVT_HOST_FRAME_DROP;
    arriving[SRC_DROP].id = 16'(store_events_drop_session);
    arriving[SRC_DROP].aux = 32'(store_events_drop_bytes);

    arrive[SRC_UNVERIFIED] = drain;
    arriving[SRC_UNVERIFIED].code = EVT_UNVERIFIED_SEND;
    if (slot_drain) begin
      arriving[SRC_UNVERIFIED].id = slot_q[drain_index].order_id[15:0];
      arriving[SRC_UNVERIFIED].aux = {
        6'd0,
        slot_q[drain_index].instrument,
        6'd0,
        slot_q[drain_index].session,
        slot_q[drain_index].pair
      };
      arriving[SRC_UNVERIFIED].data0 = {
        48'd0, 8'(slot_q[drain_index].dep), 8'(slot_q[drain_index].epoch)
      };
      arriving[SRC_UNVERIFIED].data1 = 64'(slot_q[drain_index].order_id);
    end else begin
      arriving[SRC_UNVERIFIED].flags = 4'd1;
      arriving[SRC_UNVERIFIED].aux   = 32'(pair_drain_index);
    end
  end

  // Output register, lowest source first
  assign out_load = !evt_valid || evt_ready;
  always_comb begin
    take = '0;
    if (out_load) begin
      for (int s = SOURCES - 1; s >= 0; s--) begin
        if (held_valid_q[s]) begin
          take = '0;
          take[s] = 1'b1;
        end
      end
    end
  end

  // Events lost this cycle
  assign lost = arrive & held_valid_q & ~take;
  assign lost_count = tbt_unit_drop_t'(lost[SRC_END]) + tbt_unit_drop_t'(lost[SRC_PARITY])
      + tbt_unit_drop_t'(lost[SRC_DROP]) + tbt_unit_drop_t'(lost[SRC_UNVERIFIED]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
      held_valid_q <= '0;
      evt <= '0;
      evt_valid <= 1'b0;
      evt_drop <= '0;
    end else begin
      evt_drop <= lost_count;
      for (int s = 0; s < SOURCES; s++) begin
        if (take[s]) begin
          held_valid_q[s] <= 1'b0;
        end
        if (arrive[s] && !lost[s]) begin
          held_q[s] <= arriving[s];
          held_valid_q[s] <= 1'b1;
        end
      end
      if (out_load) begin
        evt_valid <= |held_valid_q;
        for (int s = 0; s < SOURCES; s++) begin
          if (take[s]) begin
            evt <= held_q[s];
          end
        end
      end
    end
  end

endmodule
