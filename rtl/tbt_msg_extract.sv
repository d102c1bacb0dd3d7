// Message extractor. Each context of the merged stream (live A, live B and the
// buffer) has its own frame state, which cuts its beats into messages and decides
// price and size tokens two cycles after the beat. The merge puts the price tokens
// on ext_book_token one a cycle, live tokens first, and a skid does the same for
// the size tokens on ext_book_size. Only the buffer part is ever held back.
module tbt_msg_extract
  import tbt_pkg::*;
  import tbt_msg_extract_pkg::*;
#(
    parameter int unsigned NUM_TEMPLATES   = tbt_pkg::NUM_TEMPLATES,
    parameter int unsigned NUM_INSTRUMENTS = tbt_pkg::NUM_INSTRUMENTS
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  tbt_host_req_t                 host_req,
    output tbt_host_rsp_t                 host_rsp,
    output tbt_event_t                    evt,
    output logic                          evt_valid,
    input  logic                          evt_ready,
    output logic                          evt_drop,
    input  logic            [STAMP_W-1:0] time_all_cycle,
    input  tbt_verdict_t                  arb_all_verdict,
    input  tbt_mrg_beat_t                 arb_ext_beat,
    output logic                          ext_arb_ready,
    output tbt_msg_token_t                ext_book_token,
    output tbt_size_token_t               ext_book_size,
    input  logic                          book_ext_hold,
    output tbt_seq_cfg_t                  ext_mac_seq_cfg
);

  localparam int unsigned NUM_COUNTERS = 9;
  localparam int unsigned CNT_TOKENS = 0;
  localparam int unsigned CNT_UNKNOWN_TYPE = 1;
  localparam int unsigned CNT_BAD_INSTRUMENT = 2;
  localparam int unsigned CNT_BAD_SIDE = 3;
  localparam int unsigned CNT_SHORT = 4;
  localparam int unsigned CNT_OVERRUN = 5;
  localparam int unsigned CNT_EVT_DROP = 6;
  localparam int unsigned CNT_SIZE_TOKENS = 7;
  localparam int unsigned CNT_WAITED = 8;
  localparam int unsigned WAIT_COUNT_W = $clog2(WAIT_QUEUE_DEPTH + 1);
  localparam int unsigned SKID_COUNT_W = $clog2(SIZE_SKID_DEPTH + 1);

  // Host window
  tbt_extract_cfg_t cfg;
  tbt_template_t [NUM_TEMPLATES-1:0] templates;
  logic [NUM_TEMPLATES-1:0] template_ok;
  tbt_template_derived_t [NUM_TEMPLATES-1:0] template_derived;
  logic [NUM_TEMPLATES-1:0] template_qualify;
  logic [NUM_COUNTERS-1:0][2:0] count_add;
  logic [NUM_COUNTERS-1:0][2:0] count_add_q;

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
      .template_qualify(template_qualify),
      .count_add       (count_add_q)
  );

  assign ext_mac_seq_cfg = cfg.seq;

  // Buffer backpressure. A buffer beat decides up to two price and two size tokens two cycles
  // after it is taken, so the beats still in the field stages are counted as full.
  logic [NUM_CTX-1:0][WAIT_COUNT_W-1:0] wait_count;
  logic [SKID_COUNT_W-1:0] skid_count;
  logic [1:0] buffer_taken_q;
  logic [NUM_CTX-1:0] take;

  always_comb begin
    logic [WAIT_COUNT_W+1:0] wait_need;
    wait_need = (WAIT_COUNT_W + 2)'(wait_count[CTX_BUF]) + (WAIT_COUNT_W + 2)'(2 * buffer_taken_q[0])
        + (WAIT_COUNT_W + 2)'(2 * buffer_taken_q[1]) + (WAIT_COUNT_W + 2)'(2);
    ext_arb_ready = (wait_need <= (WAIT_COUNT_W + 2)'(WAIT_QUEUE_DEPTH))
        && (skid_count <= SKID_COUNT_W'(SIZE_READY_LIMIT));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_taken_q <= '0;
    end else begin
      buffer_taken_q <= {buffer_taken_q[0], arb_ext_beat[CTX_BUF].valid && ext_arb_ready};
    end
  end

  assign take = {ext_arb_ready, 1'b1, 1'b1};

  // Frame state per context
  logic [CTX_BUF-1:0] live_next;
  tbt_msg_token_t [NUM_CTX-1:0][1:0] price;
  logic [NUM_CTX-1:0][1:0] qualify;
  tbt_size_token_t [NUM_CTX-1:0][1:0] size;
  logic [NUM_CTX-1:0] ctx_evt_new;
  tbt_event_t [NUM_CTX-1:0] ctx_evt;
  logic [NUM_CTX-1:0][2:0] unknown_count;
  logic [NUM_CTX-1:0][2:0] instrument_count;
  logic [NUM_CTX-1:0][2:0] side_count;
  logic [NUM_CTX-1:0] short_pulse;
  logic [NUM_CTX-1:0] overrun_pulse;

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_frame
    logic live_next_ctx;

    tbt_msg_extract_frame #(
        .NUM_TEMPLATES  (NUM_TEMPLATES),
        .NUM_INSTRUMENTS(NUM_INSTRUMENTS),
        .LANES          ((c == CTX_BUF) ? MRG_BYTES : LIVE_LANES),
        .CTX            (c)
    ) u_frame (
        .clk             (clk),
        .rst_n           (rst_n),
        .cfg             (cfg),
        .templates       (templates),
        .template_ok     (template_ok),
        .template_derived(template_derived),
        .template_qualify(template_qualify),
        .verdict         (arb_all_verdict),
        .time_all_cycle  (time_all_cycle),
        .part            (arb_ext_beat[c]),
        .take            (take[c]),
        .live_next       (live_next_ctx),
        .price_q         (price[c]),
        .qualify_q       (qualify[c]),
        .size_q          (size[c]),
        .evt_new         (ctx_evt_new[c]),
        .evt_record      (ctx_evt[c]),
        .unknown_count   (unknown_count[c]),
        .instrument_count(instrument_count[c]),
        .side_count      (side_count[c]),
        .short_pulse     (short_pulse[c]),
        .overrun_pulse   (overrun_pulse[c])
    );

    // The buffer never has a live token
    if (c < CTX_BUF) begin : g_live
      assign live_next[c] = live_next_ctx;
    end else begin : g_buffer
      logic unused_ok;
      assign unused_ok = live_next_ctx;
    end
  end

  // Price tokens
  logic [2:0] waited;
  logic [NUM_CTX-1:0] wait_overflow;

  tbt_msg_extract_merge u_merge (
      .clk           (clk),
      .rst_n         (rst_n),
      .verdict       (arb_all_verdict),
      .price         (price),
      .qualify       (qualify),
      .live_next     (live_next),
      .hold          (book_ext_hold),
      .ext_book_token(ext_book_token),
      .wait_count    (wait_count),
      .waited        (waited),
      .overflow      (wait_overflow)
  );

  // Size tokens
  logic skid_overflow;

  tbt_msg_extract_size u_size (
      .clk          (clk),
      .rst_n        (rst_n),
      .verdict      (arb_all_verdict),
      .size         (size),
      .ext_book_size(ext_book_size),
      .skid_count   (skid_count),
      .overflow     (skid_overflow)
  );

  // Events, one record per context. The lowest pending context goes first.
  tbt_event_t [NUM_CTX-1:0] evt_q;
  logic [NUM_CTX-1:0] evt_pending_q;
  logic [NUM_CTX-1:0] evt_taken;
  logic [NUM_CTX-1:0] evt_lost;
  logic [1:0] evt_lost_count_q;
  logic [3:0] drop_pulses_q;

  // A record that is shown stays shown until taken
  logic [CTX_W-1:0] evt_pick;
  logic evt_lock_q;
  logic [CTX_W-1:0] evt_lock_ctx_q;

  always_comb begin
    evt_pick = '0;
    for (int c = NUM_CTX - 1; c >= 0; c--) begin
      if (evt_pending_q[c]) begin
        evt_pick = CTX_W'(c);
      end
    end
    if (evt_lock_q) begin
      evt_pick = evt_lock_ctx_q;
    end
    evt = '0;
    evt_taken = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (evt_pick == CTX_W'(c)) begin
        evt = evt_q[c];
        evt_taken[c] = evt_ready && evt_pending_q[c];
      end
    end
    evt_lost = ctx_evt_new & evt_pending_q & ~evt_taken;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_lock_q <= 1'b0;
      evt_lock_ctx_q <= '0;
    end else begin
      evt_lock_q <= evt_valid && !evt_ready;
      evt_lock_ctx_q <= evt_pick;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_q <= '0;
      evt_pending_q <= '0;
      evt_lost_count_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (ctx_evt_new[c] && !evt_lost[c]) begin
          evt_q[c] <= ctx_evt[c];
          evt_pending_q[c] <= 1'b1;
        end else if (evt_taken[c]) begin
          evt_pending_q[c] <= 1'b0;
        end
      end
      evt_lost_count_q <= 2'(evt_lost[0]) + 2'(evt_lost[1]) + 2'(evt_lost[2]);
    end
  end

  // We report one drop a pulse, and the drops of one cycle pulse in turn. Drops need a held
  // event port, and the count saturates far above any burst the contexts can make.
  logic [4:0] drop_sum;

  assign drop_sum = {1'b0, drop_pulses_q} + 5'(evt_lost_count_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_pulses_q <= '0;
    end else if (drop_sum != '0) begin
      drop_pulses_q <= (drop_sum > 5'd16) ? 4'd15 : 4'(drop_sum - 5'd1);
    end
  end

  // The overflow flags are for the checker, which shows that neither can be set
  logic unused_ok;
  assign unused_ok = ^{wait_overflow, skid_overflow};

  assign evt_valid = |evt_pending_q;
  assign evt_drop  = drop_sum != '0;

  // Counter increments
  always_comb begin
    count_add = '0;
    count_add[CNT_TOKENS] = {2'd0, ext_book_token.valid};
    count_add[CNT_SIZE_TOKENS] = {2'd0, ext_book_size.valid};
    count_add[CNT_WAITED] = waited;
    count_add[CNT_EVT_DROP] = {1'b0, evt_lost_count_q};
    for (int c = 0; c < NUM_CTX; c++) begin
      count_add[CNT_UNKNOWN_TYPE] += unknown_count[c];
      count_add[CNT_BAD_INSTRUMENT] += instrument_count[c];
      count_add[CNT_BAD_SIDE] += side_count[c];
      count_add[CNT_SHORT] += 3'(short_pulse[c]);
      count_add[CNT_OVERRUN] += 3'(overrun_pulse[c]);
    end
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
