// CRC of one frame word: the builder's data share and the MAC's state share against a plain
// bit-serial CRC-32
module tbt_order_crc_fv
  import tbt_pkg::*;
  import tbt_order_pkg::*;
(
    input logic clk
);

  // Builder and MAC with their inputs held still. The sby script cuts the builder's word and
  // the MAC's CRC register, so both are free in every cycle.
  tbt_tx_word_t mac_word;
  tbt_tx_word_t build_mac_word;
  logic build_mac_abort;
  logic [XGMII_DATA_W-1:0] ord_txd;
  logic [XGMII_CTRL_W-1:0] ord_txc;
  logic fcs_done;
  logic start_loaded;

  tbt_order_build #(
      .NUM_SESSIONS_P(2)
  ) u_build (
      .clk                     (clk),
      .rst_n                   (1'b1),
      .arb_all_verdict         ('0),
      .time_all_tod            ('0),
      .time_all_cycle          ('0),
      .queue_build_next        ('0),
      .queue_build_next_ready  (1'b0),
      .queue_build_partner_wait(1'b0),
      .build_queue_start       (),
      .build_queue_remove      (),
      .store_build_desc_valid  (1'b0),
      .store_build_desc        ('0),
      .store_build_word        ('0),
      .build_store_re          (),
      .build_store_addr        (),
      .build_store_pop         (),
      .build_store_free        (),
      .build_store_free_words  (),
      .build_host_body_re      (),
      .build_host_body_addr    (),
      .host_build_body         ('0),
      .host_build_bank         ('0),
      .host_build_snd_nxt      ('0),
      .host_build_ip_id        ('0),
      .host_build_order_id     ('0),
      .build_host_session_busy (),
      .build_host_order_start  (),
      .build_host_start_session(),
      .build_host_snd_commit   (),
      .build_host_snd_session  (),
      .build_host_snd_value    (),
      .build_mac_word          (build_mac_word),
      .build_mac_abort         (build_mac_abort),
      .mac_build_fcs_done      (1'b0),
      .mac_build_start_loaded  (1'b0),
      .ord_risk_done           (),
      .build_events_end        (),
      .build_events_order      (),
      .build_events_aborted    (),
      .build_events_reason     (),
      .build_events_pair       (),
      .build_events_instrument (),
      .build_events_epoch      (),
      .build_events_dep        (),
      .build_events_stamp      (),
      .build_events_session    (),
      .build_events_order_id   (),
      .build_events_tod        (),
      .build_events_latency    (),
      .ord_time_sample_valid   (),
      .ord_time_sample_cycles  ()
  );

  // The builder's word as its output register takes it, straight into the MAC
  always_comb begin
    mac_word = u_build.word;
    mac_word.data_crc = u_build.word_crc;
  end

  tbt_order_mac u_mac (
      .clk                   (clk),
      .rst_n                 (1'b1),
      .build_mac_word        (mac_word),
      .build_mac_abort       (1'b0),
      .mac_build_fcs_done    (fcs_done),
      .mac_build_start_loaded(start_loaded),
      .ord_txd               (ord_txd),
      .ord_txc               (ord_txc)
  );

  // Reference: one bit at a time, least significant bit first, over the word's first bytes
  function automatic logic [31:0] serial_byte(input logic [31:0] start, input logic [7:0] data);
    logic [31:0] crc;
    crc = start;
    for (int i = 0; i < 8; i++) begin
      crc = (crc >> 1) ^ ((crc[0] ^ data[i]) ? 32'hEDB8_8320 : 32'd0);
    end
    return crc;
  endfunction

  logic [31:0] crc;
  logic [63:0] data;
  logic [3:0] bytes;
  logic [8:0][31:0] serial;

  assign crc   = u_mac.crc_q;
  assign data  = mac_word.data;
  assign bytes = mac_word.bytes;

  always_comb begin
    serial[0] = crc;
    for (int count = 1; count <= 8; count++) begin
      serial[count] = serial_byte(serial[count-1], data[8*(count-1)+:8]);
    end
  end

  // Byte by byte, the serial CRC is the XOR of the two shares
  for (genvar count = 1; count <= 8; count++) begin : g_prefix
    localparam logic [7:0] KEEP = 8'((1 << count) - 1);

    always_comb begin
      prefix_linear :
      assert (serial[count] == (crc32_bytes(crc, 64'd0, KEEP) ^ crc32_bytes(32'd0, data, KEEP)));
    end
  end

  always_comb begin
    if (mac_word.kind == WORD_DATA && bytes >= 4'd1 && bytes <= 4'd8) begin
      word_crc_serial : assert (u_mac.crc_next == serial[bytes]);
    end
  end

endmodule
