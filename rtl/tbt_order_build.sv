// Frame builder. In a cycle in which the port is free we start the queue's chosen order, or
// else the next stored host frame, and load the start word straight into the transmit MAC's
// input register. The start word is constant, so the body read and the header fields have until
// the next word, and the checksums finish in a short pipeline beside the word counter. The frame
// in flight ends when its last FCS byte is loaded, or when a bad verdict on its dep or a parity
// error aborts it.
module tbt_order_build
  import tbt_pkg::*;
  import tbt_order_pkg::*;
#(
    parameter int unsigned NUM_SESSIONS_P = tbt_pkg::NUM_SESSIONS
) (
    input logic                       clk,
    input logic                       rst_n,
    input tbt_verdict_t               arb_all_verdict,
    input logic         [ TIME_W-1:0] time_all_tod,
    input logic         [STAMP_W-1:0] time_all_cycle,

    // Order queue
    input  tbt_order_next_t queue_build_next,
    input  logic            queue_build_next_ready,
    input  logic            queue_build_partner_wait,
    output logic            build_queue_start,
    output logic            build_queue_remove,

    // Host frame store
    input  logic                              store_build_desc_valid,
    input  tbt_host_desc_t                    store_build_desc,
    input  logic           [            64:0] store_build_word,
    output logic                              build_store_re,
    output logic           [STORE_ADDR_W-1:0] build_store_addr,
    output logic                              build_store_pop,
    output logic                              build_store_free,
    output logic           [  STORE_ADDR_W:0] build_store_free_words,

    // Tables
    output logic                                         build_host_body_re,
    output logic              [        INST_W-1:0]       build_host_body_addr,
    input  logic              [       BODY_W+16:0]       host_build_body,
    input  tbt_session_bank_t [NUM_SESSIONS_P-1:0]       host_build_bank,
    input  logic              [NUM_SESSIONS_P-1:0][31:0] host_build_snd_nxt,
    input  logic              [NUM_SESSIONS_P-1:0][15:0] host_build_ip_id,
    input  logic              [              31:0]       host_build_order_id,
    output logic              [NUM_SESSIONS_P-1:0]       build_host_session_busy,
    output logic                                         build_host_order_start,
    output logic              [     SESSION_W-1:0]       build_host_start_session,
    output logic                                         build_host_snd_commit,
    output logic              [     SESSION_W-1:0]       build_host_snd_session,
    output logic              [              31:0]       build_host_snd_value,

    // Transmit MAC
    output tbt_tx_word_t build_mac_word,
    output logic         build_mac_abort,
    input  logic         mac_build_fcs_done,
    input  logic         mac_build_start_loaded,

    // Results
    output tbt_order_done_t                 ord_risk_done,
    output logic                            build_events_end,
    output logic                            build_events_order,
    output logic                            build_events_aborted,
    output tbt_abort_e                      build_events_reason,
    output logic            [   PAIR_W-1:0] build_events_pair,
    output logic            [   INST_W-1:0] build_events_instrument,
    output logic            [  EPOCH_W-1:0] build_events_epoch,
    output tbt_emask_t                      build_events_dep,
    output logic            [  STAMP_W-1:0] build_events_stamp,
    output logic            [SESSION_W-1:0] build_events_session,
    output logic            [         31:0] build_events_order_id,
    output logic            [   TIME_W-1:0] build_events_tod,
    output logic            [  STAMP_W-1:0] build_events_latency,
    output logic                            ord_time_sample_valid,
    output logic            [  STAMP_W-1:0] ord_time_sample_cycles
);

  localparam int unsigned FRAME_WORDS = ORDER_LAST_WORD;
  localparam int unsigned FRAME_W = 64 * FRAME_WORDS;

  // Sequencer
  logic                                 busy_q;
  logic              [WORD_INDEX_W-1:0] word_q;
  logic              [WORD_INDEX_W-1:0] last_q;
  logic              [             3:0] last_bytes_q;
  logic                                 live_q;

  // Frame context
  logic                                 ctx_order_q;
  logic              [      INST_W-1:0] ctx_instrument_q;
  logic signed       [       QTY_W-1:0] ctx_qty_q;
  logic              [     PRICE_W-1:0] ctx_price_q;
  logic              [      PAIR_W-1:0] ctx_pair_q;
  logic              [     EPOCH_W-1:0] ctx_epoch_q;
  tbt_emask_t                           ctx_dep_q;
  logic              [     STAMP_W-1:0] ctx_stamp_q;
  logic              [   SESSION_W-1:0] ctx_session_q;
  logic              [            31:0] ctx_seq_q;
  logic              [            31:0] ctx_next_seq_q;
  logic              [            15:0] ctx_ip_id_q;
  logic              [            31:0] ctx_order_id_q;
  logic              [STORE_ADDR_W-1:0] ctx_first_q;
  logic                                 ctx_patch_q;
  logic                                 ctx_replay_q;
  logic              [            31:0] ctx_old_seq_q;
  logic              [            15:0] ctx_old_csum_q;
  logic              [            15:0] ctx_payload_q;
  logic                                 start_on_port_q;
  logic              [      TIME_W-1:0] tod_start_q;
  logic              [     STAMP_W-1:0] latency_q;

  // Checksum pipeline
  logic              [      BODY_W-1:0] body_q;
  logic              [            15:0] body_sum_q;
  logic              [            15:0] part_price_q;
  logic              [            15:0] part_size_q;
  logic              [            15:0] part_id_q;
  logic              [            15:0] part_side_q;
  logic              [            17:0] tcp_a_q;
  logic              [            17:0] tcp_b_q;
  logic              [            17:0] tcp_c_q;
  logic              [            19:0] tcp_d_q;
  logic              [            16:0] tcp_e_q;
  logic              [            15:0] tcp_csum_q;
  logic              [            17:0] ip_a_q;
  logic              [            16:0] ip_b_q;
  logic              [            15:0] ip_csum_q;
  logic              [            15:0] old_csum_inverse;
  logic              [            31:0] old_seq_inverse;

  logic                                 start_order;
  logic                                 start_host;
  logic                                 start_any;
  logic              [   SESSION_W-1:0] start_session;
  logic              [            31:0] start_seq;
  logic                                 commits;
  logic                                 verdict_bad_hit;
  tbt_emask_t                           dep_now;
  tbt_abort_e                           start_reason;
  logic                                 start_check;
  logic                                 on_port;
  logic                                 abort_now;
  logic                                 done_now;
  logic                                 first_word;
  tbt_session_bank_t                    bank;
  tbt_patch_desc_t                      patch;
  tbt_tx_word_t                         word;
  tbt_tx_word_t                         start_word;
  logic              [            31:0] word_crc;
  logic              [     FRAME_W-1:0] frame;
  logic              [            63:0] frame_words      [16];
  logic              [    HEADER_W-1:0] header;
  logic              [      BODY_W-1:0] overlay;
  logic              [            31:0] size;
  logic              [             7:0] side_code;
  logic              [            31:0] price_lanes;
  logic              [            31:0] size_lanes;
  logic              [            31:0] id_lanes;
  logic              [            63:0] store_data;
  logic              [WORD_INDEX_W-1:0] store_index;
  logic              [WORD_INDEX_W-1:0] host_words;
  logic              [             3:0] host_last_bytes;

  // Start of a frame. A frame's snd_nxt commit is in before the idle word after it, so the
  // next start reads the committed value.
  assign start_order = !busy_q && queue_build_next_ready;
  assign start_host = !busy_q && !queue_build_next_ready && !queue_build_partner_wait
      && store_build_desc_valid;
  assign start_any = start_order || start_host;
  assign start_session = start_order ? queue_build_next.session : store_build_desc.session;
  assign start_seq = host_build_snd_nxt[start_session];
  assign commits = ctx_order_q || ctx_patch_q;

  assign host_words = WORD_INDEX_W'(store_build_desc.bytes[FRAME_LEN_W-1:3])
      + WORD_INDEX_W'(store_build_desc.bytes[2:0] != '0);
  assign host_last_bytes = (store_build_desc.bytes[2:0] == '0) ? 4'd8
      : {1'b0, store_build_desc.bytes[2:0]};

  assign build_queue_start = start_order;
  assign build_store_pop = start_host;
  assign build_host_body_re = start_order;
  assign build_host_body_addr = queue_build_next.instrument;
  assign build_host_order_start = start_order;
  assign build_host_start_session = queue_build_next.session;

  always_comb begin
    for (int s = 0; s < NUM_SESSIONS_P; s++) begin
      build_host_session_busy[s] = busy_q && ctx_order_q && (ctx_session_q == SESSION_W'(s));
    end
  end

  // End of a frame. The start checks read the body RAM in the cycle the start word waits in the
  // MAC's input register, so a failed check keeps the start word off the port.
  assign dep_now = ctx_dep_q & ~arb_all_verdict.good;
  assign verdict_bad_hit = ctx_order_q && ((ctx_dep_q & arb_all_verdict.bad) != '0);
  assign on_port = build_mac_word.kind != WORD_START;
  assign start_check = live_q && ctx_order_q && !on_port;
  assign abort_now = live_q && (build_mac_word.error || verdict_bad_hit
      || (start_check && (start_reason != ABORT_NONE)));
  assign done_now = live_q && mac_build_fcs_done && !abort_now;
  assign build_mac_abort = abort_now;
  assign build_queue_remove = (done_now || abort_now) && ctx_order_q;
  assign build_host_snd_commit = done_now && commits;
  assign build_host_snd_session = ctx_session_q;
  assign build_host_snd_value = ctx_next_seq_q;
  assign build_store_free = (done_now || abort_now) && !ctx_order_q;
  assign build_store_free_words = (STORE_ADDR_W + 1)'(last_q);

  // Word counter: the start word leaves with the start, data words 1 to last, then the tail word
  // and one idle word. An abort after the start word has left adds one idle word behind the abort
  // word, so two idle words follow it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      word_q <= '0;
      last_q <= '0;
      last_bytes_q <= '0;
      live_q <= 1'b0;
    end else begin
      if (start_any) begin
        busy_q <= 1'b1;
        word_q <= WORD_INDEX_W'(1);
        last_q <= start_order ? WORD_INDEX_W'(ORDER_LAST_WORD) : host_words;
        last_bytes_q <= start_order ? 4'(ORDER_LAST_BYTES) : host_last_bytes;
        live_q <= 1'b1;
      end else if (abort_now) begin
        live_q <= 1'b0;
        if (on_port) begin
          word_q <= last_q + WORD_INDEX_W'(2);
        end else begin
          busy_q <= 1'b0;
        end
      end else if (busy_q) begin
        if (word_q == last_q + WORD_INDEX_W'(2)) begin
          busy_q <= 1'b0;
        end else begin
          word_q <= word_q + 1'b1;
        end
        if (done_now) begin
          live_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_order_q <= 1'b0;
      ctx_instrument_q <= '0;
      ctx_qty_q <= '0;
      ctx_price_q <= '0;
      ctx_pair_q <= '0;
      ctx_epoch_q <= '0;
      ctx_dep_q <= '0;
      ctx_stamp_q <= '0;
      ctx_session_q <= '0;
      ctx_seq_q <= '0;
      ctx_ip_id_q <= '0;
      ctx_order_id_q <= '0;
      ctx_first_q <= '0;
      ctx_patch_q <= 1'b0;
      ctx_replay_q <= 1'b0;
      ctx_old_seq_q <= '0;
      ctx_old_csum_q <= '0;
      ctx_payload_q <= '0;
    end else begin
      if (start_any) begin
        ctx_order_q <= start_order;
        ctx_instrument_q <= queue_build_next.instrument;
        ctx_qty_q <= queue_build_next.qty;
        ctx_price_q <= queue_build_next.price;
        ctx_pair_q <= queue_build_next.pair;
        ctx_epoch_q <= queue_build_next.epoch;
        ctx_dep_q <= start_order ? queue_build_next.dep : '0;
        ctx_stamp_q <= queue_build_next.stamp;
        ctx_session_q <= start_session;
        ctx_seq_q <= start_seq;
        ctx_ip_id_q <= host_build_ip_id[start_session];
        ctx_order_id_q <= host_build_order_id;
        ctx_first_q <= store_build_desc.first;
        ctx_patch_q <= start_host && store_build_desc.patch;
        ctx_replay_q <= queue_build_next.replay;
        ctx_old_seq_q <= store_build_desc.old_seq;
        ctx_old_csum_q <= store_build_desc.old_csum;
        ctx_payload_q <= store_build_desc.payload;
      end else begin
        ctx_dep_q <= dep_now;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_next_seq_q <= '0;
    end else begin
      ctx_next_seq_q <= ctx_seq_q + (ctx_order_q ? 32'(BODY_BYTES) : 32'(ctx_payload_q));
    end
  end

  // Order fields in the byte order of the session
  assign bank = host_build_bank[ctx_session_q];
  assign patch = bank.patch;
  assign size = ctx_qty_q[QTY_W-1] ? 32'(-ctx_qty_q) : 32'(ctx_qty_q);
  assign side_code = ctx_qty_q[QTY_W-1] ? patch.sell_code : patch.buy_code;

  function automatic logic [31:0] lanes_of(input logic [31:0] value, input logic little_endian);
    return little_endian ? value : {value[7:0], value[15:8], value[23:16], value[31:24]};
  endfunction

  // Ones'-complement sum of a 4-byte field, rotated when it starts on an odd byte
  function automatic logic [15:0] field_part(input logic [31:0] lanes, input logic odd);
    logic [15:0] sum;
    sum = ones_add16({lanes[7:0], lanes[15:8]}, {lanes[23:16], lanes[31:24]});
    return odd ? {sum[7:0], sum[15:8]} : sum;
  endfunction

  function automatic logic [15:0] fold(input logic [19:0] value);
    logic [16:0] once;
    once = {1'b0, value[15:0]} + {13'd0, value[19:16]};
    return once[15:0] + {15'd0, once[16]};
  endfunction

  assign price_lanes = lanes_of(ctx_price_q, patch.little_endian);
  assign size_lanes = lanes_of(size, patch.little_endian);
  assign id_lanes = lanes_of(ctx_order_id_q, patch.little_endian);

  assign overlay = (BODY_W'(price_lanes) << {patch.price_offset, 3'b000})
      | (BODY_W'(size_lanes) << {patch.size_offset, 3'b000})
      | (BODY_W'(id_lanes) << {patch.id_offset, 3'b000})
      | (BODY_W'(side_code) << {patch.side_offset, 3'b000});

  assign first_word = busy_q && ctx_order_q && (word_q == WORD_INDEX_W'(1));

  // Start checks, in the cycle the body word arrives
  always_comb begin
    if (!bank.valid) begin
      start_reason = ABORT_NO_HEADER;
    end else if (^bank != 1'b0) begin
      start_reason = ABORT_HEADER_PARITY;
    end else if (^host_build_body != 1'b0) begin
      start_reason = ABORT_BODY_PARITY;
    end else begin
      start_reason = ABORT_NONE;
    end
  end

  // Body read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      body_q <= '0;
      body_sum_q <= '0;
    end else if (first_word) begin
      body_q <= host_build_body[BODY_W-1:0] | overlay;
      body_sum_q <= host_build_body[BODY_W+:16];
    end
  end

  assign old_csum_inverse = ~ctx_old_csum_q;
  assign old_seq_inverse  = ~ctx_old_seq_q;

  // Checksums; the context is stable from the first word on, so these settle by word 4
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_price_q <= '0;
      part_size_q <= '0;
      part_id_q <= '0;
      part_side_q <= '0;
      tcp_a_q <= '0;
      tcp_b_q <= '0;
      tcp_c_q <= '0;
      tcp_d_q <= '0;
      tcp_e_q <= '0;
      tcp_csum_q <= '0;
      ip_a_q <= '0;
      ip_b_q <= '0;
      ip_csum_q <= '0;
    end else begin
      part_price_q <= field_part(price_lanes, patch.price_offset[0]);
      part_size_q <= field_part(size_lanes, patch.size_offset[0]);
      part_id_q <= field_part(id_lanes, patch.id_offset[0]);
      part_side_q <= patch.side_offset[0] ? {8'd0, side_code} : {side_code, 8'd0};

      if (ctx_order_q) begin
        tcp_a_q <= 18'(bank.tcp_sum) + 18'(ctx_seq_q[31:16]) + 18'(ctx_seq_q[15:0]);
        tcp_b_q <= 18'(body_sum_q) + 18'(part_price_q) + 18'(part_size_q);
        tcp_c_q <= 18'(part_id_q) + 18'(part_side_q);
      end else begin
        // Incremental update of the host's checksum for the new sequence number
        tcp_a_q <= 18'(old_csum_inverse) + 18'(old_seq_inverse[31:16]) + 18'(old_seq_inverse[15:0]);
        tcp_b_q <= 18'(ctx_seq_q[31:16]) + 18'(ctx_seq_q[15:0]);
        tcp_c_q <= '0;
      end
      tcp_d_q <= 20'(tcp_a_q) + 20'(tcp_b_q) + 20'(tcp_c_q);
      tcp_e_q <= {1'b0, tcp_d_q[15:0]} + {13'd0, tcp_d_q[19:16]};
      tcp_csum_q <= ~(tcp_e_q[15:0] +{15'd0, tcp_e_q[16]});

      ip_a_q <= 18'(bank.ip_sum) + 18'(ORDER_IP_TOTAL_LEN) + 18'(ctx_ip_id_q);
      ip_b_q <= {1'b0, ip_a_q[15:0]} + {15'd0, ip_a_q[17:16]};
      ip_csum_q <= ~fold({3'd0, ip_b_q});
    end
  end

  // Order frame bytes after the preamble
  function automatic logic [HEADER_W-1:0] put16(
      input logic [HEADER_W-1:0] bytes, input int unsigned offset, input logic [15:0] value);
    logic [HEADER_W-1:0] result;
    result = bytes;
    result[8*offset+:8] = value[15:8];
    result[8*(offset+1)+:8] = value[7:0];
    return result;
  endfunction

  always_comb begin
    header = bank.header;
    header = put16(header, OFS_IP_TOTAL_LEN, ORDER_IP_TOTAL_LEN);
    header = put16(header, OFS_IP_ID, ctx_ip_id_q);
    header = put16(header, OFS_IP_CSUM, ip_csum_q);
    header = put16(header, OFS_TCP_SEQ, ctx_seq_q[31:16]);
    header = put16(header, OFS_TCP_SEQ + 2, ctx_seq_q[15:0]);
    header = put16(header, OFS_TCP_CSUM, tcp_csum_q);
    frame  = {16'd0, body_q, header};
  end

  always_comb begin
    frame_words[0] = '0;
    for (int w = 1; w <= FRAME_WORDS; w++) begin
      frame_words[w] = frame[64*(w-1)+:64];
    end
  end

  // Host frame word with the sequence patch
  assign store_index = word_q - 1'b1;
  always_comb begin
    store_data = store_build_word[63:0];
    if (ctx_patch_q) begin
      case (store_index)
        WORD_INDEX_W'(4): store_data[63:48] = {ctx_seq_q[23:16], ctx_seq_q[31:24]};
        WORD_INDEX_W'(5): store_data[15:0] = {ctx_seq_q[7:0], ctx_seq_q[15:8]};
        WORD_INDEX_W'(6): store_data[31:16] = {tcp_csum_q[7:0], tcp_csum_q[15:8]};
        default: ;
      endcase
    end
  end

  // The first store word is read in every free cycle in which a host frame waits, whether or not
  // it starts, so the store's ready never waits on the order queue's choice
  assign build_store_re = (!busy_q && store_build_desc_valid && !queue_build_partner_wait)
      || (busy_q && !ctx_order_q && (word_q < last_q));
  assign build_store_addr = busy_q ? ctx_first_q + STORE_ADDR_W'(word_q) : store_build_desc.first;

  // Frame word mux
  always_comb begin
    word = '0;
    word.kind = WORD_IDLE;
    if (busy_q) begin
      if (word_q <= last_q) begin
        word.kind  = WORD_DATA;
        word.bytes = (word_q == last_q) ? last_bytes_q : 4'd8;
        word.last  = word_q == last_q;
        if (ctx_order_q) begin
          word.data = frame_words[word_q[3:0]];
        end else begin
          word.data  = store_data;
          word.error = ^store_build_word != 1'b0;
        end
      end else if (word_q == last_q + 1'b1) begin
        word.kind = WORD_TAIL;
      end
    end
  end

  // The data's share of the CRC, with a zero start, for the transmit MAC
  always_comb begin
    word_crc = '0;
    for (int length = 1; length <= 8; length++) begin
      if (32'(word.bytes) == length) begin
        word_crc = crc32_bytes(32'd0, word.data, 8'((1 << length) - 1));
      end
    end
  end

  always_comb begin
    start_word = '0;
    start_word.kind = WORD_START;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      build_mac_word <= '0;
    end else if (start_any) begin
      build_mac_word <= start_word;
    end else if (abort_now) begin
      build_mac_word <= '0;
    end else begin
      build_mac_word <= word;
      build_mac_word.data_crc <= word_crc;
    end
  end

  // Results of a finished or aborted frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ord_risk_done <= '0;
      build_events_end <= 1'b0;
      build_events_order <= 1'b0;
      build_events_aborted <= 1'b0;
      build_events_reason <= ABORT_NONE;
      build_events_pair <= '0;
      build_events_instrument <= '0;
      build_events_epoch <= '0;
      build_events_dep <= '0;
      build_events_stamp <= '0;
      build_events_session <= '0;
      build_events_order_id <= '0;
      build_events_tod <= '0;
      build_events_latency <= '0;
    end else begin
      ord_risk_done <= '0;
      build_events_end <= done_now || abort_now;
      if (done_now || abort_now) begin
        ord_risk_done.valid <= ctx_order_q;
        ord_risk_done.aborted <= abort_now;
        ord_risk_done.instrument <= ctx_instrument_q;
        ord_risk_done.qty <= ctx_qty_q;
        ord_risk_done.pair <= ctx_pair_q;
        ord_risk_done.session <= ctx_session_q;
        ord_risk_done.dep <= dep_now;
        build_events_order <= ctx_order_q;
        build_events_aborted <= abort_now;
        if (!abort_now) begin
          build_events_reason <= ABORT_NONE;
        end else if (verdict_bad_hit) begin
          build_events_reason <= ABORT_VERDICT;
        end else if (ctx_order_q) begin
          build_events_reason <= start_reason;
        end else begin
          build_events_reason <= ABORT_STORE_PARITY;
        end
        build_events_pair <= ctx_pair_q;
        build_events_instrument <= ctx_instrument_q;
        build_events_epoch <= ctx_epoch_q;
        build_events_dep <= dep_now;
        build_events_stamp <= ctx_stamp_q;
        build_events_session <= ctx_session_q;
        build_events_order_id <= ctx_order_id_q;
        // In the start word's own cycle tod_start_q is not loaded yet, so an abort there takes the input
        build_events_tod <= start_on_port_q ? time_all_tod : tod_start_q;
        build_events_latency <= latency_q;
      end
    end
  end

  // Tick-to-trade sample in the cycle after the start word is on the port. Orders of a replayed
  // frame are not live, so they give no sample.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_on_port_q <= 1'b0;
      tod_start_q <= '0;
      latency_q <= '0;
      ord_time_sample_valid <= 1'b0;
      ord_time_sample_cycles <= '0;
    end else begin
      start_on_port_q <= mac_build_start_loaded && ctx_order_q;
      ord_time_sample_valid <= start_on_port_q && !ctx_replay_q;
      if (start_any) begin
        tod_start_q <= '0;
        latency_q   <= '0;
      end else if (start_on_port_q) begin
        tod_start_q <= time_all_tod;
        latency_q <= time_all_cycle - ctx_stamp_q;
        ord_time_sample_cycles <= time_all_cycle - ctx_stamp_q;
      end
    end
  end

endmodule
