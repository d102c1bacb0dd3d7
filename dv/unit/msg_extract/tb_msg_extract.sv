// Message extractor testbench: replays generated beats with their idle gaps, follows
// ext_arb_ready, and checks every token, event and counter with its cycle
module tb_msg_extract;
  import tbt_pkg::*;

  localparam int unsigned MAX_BEATS = 4096;
  localparam int unsigned MAX_TOKENS = 4096;
  localparam int unsigned MAX_EVENTS = 256;
  localparam int unsigned CFG_WORDS = 77;
  localparam int unsigned QUEUE_READY_LIMIT = 4;
  localparam int unsigned DRAIN = 40;

  logic clk;
  logic rst_n;
  tbt_host_req_t host_req;
  tbt_host_rsp_t host_rsp;
  tbt_event_t evt;
  logic evt_valid;
  logic evt_ready;
  logic evt_drop;
  logic [STAMP_W-1:0] time_all_cycle;
  tbt_mrg_beat_t beat;
  logic ready;
  tbt_msg_token_t token;
  tbt_seq_cfg_t seq_cfg;

  tbt_msg_extract #(
      .NUM_TEMPLATES  (NUM_TEMPLATES),
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .host_req       (host_req),
      .host_rsp       (host_rsp),
      .evt            (evt),
      .evt_valid      (evt_valid),
      .evt_ready      (evt_ready),
      .evt_drop       (evt_drop),
      .time_all_cycle (time_all_cycle),
      .arb_ext_beat   (beat),
      .ext_arb_ready  (ready),
      .ext_book_token (token),
      .ext_mac_seq_cfg(seq_cfg)
  );

  initial begin
    clk = 1'b0;
    forever #1.28 clk = !clk;
  end

  logic [183:0] beats[MAX_BEATS];
  logic [175:0] tokens[MAX_TOKENS];
  logic [87:0] events[MAX_EVENTS];
  logic [31:0] config_words[CFG_WORDS];
  int accept_cycle[MAX_BEATS];
  string case_name;
  int errors;

  // Drop pulses, wherever they fall
  always @(posedge clk) begin
    if (rst_n && evt_drop) drops_seen++;
  end

  // Watchdog
  initial begin
    repeat (6 * MAX_BEATS + 4000) @(posedge clk);
    $fatal(1, "FAIL watchdog: test did not finish");
  end

  task automatic host_access(input logic write, input logic [15:0] addr, input logic [31:0] wdata,
                             output logic [31:0] rdata, output logic error);
    @(negedge clk);
    host_req.valid = 1'b1;
    host_req.write = write;
    host_req.addr  = addr;
    host_req.wdata = wdata;
    do @(negedge clk); while (!host_rsp.ready);
    rdata = host_rsp.rdata;
    error = host_rsp.error;
    host_req = '0;
  endtask

  task automatic host_write(input logic [15:0] addr, input logic [31:0] wdata);
    logic [31:0] rdata;
    logic error;
    host_access(1'b1, addr, wdata, rdata, error);
    if (error) begin
      $display("FAIL host write 0x%04x answered with an error", addr);
      errors++;
    end
  endtask

  task automatic host_expect(input logic [15:0] addr, input logic [31:0] value, input string what);
    logic [31:0] rdata;
    logic error;
    host_access(1'b0, addr, 32'd0, rdata, error);
    if (error || (rdata !== value)) begin
      $display("FAIL %s: read 0x%08x (error %0d), expected 0x%08x", what, rdata, error, value);
      errors++;
    end
  endtask

  function automatic bit token_matches(input logic [175:0] e, input tbt_msg_token_t t,
                                       input int stamp);
    bit ok;
    ok = (t.kind == tbt_token_kind_e'(e[157:156])) && (t.bid_size_valid == e[154])
        && (t.ask_size_valid == e[153]) && (t.template_id == e[152:149]) && (t.instrument == e[148:139])
        && (t.epoch == e[138:131]) && (t.channel == e[130:129]) && (t.replay == e[128])
        && (t.stamp == STAMP_W'(stamp - int'(LAT_RX_MAC + LAT_LINE_ARB)));
    if (e[159] && (t.side != tbt_side_e'(e[155]))) ok = 0;
    if (e[158] && ({t.bid_price, t.ask_price} != e[127:64])) ok = 0;
    if (e[154] && (t.bid_size != e[63:32])) ok = 0;
    if (e[153] && (t.ask_size != e[31:0])) ok = 0;
    return ok;
  endfunction

  int num_beats;
  int num_tokens;
  int num_events;
  int ready_low;
  bit evt_stall;
  int drops_seen;
  int latency_two;
  int latency_three;
  int latency_more;

  task automatic configure();
    logic [31:0] rdata;
    logic error;
    host_write(16'h0000, config_words[0]);
    host_write(16'h0004, config_words[1]);
    host_write(16'h0008, config_words[2]);
    for (int t = 0; t < NUM_TEMPLATES; t++) begin
      for (int k = 0; k < 4; k++) host_write(16'h0010 + 16'(4 * k), config_words[3+4*t+k]);
      host_write(16'h0020, 32'(t));
    end
    for (int t = 0; t < NUM_TEMPLATES; t++) begin
      for (int k = 0; k < 4; k++) begin
        host_expect(16'h0100 + 16'(16 * t + 4 * k), config_words[3+4*t+k], $sformatf(
                    "template %0d", t));
      end
    end
    host_access(1'b0, 16'h0800, 32'd0, rdata, error);
    if (!error) begin
      $display("FAIL read of an unmapped address answered without error");
      errors++;
    end
    if ({seq_cfg.big_endian, seq_cfg.width, seq_cfg.offset} != config_words[1][12:0]) begin
      $display("FAIL sequence field to the MACs is %0h", seq_cfg);
      errors++;
    end

  endtask

  // Beats in, tokens and events out, each cycle at the falling edge. With stop above 0 the
  // run ends in that cycle, whatever is still in flight.
  task automatic run_stream(input int stop);
    int cycle;
    int next_beat;
    int wait_left;
    int next_token;
    int next_event;
    int last_token_cycle;
    int decided;
    int shown;
    int due;
    int latency;
    logic [183:0] b;
    for (int i = 0; i < MAX_BEATS; i++) accept_cycle[i] = -1;
    cycle = 0;
    next_beat = 0;
    wait_left = (num_beats > 0) ? int'(beats[0][183:176]) : 0;
    next_token = 0;
    next_event = 0;
    last_token_cycle = -100;
    decided = 0;
    shown = 0;
    ready_low = 0;
    while ((next_beat < num_beats) || (next_token < num_tokens) || (!evt_stall && next_event < num_events)
           || (cycle < 8)) begin
      @(negedge clk);
      if (stop > 0 && cycle == stop) begin
        return;
      end
      time_all_cycle = STAMP_W'(cycle);
      if (cycle > 6 * MAX_BEATS) begin
        $fatal(1, "FAIL stream stalled at beat %0d token %0d", next_beat, next_token);
      end

      // Tokens decided by beats taken two cycles ago
      while ((decided < num_tokens) && (accept_cycle[tokens[decided][175:160]] >= 0)
             && (accept_cycle[tokens[decided][175:160]] <= cycle - 2)) begin
        decided++;
      end

      if (token.valid) begin
        if (next_token >= num_tokens) begin
          $display("FAIL cycle %0d unexpected token for instrument %0d", cycle, token.instrument);
          errors++;
        end else begin
          due = accept_cycle[tokens[next_token][175:160]];
          due = (due < 0) ? -1 : ((due + 2 > last_token_cycle + 1) ? due + 2 : last_token_cycle + 1);
          if (cycle != due || !token_matches(
                  tokens[next_token], token, accept_cycle[tokens[next_token][175:160]]
              )) begin
            $display(
                "FAIL cycle %0d token %0d (due in %0d): kind %0d side %0d sizes %0d%0d tpl %0d inst %0d epoch %0d prices %08x %08x sizes %08x %08x stamp %0d",
                cycle, next_token, due, token.kind, token.side, token.bid_size_valid,
                token.ask_size_valid, token.template_id, token.instrument, token.epoch,
                token.bid_price, token.ask_price, token.bid_size, token.ask_size, token.stamp);
            $display("     expected %044x", tokens[next_token]);
            errors++;
          end
          latency = cycle - accept_cycle[tokens[next_token][175:160]];
          if (latency <= 2) latency_two++;
          else if (latency == 3) latency_three++;
          else latency_more++;
          next_token++;
          last_token_cycle = cycle;
        end
        shown++;
      end

      // Ready low exactly when more than four tokens wait behind the output register
      if (ready !== ((decided - shown) <= QUEUE_READY_LIMIT)) begin
        $display("FAIL cycle %0d ready %0d with %0d tokens waiting", cycle, ready, decided - shown);
        errors++;
      end
      ready_low += int'(!ready);

      if (!evt_stall && evt_valid && evt_ready) begin
        if (next_event >= num_events) begin
          $display("FAIL cycle %0d unexpected event %02x", cycle, evt.code);
          errors++;
        end else begin
          due = accept_cycle[events[next_event][87:72]] + 2;
          if (cycle != due || evt.code != tbt_evt_code_e'(events[next_event][71:64])
              || evt.unit != UNIT_EXTRACT || evt.id != events[next_event][63:48]
              || evt.aux != events[next_event][47:16] || evt.data0 != 64'(events[next_event][15:0])) begin
            $display("FAIL cycle %0d event %0d (due in %0d): code %02x id %04x aux %08x data0 %0h",
                     cycle, next_event, due, evt.code, evt.id, evt.aux, evt.data0);
            $display("     expected %022x", events[next_event]);
            errors++;
          end
          next_event++;
        end
      end
      if (evt_drop && !evt_stall) begin
        $display("FAIL cycle %0d event dropped", cycle);
        errors++;
      end

      // Next beat after its idle cycles, held until taken
      beat = '0;
      if (next_beat < num_beats) begin
        if (wait_left > 0) begin
          wait_left--;
        end else begin
          b = beats[next_beat];
          beat.valid = 1'b1;
          beat.sof = b[175];
          beat.eof = b[174];
          beat.replay = b[173];
          beat.channel = b[172:171];
          beat.epoch = b[170:163];
          beat.offset = b[162:147];
          beat.keep = b[143:128];
          beat.data = b[127:0];
          if (ready) begin
            accept_cycle[next_beat] = cycle;
            next_beat++;
            if (next_beat < num_beats) wait_left = int'(beats[next_beat][183:176]);
          end
        end
      end
      cycle++;
    end
    @(negedge clk);
    beat = '0;
    repeat (DRAIN) begin
      @(negedge clk);
      if (token.valid || (evt_valid && !evt_stall)) begin
        $display("FAIL output after the last expected token");
        errors++;
      end
    end

  endtask

  // Reset with beats in flight: the unit must come back empty, ready and quiet, and take a host
  // access in the first cycle after reset
  task automatic reset_in_traffic();
    logic [31:0] rdata;
    logic error;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    host_access(1'b0, 16'h0000, 32'd0, rdata, error);
    if (error || rdata != 32'd0) begin
      $display("FAIL first access after reset read 0x%08x (error %0d)", rdata, error);
      errors++;
    end
    host_expect(16'h0100, 32'd0, "template after reset");
    host_expect(16'h0040, 32'd0, "tokens after reset");
    beat = '0;
    repeat (20) begin
      @(negedge clk);
      if (token.valid || evt_valid || !ready) begin
        $display("FAIL output or backpressure after reset");
        errors++;
      end
    end
  endtask

  initial begin
    int reset_at;

    errors = 0;
    host_req = '0;
    beat = '0;
    evt_stall = $test$plusargs("evt_stall");
    evt_ready = !evt_stall;
    drops_seen = 0;
    time_all_cycle = '0;
    rst_n = 1'b0;
    ready_low = 0;
    if (!$value$plusargs("case=%s", case_name)) begin
      $fatal(1, "FAIL no +case given");
    end
    if (!$value$plusargs("reset_at=%d", reset_at)) begin
      reset_at = 0;
    end
    $readmemh({case_name, ".beats"}, beats);
    $readmemh({case_name, ".tokens"}, tokens);
    $readmemh({case_name, ".events"}, events);
    $readmemh({case_name, ".cfg"}, config_words);
    num_beats  = int'(config_words[67]);
    num_tokens = int'(config_words[68]);
    num_events = int'(config_words[69]);

    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    if (reset_at > 0) begin
      configure();
      run_stream(reset_at);
      reset_in_traffic();
      ready_low = 0;
    end

    latency_two   = 0;
    latency_three = 0;
    latency_more  = 0;
    configure();
    run_stream(0);

    // Counters
    for (int n = 0; n < 6; n++) begin
      host_expect(16'h0040 + 16'(4 * n), config_words[70+n], $sformatf("counter %0d", n));
    end
    // With the event port held, the first event waits and every later one is dropped
    if (evt_stall) begin
      if (!evt_valid || evt.code != tbt_evt_code_e'(events[0][71:64]) || evt.id != events[0][63:48]
          || evt.aux != events[0][47:16]) begin
        $display("FAIL held event is not the first one");
        errors++;
      end
      evt_ready = 1'b1;
      @(negedge clk);
      evt_ready = 1'b0;
      @(negedge clk);
      if (evt_valid) begin
        $display("FAIL event still valid after it was taken");
        errors++;
      end
      if (drops_seen != num_events - 1) begin
        $display("FAIL %0d drop pulses for %0d events", drops_seen, num_events);
        errors++;
      end
      host_expect(16'h0058, 32'(num_events - 1), "event drops");
    end else begin
      host_expect(16'h0058, 32'd0, "event drops");
    end

    if (errors == 0) begin
      $display("PASS %s: %0d beats, %0d tokens, %0d events, ready low in %0d cycles", case_name,
               num_beats, num_tokens, num_events, ready_low);
      $display("PASS %s: token latency 2 cycles for %0d tokens, 3 cycles for %0d, more for %0d",
               case_name, latency_two, latency_three, latency_more);
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "FAIL %s: %0d mismatches", case_name, errors);
    end
  end

endmodule
