// Feed receive MAC and parser of one line. In the cycle a word is on the port we
// check its framing and fold it into the running CRC. The frame's end is predicted
// from the IPv4 total length, and the word holding the predicted last FCS byte is
// compared against per-tail CRC targets prepared in the previous cycle, so the
// verdict leaves one register later whatever lane the terminate lands in. The
// registered word is parsed in the next cycle (802.1Q, IPv4, UDP, channel match)
// and passed on as received, with its payload lanes, payload offset and the
// sequence field marked.
module tbt_rx_mac
  import tbt_pkg::*;
#(
    parameter int unsigned LINE = 0
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  tbt_host_req_t                      host_req,
    output tbt_host_rsp_t                      host_rsp,
    input  logic            [XGMII_DATA_W-1:0] feed_rxd,
    input  logic            [XGMII_CTRL_W-1:0] feed_rxc,
    input  tbt_seq_cfg_t                       ext_mac_seq_cfg,
    output tbt_rx_beat_t                       mac_arb_beat,
    output tbt_rx_seq_t                        mac_arb_seq,
    output tbt_rx_verdict_t                    mac_arb_verdict,
    output logic                               mac_arb_frame_start
);

  localparam int unsigned LANES = XGMII_CTRL_W;
  localparam logic [15:0] MIN_FRAME_LEN = 16'd64;
  localparam logic [15:0] ETHERTYPE_VLAN = 16'h8100;
  localparam logic [15:0] ETHERTYPE_IPV4 = 16'h0800;
  localparam logic [7:0] IP_PROTO_UDP = 8'd17;
  // The header sum is kept unfolded: 30 words at most fit in 21 bits, and a
  // good header folds to exactly 0xFFFF.
  localparam int unsigned IP_SUM_W = 21;

  // Line A is 0 and line B is 1; both run the same logic
  if (LINE > 1) begin : g_line_check
    $error("tbt_rx_mac: LINE must be 0 or 1");
  end

  // Host window
  logic [NUM_CHANNELS-1:0] chan_valid;
  logic [NUM_CHANNELS-1:0][31:0] chan_addr;
  logic [NUM_CHANNELS-1:0][15:0] chan_port;
  logic [15:0] max_frame_len;
  logic ignored_framing;
  logic ignored_channel;
  logic length_mismatch;
  logic late_error;

  tbt_rx_mac_regs u_regs (
      .clk            (clk),
      .rst_n          (rst_n),
      .host_req       (host_req),
      .host_rsp       (host_rsp),
      .chan_valid     (chan_valid),
      .chan_addr      (chan_addr),
      .chan_port      (chan_port),
      .max_frame_len  (max_frame_len),
      .verdict        (mac_arb_verdict),
      .ignored_framing(ignored_framing),
      .ignored_channel(ignored_channel),
      .length_mismatch(length_mismatch),
      .late_error     (late_error)
  );

  // ---------------------------------------------------------------------------
  // Port stage
  // ---------------------------------------------------------------------------

  logic pred_arm;
  logic [16:0] pred_len;
  logic matched_q;
  logic start_ok;
  logic verdict_word;
  logic crc_ok;
  logic port_xgmii_error;
  logic [16:0] frame_len;
  logic s1_valid;
  logic s1_end;
  logic [XGMII_DATA_W-1:0] s1_data;
  logic [LANES-1:0] s1_mask;
  logic signed [15:0] s1_index;

  tbt_rx_mac_port u_port (
      .clk            (clk),
      .rst_n          (rst_n),
      .feed_rxd       (feed_rxd),
      .feed_rxc       (feed_rxc),
      .pred_arm       (pred_arm),
      .pred_len       (pred_len),
      .matched        (matched_q),
      .start_ok       (start_ok),
      .verdict_word   (verdict_word),
      .crc_ok         (crc_ok),
      .xgmii_error    (port_xgmii_error),
      .frame_len      (frame_len),
      .ignored_framing(ignored_framing),
      .length_mismatch(length_mismatch),
      .late_error     (late_error),
      .s1_valid       (s1_valid),
      .s1_end         (s1_end),
      .s1_data        (s1_data),
      .s1_mask        (s1_mask),
      .s1_index       (s1_index)
  );

  // ---------------------------------------------------------------------------
  // Parse stage
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic       hit;
    logic [7:0] value;
  } pick_t;

  // Byte at frame index pos, if this word holds it in one of the lanes in mask
  function automatic pick_t pick(input logic [XGMII_DATA_W-1:0] data, input logic [LANES-1:0] mask,
                                 input logic signed [15:0] index, input logic [16:0] pos);
    logic [16:0] rel;
    rel = pos - 17'(index);
    pick.hit = (rel < 17'(LANES)) && mask[rel[2:0]];
    pick.value = data[8*rel[2:0]+:8];
  endfunction

  // Header fields, each with the bytes seen so far
  logic [15:0] eth_type_q;
  logic [15:0] inner_type_q;
  logic [7:0] ip_ver_ihl_q;
  logic [15:0] ip_total_q;
  logic [15:0] ip_frag_q;
  logic [7:0] ip_proto_q;
  logic [31:0] ip_dst_q;
  logic [15:0] udp_dst_q;
  logic [15:0] udp_len_q;
  logic [IP_SUM_W-1:0] ip_sum_q;
  logic [7:0][7:0] seq_byte_q;
  logic have_ip_q;
  logic have_udp_len_q;
  logic ip_done_q;
  logic [CHANNEL_W-1:0] channel_q;
  logic sof_sent_q;
  logic eof_sent_q;

  logic [15:0] eth_type;
  logic [15:0] inner_type;
  logic [7:0] ip_ver_ihl;
  logic [15:0] ip_total;
  logic [15:0] ip_frag;
  logic [7:0] ip_proto;
  logic [31:0] ip_dst;
  logic [15:0] udp_dst;
  logic [15:0] udp_len;
  logic [7:0][7:0] seq_byte;

  logic vlan;
  logic [16:0] ip_start;
  logic [3:0] ihl_q;
  logic [16:0] ip_hdr_end;
  logic [16:0] udp_start;
  logic [16:0] payload_start;
  logic have_ip;
  logic have_udp_dst;
  logic have_udp_len;
  logic ip_done;

  pick_t p_type0;
  pick_t p_type1;
  pick_t p_inner0;
  pick_t p_inner1;
  pick_t p_ver;
  pick_t p_total0;
  pick_t p_total1;
  pick_t p_frag0;
  pick_t p_frag1;
  pick_t p_proto;
  pick_t p_udp_dst0;
  pick_t p_udp_dst1;
  pick_t p_udp_len0;
  pick_t p_udp_len1;
  pick_t [3:0] p_dst;

  always_comb begin
    p_type0 = pick(s1_data, s1_mask, s1_index, 17'd12);
    p_type1 = pick(s1_data, s1_mask, s1_index, 17'd13);
    p_inner0 = pick(s1_data, s1_mask, s1_index, 17'd16);
    p_inner1 = pick(s1_data, s1_mask, s1_index, 17'd17);
    eth_type = {
      p_type0.hit ? p_type0.value : eth_type_q[15:8], p_type1.hit ? p_type1.value : eth_type_q[7:0]
    };
    inner_type = {
      p_inner0.hit ? p_inner0.value : inner_type_q[15:8],
      p_inner1.hit ? p_inner1.value : inner_type_q[7:0]
    };
    vlan = eth_type == ETHERTYPE_VLAN;
    ip_start = vlan ? 17'd18 : 17'd14;

    p_ver = pick(s1_data, s1_mask, s1_index, ip_start);
    p_total0 = pick(s1_data, s1_mask, s1_index, ip_start + 17'd2);
    p_total1 = pick(s1_data, s1_mask, s1_index, ip_start + 17'd3);
    p_frag0 = pick(s1_data, s1_mask, s1_index, ip_start + 17'd6);
    p_frag1 = pick(s1_data, s1_mask, s1_index, ip_start + 17'd7);
    p_proto = pick(s1_data, s1_mask, s1_index, ip_start + 17'd9);
    for (int b = 0; b < 4; b++) begin
      p_dst[b] = pick(s1_data, s1_mask, s1_index, ip_start + 17'd16 + 17'(b));
    end
    ip_ver_ihl = p_ver.hit ? p_ver.value : ip_ver_ihl_q;
    ip_total = {
      p_total0.hit ? p_total0.value : ip_total_q[15:8],
      p_total1.hit ? p_total1.value : ip_total_q[7:0]
    };
    ip_frag = {
      p_frag0.hit ? p_frag0.value : ip_frag_q[15:8], p_frag1.hit ? p_frag1.value : ip_frag_q[7:0]
    };
    ip_proto = p_proto.hit ? p_proto.value : ip_proto_q;
    for (int b = 0; b < 4; b++) begin
      ip_dst[31-8*b-:8] = p_dst[b].hit ? p_dst[b].value : ip_dst_q[31-8*b-:8];
    end
  end

  // Positions behind the IPv4 header never share a word with the bytes they depend on, so
  // they come from registered fields, one cycle late, to keep the parse path short. The
  // header end is at least 20 bytes after the version byte, so the registered IHL serves
  // the checksum too.
  logic [16:0] udp_start_q;
  logic [16:0] payload_start_q;
  logic [16:0] seq_start_q;
  logic [16:0] udp_start_next;

  assign ihl_q = (ip_ver_ihl_q[3:0] < 4'd5) ? 4'd5 : ip_ver_ihl_q[3:0];
  assign udp_start_next = ((eth_type_q == ETHERTYPE_VLAN) ? 17'd18 : 17'd14) + {11'd0, ihl_q, 2'd0};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      udp_start_q <= '0;
      payload_start_q <= '0;
      seq_start_q <= '0;
    end else begin
      udp_start_q <= udp_start_next;
      payload_start_q <= udp_start_next + 17'd8;
      seq_start_q <= udp_start_next + 17'd8 + {9'd0, ext_mac_seq_cfg.offset};
    end
  end

  assign udp_start = udp_start_q;
  assign payload_start = payload_start_q;

  // The EtherType word is at index 8 or 12, so the tag is seen straight from its lanes
  logic vlan_fast;
  logic [16:0] ip_start_fast;

  always_comb begin
    if (s1_index == 16'sd8) begin
      vlan_fast = {s1_data[39:32], s1_data[47:40]} == ETHERTYPE_VLAN;
    end else if (s1_index == 16'sd12) begin
      vlan_fast = {s1_data[7:0], s1_data[15:8]} == ETHERTYPE_VLAN;
    end else begin
      vlan_fast = eth_type_q == ETHERTYPE_VLAN;
    end
    ip_start_fast = vlan_fast ? 17'd18 : 17'd14;
    ip_hdr_end = ip_start_fast + {11'd0, ihl_q, 2'd0};
  end

  always_comb begin
    p_udp_dst0 = pick(s1_data, s1_mask, s1_index, udp_start + 17'd2);
    p_udp_dst1 = pick(s1_data, s1_mask, s1_index, udp_start + 17'd3);
    p_udp_len0 = pick(s1_data, s1_mask, s1_index, udp_start + 17'd4);
    p_udp_len1 = pick(s1_data, s1_mask, s1_index, udp_start + 17'd5);
    udp_dst = {
      p_udp_dst0.hit ? p_udp_dst0.value : udp_dst_q[15:8],
      p_udp_dst1.hit ? p_udp_dst1.value : udp_dst_q[7:0]
    };
    udp_len = {
      p_udp_len0.hit ? p_udp_len0.value : udp_len_q[15:8],
      p_udp_len1.hit ? p_udp_len1.value : udp_len_q[7:0]
    };
    have_ip = have_ip_q || p_proto.hit;
    have_udp_dst = p_udp_dst1.hit;
    have_udp_len = have_udp_len_q || p_udp_len1.hit;
  end

  function automatic logic lands(input logic [LANES-1:0] mask, input logic signed [15:0] index,
                                 input logic [16:0] pos);
    logic [16:0] rel;
    rel = pos - 17'(index);
    return (rel < 17'(LANES)) && mask[rel[2:0]];
  endfunction

  // IPv4 header checksum, one 16-bit word per lane pair
  logic [IP_SUM_W-1:0] ip_sum;

  always_comb begin
    logic [16:0] pos;
    ip_sum = ip_sum_q;
    for (int w = 0; w < LANES / 2; w++) begin
      pos = 17'(s1_index) + 17'(2 * w);
      if (s1_mask[2*w] && (pos >= ip_start_fast) && (pos < ip_hdr_end)) begin
        ip_sum = ip_sum + IP_SUM_W'({s1_data[16*w+:8], s1_data[16*w+8+:8]});
      end
    end
    ip_done = ip_done_q || lands(s1_mask, s1_index, ip_hdr_end - 17'd1);
  end

  // Channel match when the UDP destination port lands
  logic ip_udp;
  logic match_here;
  logic matched;
  logic [CHANNEL_W-1:0] match_channel;
  logic [CHANNEL_W-1:0] channel;

  always_comb begin
    ip_udp = ((vlan ? inner_type : eth_type) == ETHERTYPE_IPV4) && (ip_proto == IP_PROTO_UDP);
    match_here = 1'b0;
    match_channel = '0;
    for (int c = NUM_CHANNELS - 1; c >= 0; c--) begin
      if (chan_valid[c] && (chan_addr[c] == ip_dst) && (chan_port[c] == udp_dst)) begin
        match_here = s1_valid && !s1_end && have_udp_dst && ip_udp && !matched_q;
        match_channel = CHANNEL_W'(c);
      end
    end
    matched = matched_q || match_here;
    channel = matched_q ? channel_q : match_channel;
  end

  // Payload lanes, offset and frame end
  logic [15:0] payload_len;
  logic [15:0] offset;
  logic [LANES-1:0] keep;
  logic last_payload_here;
  logic emit;
  logic sof;
  logic eof;

  always_comb begin
    logic [15:0] rel;
    payload_len = (have_udp_len && (udp_len >= 16'd8)) ? udp_len - 16'd8 : 16'd0;
    offset = 16'(s1_index) - payload_start[15:0];
    last_payload_here = 1'b0;
    for (int l = 0; l < LANES; l++) begin
      rel = offset + 16'(l);
      keep[l] = s1_mask[l] && (17'(s1_index) + 17'(l) >= payload_start) && (rel < payload_len);
      if (keep[l] && (rel == payload_len - 16'd1)) begin
        last_payload_here = 1'b1;
      end
    end
    emit = s1_valid && matched && !eof_sent_q && (sof_sent_q || |keep || s1_end);
    sof  = emit && !sof_sent_q;
    eof  = emit && (last_payload_here || s1_end);
  end

  // Sequence field
  logic [3:0] seq_used_q;
  logic [3:0][2:0] seq_source_q;
  logic [3:0] seq_width;
  logic [16:0] seq_start;
  logic seq_here;
  logic [SEQ_W-1:0] seq_value;

  always_comb begin
    pick_t p_seq;
    seq_width = (ext_mac_seq_cfg.width == 4'd0) ? 4'd1
        : (ext_mac_seq_cfg.width > 4'd8) ? 4'd8 : ext_mac_seq_cfg.width;
    seq_start = seq_start_q;
    seq_here = 1'b0;
    for (int b = 0; b < 8; b++) begin
      p_seq = pick(s1_data, s1_mask, s1_index, seq_start + 17'(b));
      seq_byte[b] = p_seq.hit ? p_seq.value : seq_byte_q[b];
      if (p_seq.hit && (4'(b) == seq_width - 4'd1)) begin
        seq_here = 1'b1;
      end
    end

    // The last byte must also be a payload byte, which only the UDP length can deny
    seq_here  = seq_here && ({1'b0, payload_len} >= 17'(ext_mac_seq_cfg.offset) + 17'(seq_width));
    seq_value = '0;
    for (int b = 0; b < 4; b++) begin
      if (seq_used_q[b]) begin
        seq_value[8*b+:8] = seq_byte[seq_source_q[b]];
      end
    end
  end

  // Source byte of each kept sequence byte, from the configuration a cycle ahead
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_used_q   <= '0;
      seq_source_q <= '0;
    end else begin
      for (int b = 0; b < 4; b++) begin
        seq_used_q[b]   <= 4'(b) < seq_width;
        seq_source_q[b] <= ext_mac_seq_cfg.big_endian ? 3'(seq_width - 4'd1 - 4'(b)) : 3'(b);
      end
    end
  end

  // Parse state, cleared by the next start on the port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      have_ip_q <= 1'b0;
      have_udp_len_q <= 1'b0;
      ip_done_q <= 1'b0;
      matched_q <= 1'b0;
      channel_q <= '0;
      sof_sent_q <= 1'b0;
      eof_sent_q <= 1'b0;
      ip_sum_q <= '0;
      eth_type_q <= '0;
      inner_type_q <= '0;
      ip_ver_ihl_q <= '0;
      ip_total_q <= '0;
      ip_frag_q <= '0;
      ip_proto_q <= '0;
      ip_dst_q <= '0;
      udp_dst_q <= '0;
      udp_len_q <= '0;
      seq_byte_q <= '0;
    end else if (start_ok) begin
      have_ip_q <= 1'b0;
      have_udp_len_q <= 1'b0;
      ip_done_q <= 1'b0;
      matched_q <= 1'b0;
      channel_q <= '0;
      sof_sent_q <= 1'b0;
      eof_sent_q <= 1'b0;
      ip_sum_q <= '0;
      eth_type_q <= '0;
      inner_type_q <= '0;
      ip_ver_ihl_q <= '0;
      ip_total_q <= '0;
      ip_frag_q <= '0;
      ip_proto_q <= '0;
      ip_dst_q <= '0;
      udp_dst_q <= '0;
      udp_len_q <= '0;
      seq_byte_q <= '0;
    end else if (s1_valid) begin
      have_ip_q <= have_ip;
      have_udp_len_q <= have_udp_len;
      ip_done_q <= ip_done;
      matched_q <= matched;
      channel_q <= channel;
      sof_sent_q <= sof_sent_q || sof;
      eof_sent_q <= eof_sent_q || eof;
      ip_sum_q <= ip_sum;
      eth_type_q <= eth_type;
      inner_type_q <= inner_type;
      ip_ver_ihl_q <= ip_ver_ihl;
      ip_total_q <= ip_total;
      ip_frag_q <= ip_frag;
      ip_proto_q <= ip_proto;
      ip_dst_q <= ip_dst;
      udp_dst_q <= udp_dst;
      udp_len_q <= udp_len;
      seq_byte_q <= seq_byte;
    end
  end

  // Beat, sequence and frame start registers
  logic beat_valid_q;
  logic [LANES-1:0] beat_keep_q;
  logic beat_sof_q;
  logic beat_eof_q;
  logic [XGMII_DATA_W-1:0] beat_data_q;
  logic [OFFSET_W-1:0] beat_offset_q;
  logic [CHANNEL_W-1:0] beat_channel_q;
  logic seq_valid_q;
  logic [SEQ_W-1:0] seq_value_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
      beat_keep_q <= '0;
      beat_sof_q <= 1'b0;
      beat_eof_q <= 1'b0;
      seq_valid_q <= 1'b0;
      mac_arb_frame_start <= 1'b0;
    end else begin
      beat_valid_q <= emit;
      beat_keep_q <= emit ? keep : '0;
      beat_sof_q <= sof;
      beat_eof_q <= eof;
      seq_valid_q <= emit && seq_here;
      mac_arb_frame_start <= sof;
    end
  end

  // The payload fields load every cycle and count only with their valid bits, so the late
  // emit decision drives a handful of flops instead of a hundred.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_data_q <= '0;
      beat_offset_q <= '0;
      beat_channel_q <= '0;
      seq_value_q <= '0;
    end else begin
      beat_data_q <= s1_data;
      beat_offset_q <= offset;
      beat_channel_q <= channel;
      seq_value_q <= seq_value;
    end
  end

  always_comb begin
    mac_arb_beat.valid = beat_valid_q;
    mac_arb_beat.data = beat_data_q;
    mac_arb_beat.keep = beat_keep_q;
    mac_arb_beat.offset = beat_offset_q;
    mac_arb_beat.sof = beat_sof_q;
    mac_arb_beat.eof = beat_eof_q;
    mac_arb_beat.channel = beat_channel_q;
    mac_arb_seq.valid = seq_valid_q;
    mac_arb_seq.channel = beat_channel_q;
    mac_arb_seq.seq = seq_value_q;
  end

  assign ignored_channel = s1_end && !matched;

  // ---------------------------------------------------------------------------
  // Verdict, in the cycle of the last FCS byte
  // ---------------------------------------------------------------------------

  // The verdict takes the header fields of every word before the verdict word: the
  // registered parse state and the word in the parse stage now. The parse logic starts
  // from registers, so it meets the port's CRC path only at the verdict register.
  logic [3:0] ihl;
  logic seq_ok;
  logic ip_header_bad;
  logic udp_length_bad;
  logic checksum_bad;
  logic [16:0] ip_sum_folded;
  tbt_rx_reason_t reason;

  always_comb begin
    ihl = (ip_ver_ihl[3:0] < 4'd5) ? 4'd5 : ip_ver_ihl[3:0];
    seq_ok = have_udp_len && ({1'b0, payload_len} >= 17'(ext_mac_seq_cfg.offset) + 17'(seq_width))
        && (frame_len >= seq_start + 17'(seq_width) + 17'd4);
    ip_header_bad = (ip_ver_ihl[7:4] != 4'd4) || (ip_ver_ihl[3:0] < 4'd5) || ip_frag[13] ||
        (ip_frag[12:0] != 13'd0) || (ip_total < ({10'd0, ihl, 2'd0} + 16'd8));
    udp_length_bad = have_udp_len && (udp_len != (ip_total - {10'd0, ihl, 2'd0}));
    ip_sum_folded = 17'(ip_sum[15:0]) + 17'(ip_sum[IP_SUM_W-1:16]);
    checksum_bad = ip_done && (ip_sum_folded != 17'h0FFFF);

    reason.fcs = !crc_ok;
    reason.xgmii_error = port_xgmii_error;
    reason.ip_checksum = checksum_bad;
    reason.ip_header = have_ip && ip_header_bad;
    reason.udp_length = udp_length_bad;
    reason.runt = (frame_len < 17'(MIN_FRAME_LEN)) || !seq_ok;
    reason.oversize = frame_len > 17'(max_frame_len);
    reason.truncated = !have_ip || (frame_len < ip_start + 17'(ip_total) + 17'd4);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mac_arb_verdict <= '0;
    end else begin
      mac_arb_verdict.valid  <= verdict_word && matched;
      mac_arb_verdict.good   <= reason == '0;
      mac_arb_verdict.reason <= reason;
    end
  end

  // Prediction from the registered header. A frame shorter than the minimum is padded, so
  // its FCS ends at byte 63 whatever the IPv4 length says.
  always_comb begin
    pred_len = ((eth_type_q == ETHERTYPE_VLAN) ? 17'd18 : 17'd14) + 17'(ip_total_q) + 17'd4;
    if (pred_len < 17'(MIN_FRAME_LEN)) begin
      pred_len = 17'(MIN_FRAME_LEN);
    end
  end

  assign pred_arm = have_ip_q;

endmodule
