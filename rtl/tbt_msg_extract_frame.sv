// Frame state of one context of the merged stream. Beats are cut into messages as
// they arrive: each message's bytes are copied by message offset into one of two
// windows (the current message and the one starting behind it in the same beat),
// the next cycle muxes the template's fields out of the windows, and the tokens
// decided there are registered older message first.
module tbt_msg_extract_frame
  import tbt_pkg::*;
  import tbt_msg_extract_pkg::*;
#(
    parameter int unsigned NUM_TEMPLATES   = tbt_pkg::NUM_TEMPLATES,
    parameter int unsigned NUM_INSTRUMENTS = tbt_pkg::NUM_INSTRUMENTS,
    parameter int unsigned LANES           = MRG_BYTES,
    parameter int unsigned CTX             = CTX_BUF
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  tbt_extract_cfg_t                          cfg,
    input  tbt_template_t         [NUM_TEMPLATES-1:0] templates,
    input  logic                  [NUM_TEMPLATES-1:0] template_ok,
    input  tbt_template_derived_t [NUM_TEMPLATES-1:0] template_derived,
    input  logic                  [NUM_TEMPLATES-1:0] template_qualify,
    input  tbt_verdict_t                              verdict,
    input  logic                  [      STAMP_W-1:0] time_all_cycle,
    input  tbt_mrg_part_t                             part,
    input  logic                                      take,
    output logic                                      live_next,
    output tbt_msg_token_t        [              1:0] price_q,
    output logic                  [              1:0] qualify_q,
    output tbt_size_token_t       [              1:0] size_q,
    output logic                                      evt_new,
    output tbt_event_t                                evt_record,
    output logic                  [              2:0] unknown_count,
    output logic                  [              2:0] instrument_count,
    output logic                  [              2:0] side_count,
    output logic                                      short_pulse,
    output logic                                      overrun_pulse
);

  localparam int unsigned TEMPLATE_IDX_W = $clog2(NUM_TEMPLATES);
  localparam logic [15:0] NO_LIMIT = 16'h8000;

  typedef struct packed {
    logic       hit;
    logic [7:0] value;
  } beat_byte_t;

  // Byte in lane index rel of the beat, if it is a payload lane
  function automatic beat_byte_t lane_byte(
      input logic [MRG_DATA_W-1:0] data, input logic [MRG_BYTES-1:0] keep, input logic [15:0] rel);
    lane_byte.hit   = (rel < 16'(MRG_BYTES)) && keep[rel[MRG_LANE_W-1:0]];
    lane_byte.value = data[8*rel[MRG_LANE_W-1:0]+:8];
  endfunction

  typedef struct packed {
    logic        known;
    logic [7:0]  byte0;
    logic [7:0]  byte1;
    logic [15:0] value;
  } msg_len_t;

  // Length field of the message whose byte 0 is in lane index base, merged with bytes seen
  // before
  function automatic msg_len_t length_field(
      input logic [MRG_DATA_W-1:0] data, input logic [MRG_BYTES-1:0] keep, input logic [15:0] base,
      input logic [3:0] len_offset, input logic len_wide, input logic len_big_endian,
      input logic seen_known, input logic [7:0] seen_byte0, input logic [7:0] seen_byte1);
    beat_byte_t first;
    beat_byte_t second;
    first = lane_byte(data, keep, base + 16'(len_offset));
    second = lane_byte(data, keep, base + 16'(len_offset) + 16'd1);
    length_field.byte0 = first.hit ? first.value : seen_byte0;
    length_field.byte1 = second.hit ? second.value : seen_byte1;
    length_field.known = seen_known || (len_wide ? second.hit : first.hit);
    if (!len_wide) begin
      length_field.value = {8'd0, length_field.byte0};
    end else if (len_big_endian) begin
      length_field.value = {length_field.byte0, length_field.byte1};
    end else begin
      length_field.value = {length_field.byte1, length_field.byte0};
    end
  endfunction

  // Lanes above LANES never carry a byte of this context
  tbt_mrg_part_t beat;
  logic accept;
  logic any_keep;
  logic [15:0] payload_end;
  logic [MRG_LANE_W-1:0] last_lane;

  always_comb begin
    beat = part;
    beat.keep = part.keep & MRG_BYTES'((1 << LANES) - 1);
  end

  assign accept = beat.valid && take;

  always_comb begin
    any_keep  = |beat.keep;
    last_lane = '0;
    for (int l = 0; l < MRG_BYTES; l++) begin
      if (beat.keep[l] && ((l == MRG_BYTES - 1) || !beat.keep[(l+1)%MRG_BYTES])) begin
        last_lane |= MRG_LANE_W'(l);
      end
    end
    payload_end = beat.offset + 16'(last_lane) + 16'd1;
  end

  logic datagram_q;
  logic current_q;
  logic [15:0] cur_start_q;
  logic [15:0] cur_filled_q;
  logic cur_len_known_q;
  logic [7:0] cur_len_byte0_q;
  logic [7:0] cur_len_byte1_q;
  logic [15:0] cur_len_value_q;

  logic active;
  logic [15:0] cur_start;
  logic [15:0] cur_filled;
  logic cur_seen_known;
  msg_len_t cur_len;
  logic [15:0] cur_end;
  logic [15:0] cur_high;
  logic cur_short;
  logic cur_ends;
  msg_len_t next_len;
  logic [15:0] next_high;
  logic next_short;
  logic overrun;

  // Everything that follows the length field is one add behind it: the next message's
  // lane base and its room in the beat are formed from the current ones.
  logic [15:0] cur_base;
  logic [15:0] next_base;
  logic [15:0] next_known_base;
  logic [16:0] span;

  always_comb begin
    active = accept && (beat.sof || datagram_q);
    cur_start = beat.sof ? 16'(cfg.header_len) : cur_start_q;
    cur_filled = beat.sof ? 16'd0 : cur_filled_q;
    cur_seen_known = !beat.sof && cur_len_known_q;
    cur_base = cur_start - beat.offset;
    span = (17'(last_lane) + 17'd1) - {cur_base[15], cur_base};
    cur_len = length_field(
      beat.data,
      beat.keep,
      cur_base,
      cfg.len_offset,
      cfg.len_wide,
      cfg.len_big_endian,
      cur_seen_known,
      cur_len_byte0_q,
      cur_len_byte1_q
    );
    cur_end = cur_start + cur_len.value;
    cur_short = active && cur_len.known && !cur_seen_known && (cur_len.value < 16'(MSG_MIN_BYTES));
    cur_ends = active && !cur_short && cur_len.known && any_keep && !span[16]
        && ({1'b0, cur_len.value} <= span);
    if (cur_ends) begin
      cur_high = cur_len.value;
    end else if (any_keep && !span[16] && (span != 17'd0) && (span[15:0] > cur_filled)) begin
      cur_high = span[15:0];
    end else begin
      cur_high = cur_filled;
    end

    // The next message's length field is always at least 16 bytes behind the current one, so
    // it never shares a beat with it: a length landing now cannot start one that lands now.
    next_base = cur_base + cur_len.value;
    next_known_base = cur_base + cur_len_value_q;
    next_len = length_field(
      beat.data,
      cur_seen_known ? beat.keep : '0,
      next_known_base,
      cfg.len_offset,
      cfg.len_wide,
      cfg.len_big_endian,
      1'b0,
      8'd0,
      8'd0
    );
    next_high = cur_ends ? span[15:0] - cur_len.value : 16'd0;
    next_short = cur_ends && next_len.known && (next_len.value < 16'(MSG_MIN_BYTES));
    overrun = active && beat.eof && !cur_short && !next_short
        && (cur_ends ? (span[15:0] != cur_len.value) : (cur_high != 16'd0));
  end

  // Message windows
  logic [1:0][MSG_WINDOW_BYTES-1:0][7:0] window_q;
  logic [1:0][MSG_WINDOW_BYTES-1:0] window_write;
  logic [1:0][MSG_WINDOW_BYTES-1:0][7:0] window_data;

  always_comb begin
    logic is_current;
    logic enable;
    logic [15:0] limit;
    beat_byte_t lane;
    for (int c = 0; c < 2; c++) begin
      is_current = current_q == 1'(c);
      enable = is_current ? active : (cur_ends && !cur_short);
      limit = (is_current && cur_len.known) ? cur_len.value : NO_LIMIT;
      for (int j = 0; j < MSG_WINDOW_BYTES; j++) begin
        lane = lane_byte(beat.data, beat.keep,
                         is_current ? cur_base + 16'(j) : (cur_base + 16'(j)) + cur_len.value);
        window_write[c][j] = enable && lane.hit && (16'(j) < limit);
        window_data[c][j] = lane.value;
      end
    end
  end

  // Template of each context, matched in the beat that brings its type byte
  logic [1:0] type_known_q;
  logic [1:0] matched_q;
  logic [1:0][TEMPLATE_IDX_W-1:0] template_id_q;
  logic [1:0] type_lands;
  logic [1:0] context_new;
  logic [1:0] type_matched;
  logic [1:0][TEMPLATE_IDX_W-1:0] type_template;
  logic [1:0][NUM_TEMPLATES-1:0] type_hits;
  logic [1:0][NUM_TEMPLATES-1:0] type_first;

  // Every lane is compared with every template first, so the lane choice comes last
  logic [MRG_BYTES-1:0][NUM_TEMPLATES-1:0] lane_hits;

  always_comb begin
    for (int l = 0; l < MRG_BYTES; l++) begin
      for (int t = 0; t < NUM_TEMPLATES; t++) begin
        lane_hits[l][t] = templates[t].valid && template_ok[t]
            && (templates[t].type_code == beat.data[8*l+:8]);
      end
    end
  end

  // Lowest matching template, as a one-hot mask and an OR of indices to keep it shallow.
  // The next message's type lane is found from the current start, so that only one
  // add follows its length field.
  always_comb begin
    logic [15:0] type_base;
    logic [15:0] cur_rel;
    logic [15:0] next_rel;
    logic cur_hit;
    logic next_hit;
    type_base = cur_base + 16'(cfg.type_offset);
    cur_rel = type_base;
    next_rel = next_base + 16'(cfg.type_offset);
    cur_hit = (cur_rel < 16'(MRG_BYTES)) && beat.keep[cur_rel[MRG_LANE_W-1:0]]
        && (!cur_len.known || (16'(cfg.type_offset) < cur_len.value));
    next_hit = (next_rel < 16'(MRG_BYTES)) && beat.keep[next_rel[MRG_LANE_W-1:0]];
    for (int c = 0; c < 2; c++) begin
      if (current_q == 1'(c)) begin
        type_lands[c]  = active && cur_hit;
        context_new[c] = beat.sof;
      end else begin
        type_lands[c]  = cur_ends && !cur_short && next_hit;
        context_new[c] = cur_ends && !cur_short;
      end
      type_hits[c] = lane_hits[(current_q == 1'(c)) ? cur_rel[MRG_LANE_W-1:0]
                                                      : next_rel[MRG_LANE_W-1:0]];
      type_first[c] = type_hits[c] & (~type_hits[c] + 1'b1);
      type_matched[c] = |type_hits[c];
      type_template[c] = '0;
      for (int t = 0; t < NUM_TEMPLATES; t++) begin
        type_template[c] |= type_first[c][t] ? TEMPLATE_IDX_W'(t) : '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      type_known_q <= '0;
      matched_q <= '0;
      template_id_q <= '0;
    end else if (active) begin
      for (int c = 0; c < 2; c++) begin
        if (type_lands[c]) begin
          type_known_q[c] <= 1'b1;
          matched_q[c] <= type_matched[c];
          template_id_q[c] <= type_template[c];
        end else if (context_new[c]) begin
          type_known_q[c] <= 1'b0;
        end
      end
    end
  end

  for (genvar c = 0; c < 2; c++) begin : g_window
    for (genvar j = 0; j < MSG_WINDOW_BYTES; j++) begin : g_byte
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          window_q[c][j] <= '0;
        end else if (window_write[c][j]) begin
          window_q[c][j] <= window_data[c][j];
        end
      end
    end
  end

  // Datagram and current message
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      datagram_q <= 1'b0;
      current_q <= 1'b0;
      cur_start_q <= '0;
      cur_filled_q <= '0;
      cur_len_known_q <= 1'b0;
      cur_len_byte0_q <= '0;
      cur_len_byte1_q <= '0;
      cur_len_value_q <= '0;
    end else if (active) begin
      datagram_q <= !beat.eof && !cur_short && !next_short;
      if (cur_ends) begin
        current_q <= !current_q;
        cur_start_q <= cur_end;
        cur_filled_q <= next_high;
        cur_len_known_q <= next_len.known;
        cur_len_byte0_q <= next_len.byte0;
        cur_len_byte1_q <= next_len.byte1;
        cur_len_value_q <= next_len.value;
      end else begin
        cur_start_q <= cur_start;
        cur_filled_q <= cur_high;
        cur_len_known_q <= cur_len.known;
        cur_len_byte0_q <= cur_len.byte0;
        cur_len_byte1_q <= cur_len.byte1;
        cur_len_value_q <= cur_len.value;
      end
    end
  end

  // Handed to the decision stage
  tbt_msg_seg_t [1:0] seg_s1;
  logic older_s1;
  logic [EPOCH_W-1:0] epoch_s1;
  logic open_s1;
  logic squash_s1;
  logic [CHANNEL_W-1:0] channel_s1;
  logic replay_s1;
  logic [STAMP_W-1:0] stamp_s1;
  logic short_s1;
  logic overrun_s1;
  logic [15:0] evt_start_s1;
  logic [15:0] evt_len_s1;
  logic [15:0] evt_end_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_s1 <= '0;
      older_s1 <= 1'b0;
      short_s1 <= 1'b0;
      overrun_s1 <= 1'b0;
    end else begin
      for (int c = 0; c < 2; c++) begin
        if (current_q == 1'(c)) begin
          seg_s1[c].valid <= active;
          seg_s1[c].dead  <= cur_short || (overrun && !cur_ends);
          seg_s1[c].low   <= cur_filled;
          seg_s1[c].high  <= cur_high;
        end else begin
          seg_s1[c].valid <= cur_ends && !cur_short;
          seg_s1[c].dead  <= next_short || overrun;
          seg_s1[c].low   <= 16'd0;
          seg_s1[c].high  <= next_high;
        end
      end
      older_s1   <= current_q;
      short_s1   <= cur_short || next_short;
      overrun_s1 <= overrun;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_s1 <= '0;
      open_s1 <= 1'b0;
      squash_s1 <= 1'b0;
      channel_s1 <= '0;
      replay_s1 <= 1'b0;
      stamp_s1 <= '0;
      evt_start_s1 <= '0;
      evt_len_s1 <= '0;
      evt_end_s1 <= '0;
    end else if (active) begin
      epoch_s1 <= beat.epoch;
      open_s1 <= beat.open && !verdict.good[beat.epoch] && !verdict.bad[beat.epoch];
      squash_s1 <= beat.open && verdict.bad[beat.epoch];
      channel_s1 <= beat.channel;
      replay_s1 <= beat.replay;
      stamp_s1 <= time_all_cycle - STAMP_W'(LAT_RX_MAC + LAT_LINE_ARB);
      evt_start_s1 <= (cur_short || !cur_ends) ? cur_start : cur_end;
      evt_len_s1 <= (cur_short || !cur_ends) ? (cur_len.known ? cur_len.value : 16'd0)
          : (next_len.known ? next_len.value : 16'd0);
      evt_end_s1 <= payload_end;
    end
  end

  // Field mux and decisions
  tbt_msg_token_t [1:0] token;
  tbt_size_token_t [1:0] size_token;
  logic [1:0] unknown_type;
  logic [1:0] bad_instrument;
  logic [1:0] bad_side;
  logic open_s2;
  logic squash_s2;

  // The beat's verdict state, with this cycle's verdict applied
  assign open_s2   = open_s1 && !verdict.good[epoch_s1] && !verdict.bad[epoch_s1];
  assign squash_s2 = squash_s1 || (open_s1 && verdict.bad[epoch_s1]);

  for (genvar c = 0; c < 2; c++) begin : g_decide
    tbt_msg_token_t  fields;
    tbt_size_token_t sizes;

    tbt_msg_extract_decide #(
        .NUM_TEMPLATES  (NUM_TEMPLATES),
        .NUM_INSTRUMENTS(NUM_INSTRUMENTS)
    ) u_decide (
        .window        (window_q[c]),
        .seg           (seg_s1[c]),
        .type_known    (type_known_q[c]),
        .matched       (matched_q[c]),
        .template_id   (template_id_q[c]),
        .two_sided     (templates[template_id_q[c]].two_sided),
        .bid_code      (templates[template_id_q[c]].bid_code),
        .ask_code      (templates[template_id_q[c]].ask_code),
        .side_offset   (templates[template_id_q[c]].side.offset[WINDOW_IDX_W-1:0]),
        .derived       (template_derived[template_id_q[c]]),
        .type_offset   (cfg.type_offset),
        .token         (fields),
        .size_token    (sizes),
        .unknown_type  (unknown_type[c]),
        .bad_instrument(bad_instrument[c]),
        .bad_side      (bad_side[c])
    );

    always_comb begin
      token[c] = fields;
      token[c].valid = fields.valid && !squash_s2;
      token[c].epoch = epoch_s1;
      token[c].open = open_s2;
      token[c].channel = channel_s1;
      token[c].ctx = CTX_W'(CTX);
      token[c].replay = replay_s1;
      token[c].stamp = stamp_s1;
      size_token[c] = sizes;
      size_token[c].valid = sizes.valid && !squash_s2;
      size_token[c].epoch = epoch_s1;
      size_token[c].open = open_s2;
      size_token[c].channel = channel_s1;
    end
  end

  // Decided tokens, older message first
  tbt_msg_token_t [1:0] price_d;
  logic [1:0] qualify_d;
  tbt_size_token_t [1:0] size_d;

  always_comb begin
    logic [1:0] qualify_now;
    for (int c = 0; c < 2; c++) begin
      qualify_now[c] = template_qualify[template_id_q[c]];
    end
    if (token[older_s1].valid) begin
      price_d   = {token[!older_s1], token[older_s1]};
      qualify_d = {qualify_now[!older_s1], qualify_now[older_s1]};
    end else begin
      price_d   = {tbt_msg_token_t'('0), token[!older_s1]};
      qualify_d = {1'b0, qualify_now[!older_s1]};
    end
    if (size_token[older_s1].valid) begin
      size_d = {size_token[!older_s1], size_token[older_s1]};
    end else begin
      size_d = {tbt_size_token_t'('0), size_token[!older_s1]};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      price_q   <= '0;
      qualify_q <= '0;
      size_q    <= '0;
    end else begin
      price_q   <= price_d;
      qualify_q <= qualify_d;
      size_q    <= size_d;
    end
  end

  assign live_next = price_d[0].valid && qualify_d[0];

  // Event of this context, shown beside the decisions of its beat
  always_comb begin
    evt_new = short_s1 || overrun_s1;
    evt_record = '0;
    evt_record.code = short_s1 ? EVT_MSG_SHORT : EVT_MSG_OVERRUN;
    evt_record.unit = UNIT_EXTRACT;
    evt_record.flags = {3'd0, replay_s1};
    evt_record.id = {6'd0, channel_s1, 6'd0, epoch_s1};
    evt_record.aux = {evt_len_s1, evt_start_s1};
    evt_record.data0 = overrun_s1 ? {48'd0, evt_end_s1} : 64'd0;
  end

  assign unknown_count = 3'(unknown_type[0]) + 3'(unknown_type[1]);
  assign instrument_count = 3'(bad_instrument[0]) + 3'(bad_instrument[1]);
  assign side_count = 3'(bad_side[0]) + 3'(bad_side[1]);
  assign short_pulse = short_s1;
  assign overrun_pulse = overrun_s1;

  // The sequence field is the receive MACs' business
  logic unused_ok;
  assign unused_ok = ^cfg.seq;

endmodule
