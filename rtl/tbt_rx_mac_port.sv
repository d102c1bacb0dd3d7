// Port stage of the receive MAC: framing, running CRC and the predicted frame end.
module tbt_rx_mac_port
  import tbt_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic        [XGMII_DATA_W-1:0] feed_rxd,
    input  logic        [XGMII_CTRL_W-1:0] feed_rxc,
    input  logic                           pred_arm,
    input  logic        [            16:0] pred_len,
    input  logic                           matched,
    output logic                           start_ok,
    output logic                           verdict_word,
    output logic                           crc_ok,
    output logic                           xgmii_error,
    output logic        [            16:0] frame_len,
    output logic                           ignored_framing,
    output logic                           length_mismatch,
    output logic                           late_error,
    output logic                           s1_valid,
    output logic                           s1_end,
    output logic        [XGMII_DATA_W-1:0] s1_data,
    output logic        [XGMII_CTRL_W-1:0] s1_mask,
    output logic signed [            15:0] s1_index
);

  localparam int unsigned LANES = XGMII_CTRL_W;
  localparam int unsigned CRC_IN_W = XGMII_DATA_W + 32;

  logic frame_word;
  logic frame_end;
  logic pred_fire;

  // CRC maps as constant bit masks, so each state bit is one balanced XOR tree.
  // Row o of a map holds the inputs ({data, state}) that fold into state bit o.
  function automatic logic [31:0][CRC_IN_W-1:0] crc_map(input logic [7:0] keep,
                                                        input int zero_bytes);
    logic [31:0][CRC_IN_W-1:0] rows;
    logic [31:0] column;
    rows = '0;
    for (int i = 0; i < CRC_IN_W; i++) begin
      if (i < 32) begin
        column = crc32_bytes(32'(1) << i, 64'd0, keep);
      end else begin
        column = crc32_bytes(32'd0, 64'(1) << (i - 32), keep);
      end
      for (int z = 0; z < zero_bytes; z++) begin
        column = crc32_bytes(column, 64'd0, 8'h01);
      end
      for (int o = 0; o < 32; o++) begin
        rows[o][i] = column[o];
      end
    end
    return rows;
  endfunction

  function automatic logic [LANES-1:0][31:0][CRC_IN_W-1:0] crc_target_maps();
    for (int t = 0; t < LANES; t++) begin
      crc_target_maps[t] = crc_map(8'hFF, t + 1);
    end
  endfunction

  function automatic logic [LANES-1:0][31:0][CRC_IN_W-1:0] crc_tail_maps();
    for (int t = 0; t < LANES; t++) begin
      crc_tail_maps[t] = crc_map(8'((1 << (t + 1)) - 1), 0);
    end
  endfunction

  // State that turns into the initial value after four zero bytes
  function automatic logic [31:0] crc_before_four_zeros();
    logic [31:0] state;
    state = 32'hFFFF_FFFF;
    for (int k = 0; k < 32; k++) begin
      state = state[31] ? {state[30:0] ^ CRC32_POLY_REFLECTED[30:0], 1'b1} : {state[30:0], 1'b0};
    end
    return state;
  endfunction

  localparam logic [31:0][CRC_IN_W-1:0] CRC_WORD = crc_map(8'hFF, 0);
  localparam logic [LANES-1:0][31:0][CRC_IN_W-1:0] CRC_TARGET = crc_target_maps();
  localparam logic [LANES-1:0][31:0][CRC_IN_W-1:0] CRC_TAIL = crc_tail_maps();
  localparam logic [31:0] CRC_LANE4_BASE = crc_before_four_zeros();


  logic [LANES-1:0][7:0] port_byte;
  logic [LANES-1:0] lane_start;
  logic [LANES-1:0] lane_error;
  logic [LANES-1:0] lane_end;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      port_byte[l]  = feed_rxd[8*l+:8];
      lane_start[l] = feed_rxc[l] && (port_byte[l] == XGMII_START);
      lane_error[l] = feed_rxc[l] && (port_byte[l] == XGMII_ERROR);
      lane_end[l]   = feed_rxc[l] && (port_byte[l] != XGMII_ERROR);
    end
  end

  logic in_frame_q;
  logic first_word_q;
  logic lane4_q;
  logic preamble_bad_q;
  logic xgmii_bad_q;
  logic signed [15:0] frame_index_q;
  logic [31:0] crc_q;
  logic [LANES-1:0][31:0] crc_target_q;

  // Predicted end, armed from the parse state once the IPv4 total length is in
  logic pred_valid_q;
  logic [16:0] pred_len_q;
  logic pred_here_q;
  logic [LANES-1:0] pred_tail_q;
  logic [LANES-1:0] pred_mask_q;
  logic past_pred_q;
  logic late_bad_q;

  // Frame end in this word
  logic ends_here;
  logic [2:0] end_lane;
  logic [LANES-1:0] before_end;
  logic end_is_term;

  always_comb begin
    ends_here = |lane_end;
    end_lane  = 3'd0;
    for (int l = LANES - 1; l >= 0; l--) begin
      if (lane_end[l]) begin
        end_lane = 3'(l);
      end
    end
    for (int l = 0; l < LANES; l++) begin
      before_end[l] = !ends_here || (3'(l) < end_lane);
    end
    end_is_term = port_byte[end_lane] == XGMII_TERM;
  end

  // Start and preamble checks
  logic start0;
  logic start4;
  logic start_bad_lane;
  logic start_preamble_ok;
  logic first_preamble_bad;

  assign start0 = !in_frame_q && lane_start[0];
  assign start4 = !in_frame_q && !lane_start[0] && lane_start[4];
  assign start_bad_lane = !in_frame_q && |(lane_start & 8'b1110_1110);

  always_comb begin
    if (start0) begin
      start_preamble_ok = (feed_rxc[7:1] == 7'd0) && (port_byte[7] == ETH_SFD);
      for (int l = 1; l < 7; l++) begin
        start_preamble_ok = start_preamble_ok && (port_byte[l] == ETH_PREAMBLE);
      end
    end else begin
      start_preamble_ok = (feed_rxc[7:5] == 3'd0) && (port_byte[5] == ETH_PREAMBLE)
          && (port_byte[6] == ETH_PREAMBLE) && (port_byte[7] == ETH_PREAMBLE);
    end
  end

  assign start_ok = (start0 || start4) && start_preamble_ok && !start_bad_lane;
  assign first_preamble_bad = first_word_q && lane4_q
      && ((feed_rxc[3:0] != 4'd0) || (port_byte[0] != ETH_PREAMBLE)
          || (port_byte[1] != ETH_PREAMBLE) || (port_byte[2] != ETH_PREAMBLE)
          || (port_byte[3] != ETH_SFD));

  // Frame lanes of this word, up to the end character or the predicted end
  logic [LANES-1:0] frame_mask;
  logic frame_dropped;
  logic [LANES-1:0] word_mask;
  logic cut_short;
  logic [LANES-1:0] late_lanes;

  always_comb begin
    word_mask = before_end & (pred_here_q ? pred_mask_q : '1);
    for (int l = 0; l < LANES; l++) begin
      frame_mask[l] = ((frame_index_q != -16'sd4) || (l >= 4)) && word_mask[l];
    end
  end

  assign frame_dropped = preamble_bad_q || first_preamble_bad;
  assign frame_word = in_frame_q && !frame_dropped && !past_pred_q;
  assign frame_end = in_frame_q && ends_here;

  // An end character before the predicted end cuts the frame short, and it takes the
  // verdict of the end word instead
  assign cut_short = |(lane_end & pred_mask_q);
  assign pred_fire = pred_here_q && !cut_short;
  assign verdict_word = frame_word && (ends_here || pred_here_q);
  assign late_lanes = before_end & (past_pred_q ? '1 : pred_fire ? ~pred_mask_q : '0);
  assign ignored_framing = (start_bad_lane || ((start0 || start4) && !start_preamble_ok))
      || (frame_end && frame_dropped);

  // Running CRC and the targets for every tail length of the next word. A lane-4
  // frame's first word is folded as a whole word from a base that four zero
  // bytes turn into the initial value, so one map serves both alignments.
  logic [31:0] crc_base;
  logic [XGMII_DATA_W-1:0] crc_data;
  logic [31:0] crc_next;
  logic [LANES-1:0][31:0] crc_target_next;

  always_comb begin
    if (first_word_q && lane4_q) begin
      crc_base = CRC_LANE4_BASE;
      crc_data = {feed_rxd[63:32], 32'd0};
    end else begin
      crc_base = first_word_q ? 32'hFFFF_FFFF : crc_q;
      crc_data = feed_rxd;
    end
    for (int o = 0; o < 32; o++) begin
      crc_next[o] = ^({crc_data, crc_base} & CRC_WORD[o]);
      for (int t = 0; t < LANES; t++) begin
        crc_target_next[t][o] = CRC32_RESIDUE[o] ^ (^({crc_data, crc_base} & CRC_TARGET[t][o]));
      end
    end
  end

  // FCS check against the prepared target of this tail
  logic [LANES-1:0][31:0] crc_data_tail;
  logic [LANES-1:0] tail_ok;

  always_comb begin
    for (int t = 0; t < LANES; t++) begin
      for (int o = 0; o < 32; o++) begin
        crc_data_tail[t][o] = ^({feed_rxd, 32'd0} & CRC_TAIL[t][o]);
      end
      tail_ok[t] = crc_data_tail[t] == crc_target_q[t];
    end
    if (pred_fire) begin
      crc_ok = |(tail_ok & pred_tail_q);
    end else if (end_lane == 3'd0) begin
      crc_ok = crc_q == CRC32_RESIDUE;
    end else begin
      crc_ok = tail_ok[end_lane-3'd1];
    end
  end

  // Frame state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame_q <= 1'b0;
      first_word_q <= 1'b0;
      lane4_q <= 1'b0;
      preamble_bad_q <= 1'b0;
      xgmii_bad_q <= 1'b0;
      frame_index_q <= '0;
      past_pred_q <= 1'b0;
      late_bad_q <= 1'b0;
    end else if (start_ok) begin
      in_frame_q <= 1'b1;
      first_word_q <= 1'b1;
      lane4_q <= start4;
      preamble_bad_q <= 1'b0;
      xgmii_bad_q <= 1'b0;
      frame_index_q <= start4 ? -16'sd4 : 16'sd0;
      past_pred_q <= 1'b0;
      late_bad_q <= 1'b0;
    end else if (in_frame_q) begin
      in_frame_q <= !ends_here;
      first_word_q <= 1'b0;
      preamble_bad_q <= frame_dropped;
      xgmii_bad_q <= xgmii_bad_q || |(lane_error & word_mask);
      frame_index_q <= frame_index_q + 16'sd8;
      past_pred_q <= past_pred_q || pred_fire;
      late_bad_q <= late_bad_q || |(lane_error & late_lanes);
    end
  end

  // The predicted end is checked one word ahead, so the port cycle only selects a tail.
  // The prediction is armed three cycles after the word with IPv4 byte 9 (frame byte 27 at
  // the latest) and the predicted last FCS byte is byte 63 or later. That is just in time
  // for a tagged frame that starts in lane 0, and a word early for the other layouts.
  logic [16:0] pred_next_index;
  logic [2:0] pred_tail_count;
  logic pred_next;

  always_comb begin
    pred_next_index = 17'(frame_index_q) + 17'd8;
    pred_tail_count = 3'(pred_len_q[2:0] - pred_next_index[2:0] - 3'd1);
    pred_next = pred_valid_q && in_frame_q && !ends_here && !past_pred_q && !pred_here_q
        && (pred_len_q <= pred_next_index + 17'd8);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pred_here_q <= 1'b0;
      pred_tail_q <= '0;
      pred_mask_q <= '0;
    end else begin
      pred_here_q <= pred_next;
      for (int l = 0; l < LANES; l++) begin
        pred_tail_q[l] <= pred_next && (pred_tail_count == 3'(l));
        pred_mask_q[l] <= pred_next && (pred_tail_count >= 3'(l));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_q <= '0;
      crc_target_q <= '0;
    end else if (in_frame_q) begin
      crc_q <= crc_next;
      crc_target_q <= crc_target_next;
    end
  end

  // Word handed to the parse stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s1_end   <= 1'b0;
      s1_mask  <= '0;
      s1_index <= '0;
    end else begin
      s1_valid <= frame_word;
      s1_end   <= verdict_word;
      s1_mask  <= frame_word ? frame_mask : '0;
      s1_index <= frame_index_q;
    end
  end

  always_ff @(posedge clk) begin
    if (frame_word) begin
      s1_data <= feed_rxd;
    end
  end

  // Port side of the verdict, and the prediction taken from the parse state
  logic [16:0] end_len;

  always_comb begin
    end_len = 17'(frame_index_q) + 17'(end_lane);
    frame_len = pred_fire ? pred_len_q : end_len;
    xgmii_error = xgmii_bad_q || |(lane_error & word_mask) || (!pred_fire && !end_is_term);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pred_valid_q <= 1'b0;
      pred_len_q   <= '0;
    end else begin
      pred_valid_q <= pred_arm && !start_ok;
      pred_len_q   <= pred_len;
    end
  end

  // Bytes past the predicted end of a frame that already has its verdict
  logic surplus_end;

  assign surplus_end = frame_end && !frame_dropped && matched && (past_pred_q || pred_fire);
  assign length_mismatch = surplus_end && (end_len != pred_len_q);
  assign late_error = surplus_end && (late_bad_q || |(lane_error & late_lanes) || !end_is_term);

endmodule
