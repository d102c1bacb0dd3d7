// Message extractor. Beats of the merged stream are cut into messages as they
// arrive: each message's bytes are copied by message offset into one of two
// windows (the current message and the one starting behind it in the same beat),
// and the next cycle muxes the template's fields out of the window and decides
// the tokens. At most one token a cycle goes to the book; a second one from the
// same beat waits in a small queue, and the merged stream is held when the queue
// could overflow.
module tbt_msg_extract
  import tbt_pkg::*;
  import tbt_msg_extract_pkg::*;
#(
    parameter int unsigned NUM_TEMPLATES   = tbt_pkg::NUM_TEMPLATES,
    parameter int unsigned NUM_INSTRUMENTS = tbt_pkg::NUM_INSTRUMENTS
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  tbt_host_req_t                host_req,
    output tbt_host_rsp_t                host_rsp,
    output tbt_event_t                   evt,
    output logic                         evt_valid,
    input  logic                         evt_ready,
    output logic                         evt_drop,
    input  logic           [STAMP_W-1:0] time_all_cycle,
    input  tbt_mrg_beat_t                arb_ext_beat,
    output logic                         ext_arb_ready,
    output tbt_msg_token_t               ext_book_token,
    output tbt_seq_cfg_t                 ext_mac_seq_cfg
);

  localparam int unsigned NUM_COUNTERS = 7;
  localparam int unsigned CNT_TOKENS = 0;
  localparam int unsigned CNT_UNKNOWN_TYPE = 1;
  localparam int unsigned CNT_BAD_INSTRUMENT = 2;
  localparam int unsigned CNT_BAD_SIDE = 3;
  localparam int unsigned CNT_SHORT = 4;
  localparam int unsigned CNT_OVERRUN = 5;
  localparam int unsigned CNT_EVT_DROP = 6;
  localparam int unsigned QUEUE_PTR_W = $clog2(TOKEN_QUEUE_DEPTH);
  localparam int unsigned TEMPLATE_IDX_W = $clog2(NUM_TEMPLATES);
  localparam logic [15:0] NO_LIMIT = 16'h8000;

  // Host window
  tbt_extract_cfg_t cfg;
  tbt_template_t [NUM_TEMPLATES-1:0] templates;
  logic [NUM_TEMPLATES-1:0] template_ok;
  tbt_template_derived_t [NUM_TEMPLATES-1:0] template_derived;
  logic [NUM_COUNTERS-1:0][1:0] count_add;
  logic [NUM_COUNTERS-1:0][1:0] count_add_q;

  tbt_msg_extract_regs #(
      .NUM_TEMPLATES(NUM_TEMPLATES),
      .NUM_COUNTERS (NUM_COUNTERS)
  ) u_regs (
      .clk             (clk),
      .rst_n           (rst_n),
      .host_req        (host_req),
      .host_rsp        (host_rsp),
      .cfg             (cfg),
      .templates       (templates),
      .template_ok     (template_ok),
      .template_derived(template_derived),
      .count_add       (count_add_q)
  );

  assign ext_mac_seq_cfg = cfg.seq;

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

  // ---------------------------------------------------------------------------
  // Stage 1: cut the beat into messages
  // ---------------------------------------------------------------------------

  logic accept;
  logic any_keep;
  logic [15:0] payload_end;
  logic [MRG_LANE_W-1:0] last_lane;

  assign accept = arb_ext_beat.valid && ext_arb_ready;

  always_comb begin
    any_keep  = |arb_ext_beat.keep;
    last_lane = '0;
    for (int l = 0; l < MRG_BYTES; l++) begin
      if (arb_ext_beat.keep[l] && ((l == MRG_BYTES - 1) || !arb_ext_beat.keep[(l+1)%MRG_BYTES])) begin
        last_lane |= MRG_LANE_W'(l);
      end
    end
    payload_end = arb_ext_beat.offset + 16'(last_lane) + 16'd1;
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
    active = accept && (arb_ext_beat.sof || datagram_q);
    cur_start = arb_ext_beat.sof ? 16'(cfg.header_len) : cur_start_q;
    cur_filled = arb_ext_beat.sof ? 16'd0 : cur_filled_q;
    cur_seen_known = !arb_ext_beat.sof && cur_len_known_q;
    cur_base = cur_start - arb_ext_beat.offset;
    span = (17'(last_lane) + 17'd1) - {cur_base[15], cur_base};
    cur_len = length_field(
      arb_ext_beat.data,
      arb_ext_beat.keep,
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
      arb_ext_beat.data,
      cur_seen_known ? arb_ext_beat.keep : '0,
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
    overrun = active && arb_ext_beat.eof && !cur_short && !next_short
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
        lane = lane_byte(
          arb_ext_beat.data,
          arb_ext_beat.keep,
          is_current ? cur_base + 16'(j) : (cur_base + 16'(j)) + cur_len.value
        );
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
            && (templates[t].type_code == arb_ext_beat.data[8*l+:8]);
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
    cur_hit = (cur_rel < 16'(MRG_BYTES)) && arb_ext_beat.keep[cur_rel[MRG_LANE_W-1:0]]
        && (!cur_len.known || (16'(cfg.type_offset) < cur_len.value));
    next_hit = (next_rel < 16'(MRG_BYTES)) && arb_ext_beat.keep[next_rel[MRG_LANE_W-1:0]];
    for (int c = 0; c < 2; c++) begin
      if (current_q == 1'(c)) begin
        type_lands[c]  = active && cur_hit;
        context_new[c] = arb_ext_beat.sof;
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
      datagram_q <= !arb_ext_beat.eof && !cur_short && !next_short;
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
      channel_s1 <= '0;
      replay_s1 <= 1'b0;
      stamp_s1 <= '0;
      evt_start_s1 <= '0;
      evt_len_s1 <= '0;
      evt_end_s1 <= '0;
    end else if (active) begin
      epoch_s1 <= arb_ext_beat.epoch;
      channel_s1 <= arb_ext_beat.channel;
      replay_s1 <= arb_ext_beat.replay;
      stamp_s1 <= time_all_cycle - STAMP_W'(LAT_RX_MAC + LAT_LINE_ARB);
      evt_start_s1 <= (cur_short || !cur_ends) ? cur_start : cur_end;
      evt_len_s1 <= (cur_short || !cur_ends) ? (cur_len.known ? cur_len.value : 16'd0)
          : (next_len.known ? next_len.value : 16'd0);
      evt_end_s1 <= payload_end;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: fields and tokens
  // ---------------------------------------------------------------------------

  tbt_msg_token_t [1:0] token;
  logic [1:0] unknown_type;
  logic [1:0] bad_instrument;
  logic [1:0] bad_side;

  for (genvar c = 0; c < 2; c++) begin : g_decide
    tbt_msg_token_t fields;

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
        .unknown_type  (unknown_type[c]),
        .bad_instrument(bad_instrument[c]),
        .bad_side      (bad_side[c])
    );

    always_comb begin
      token[c] = fields;
      token[c].epoch = epoch_s1;
      token[c].channel = channel_s1;
      token[c].replay = replay_s1;
      token[c].stamp = stamp_s1;
    end
  end

  // Older message first
  tbt_msg_token_t first_token;
  tbt_msg_token_t second_token;

  always_comb begin
    if (token[older_s1].valid) begin
      first_token  = token[older_s1];
      second_token = token[!older_s1];
    end else begin
      first_token  = token[!older_s1];
      second_token = '0;
    end
  end

  // Token queue behind the output register
  tbt_msg_token_t [TOKEN_QUEUE_DEPTH-1:0] queue_q;
  logic [QUEUE_PTR_W-1:0] queue_read_q;
  logic [QUEUE_PTR_W-1:0] queue_write_q;
  logic [QUEUE_PTR_W:0] queue_count_q;
  tbt_msg_token_t token_q;
  logic queue_pop;
  logic [1:0] push_count;
  tbt_msg_token_t push0;
  tbt_msg_token_t push1;

  always_comb begin
    queue_pop = queue_count_q != '0;
    if (queue_pop) begin
      push0 = first_token;
      push1 = second_token;
    end else begin
      push0 = second_token;
      push1 = '0;
    end
    if (!push0.valid) begin
      push0 = push1;
      push1 = '0;
    end
    push_count = 2'(push0.valid) + 2'(push1.valid);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_q <= '0;
      queue_read_q <= '0;
      queue_write_q <= '0;
      queue_count_q <= '0;
    end else begin
      if (push0.valid) begin
        queue_q[queue_write_q] <= push0;
      end
      if (push1.valid) begin
        queue_q[queue_write_q+QUEUE_PTR_W'(1)] <= push1;
      end
      queue_write_q <= queue_write_q + QUEUE_PTR_W'(push_count);
      if (queue_pop) begin
        queue_read_q <= queue_read_q + QUEUE_PTR_W'(1);
      end
      queue_count_q <= queue_count_q + (QUEUE_PTR_W + 1)'(push_count) - (QUEUE_PTR_W + 1)'(queue_pop);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_q <= '0;
    end else begin
      token_q <= queue_pop ? queue_q[queue_read_q] : first_token;
    end
  end

  assign ext_book_token = token_q;

  // The beat taken now and the one in stage 2 can each add two tokens
  assign ext_arb_ready  = queue_count_q <= (QUEUE_PTR_W + 1)'(TOKEN_QUEUE_DEPTH - 4);

  // Event, one record held until taken
  tbt_event_t evt_q;
  logic evt_valid_q;
  logic evt_drop_q;
  logic evt_new;
  tbt_event_t evt_record;

  always_comb begin
    evt_new = short_s1 || overrun_s1;
    evt_record = '0;
    evt_record.code = short_s1 ? EVT_MSG_SHORT : EVT_MSG_OVERRUN;
    evt_record.unit = UNIT_EXTRACT;
    evt_record.flags = {3'd0, replay_s1};
    evt_record.id = {6'd0, channel_s1, epoch_s1};
    evt_record.aux = {evt_len_s1, evt_start_s1};
    evt_record.data0 = overrun_s1 ? {48'd0, evt_end_s1} : 64'd0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_q <= '0;
      evt_valid_q <= 1'b0;
      evt_drop_q <= 1'b0;
    end else begin
      evt_drop_q <= evt_new && evt_valid_q && !evt_ready;
      if (evt_new && (!evt_valid_q || evt_ready)) begin
        evt_q <= evt_record;
        evt_valid_q <= 1'b1;
      end else if (evt_ready) begin
        evt_valid_q <= 1'b0;
      end
    end
  end

  assign evt = evt_q;
  assign evt_valid = evt_valid_q;
  assign evt_drop = evt_drop_q;

  // Counter increments
  always_comb begin
    count_add = '0;
    count_add[CNT_TOKENS] = {1'b0, token_q.valid};
    count_add[CNT_UNKNOWN_TYPE] = 2'(unknown_type[0]) + 2'(unknown_type[1]);
    count_add[CNT_BAD_INSTRUMENT] = 2'(bad_instrument[0]) + 2'(bad_instrument[1]);
    count_add[CNT_BAD_SIDE] = 2'(bad_side[0]) + 2'(bad_side[1]);
    count_add[CNT_SHORT] = {1'b0, short_s1};
    count_add[CNT_OVERRUN] = {1'b0, overrun_s1};
    count_add[CNT_EVT_DROP] = {1'b0, evt_drop_q};
  end

  // Counters take their increments one cycle late, off the token path
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_add_q <= '0;
    end else begin
      count_add_q <= count_add;
    end
  end

endmodule
