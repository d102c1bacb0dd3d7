// Receive MAC testbench: replays a generated case and checks every output, every cycle
module tb_rx_mac;
  import tbt_pkg::*;

  localparam int unsigned MAX_WORDS = 8192;
  localparam int unsigned CFG_WORDS = 25;
  localparam int unsigned NUM_COUNTERS = 14;
  localparam int unsigned DRAIN = 4;

  logic clk;
  logic rst_n;
  tbt_host_req_t host_req;
  tbt_host_rsp_t host_rsp;
  logic [XGMII_DATA_W-1:0] feed_rxd;
  logic [XGMII_CTRL_W-1:0] feed_rxc;
  tbt_seq_cfg_t seq_cfg;
  tbt_rx_beat_t beat;
  tbt_rx_seq_t rx_seq;
  tbt_rx_verdict_t verdict;
  logic frame_start;

  tbt_rx_mac #(
      .LINE(0)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .host_req           (host_req),
      .host_rsp           (host_rsp),
      .feed_rxd           (feed_rxd),
      .feed_rxc           (feed_rxc),
      .ext_mac_seq_cfg    (seq_cfg),
      .mac_arb_beat       (beat),
      .mac_arb_seq        (rx_seq),
      .mac_arb_verdict    (verdict),
      .mac_arb_frame_start(frame_start)
  );

  initial begin
    clk = 1'b0;
    forever #1.28 clk = !clk;
  end

  logic [71:0] stimulus[MAX_WORDS];
  logic [139:0] expected[MAX_WORDS+DRAIN];
  logic [31:0] config_words[CFG_WORDS];
  string case_name;
  int errors;
  int checked_beats;
  int checked_verdicts;
  int checked_seqs;

  // Watchdog
  initial begin
    repeat (2 * MAX_WORDS + 4000) @(posedge clk);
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

  task automatic check_cycle(input int cycle);
    logic [139:0] e;
    e = expected[cycle];
    if (verdict.valid !== e[138] || (e[138] && ({verdict.good, verdict.reason} !== e[137:129]))) begin
      $display(
          "FAIL cycle %0d verdict: valid %0d good %0d reason %08b, expected valid %0d good %0d reason %08b",
          cycle, verdict.valid, verdict.good, verdict.reason, e[138], e[137], e[136:129]);
      errors++;
    end
    if (rx_seq.valid !== e[128] || (e[128] && ({rx_seq.channel, rx_seq.seq} !== e[127:94]))) begin
      $display(
          "FAIL cycle %0d sequence: valid %0d channel %0d value 0x%08x, expected %0d %0d 0x%08x",
          cycle, rx_seq.valid, rx_seq.channel, rx_seq.seq, e[128], e[127:126], e[125:94]);
      errors++;
    end
    if (frame_start !== e[93]) begin
      $display("FAIL cycle %0d frame start %0d, expected %0d", cycle, frame_start, e[93]);
      errors++;
    end
    if (beat.valid !== e[92] || (e[92] && ({beat.sof, beat.eof, beat.channel, beat.keep, beat.offset,
                                            beat.data} !== e[91:0]))) begin
      $display(
          "FAIL cycle %0d beat: valid %0d sof %0d eof %0d channel %0d keep %02x offset %04x data %016x",
          cycle, beat.valid, beat.sof, beat.eof, beat.channel, beat.keep, beat.offset, beat.data);
      $display(
          "     expected     valid %0d sof %0d eof %0d channel %0d keep %02x offset %04x data %016x",
          e[92], e[91], e[90], e[89:88], e[87:80], e[79:64], e[63:0]);
      errors++;
    end
    checked_beats += int'(e[92]);
    checked_verdicts += int'(e[138]);
    checked_seqs += int'(e[128]);
  endtask

  task automatic configure();
    logic [31:0] rdata;
    logic error;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      host_write(16'h0000, config_words[c]);
      host_write(16'h0004, config_words[4+c]);
      host_write(16'h0008, 32'(c));
    end
    host_write(16'h000C, config_words[8]);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      host_expect(16'h0020 + 16'(8 * c), config_words[c], "channel address");
      host_expect(16'h0024 + 16'(8 * c), config_words[4+c], "channel port");
    end
    host_access(1'b0, 16'h0FF0, 32'd0, rdata, error);
    if (!error) begin
      $display("FAIL read of an unmapped address answered without error");
      errors++;
    end
    seq_cfg.offset = config_words[9][7:0];
    seq_cfg.width = config_words[9][11:8];
    seq_cfg.big_endian = config_words[9][12];
    repeat (2) @(negedge clk);
  endtask

  // Drive the case from word 0 and check every cycle up to stop
  task automatic run_stream(input int words, input int stop);
    for (int cycle = 0; cycle < stop; cycle++) begin
      @(negedge clk);
      check_cycle(cycle);
      if (cycle < words) begin
        {feed_rxc, feed_rxd} = stimulus[cycle];
      end else begin
        feed_rxd = {8{XGMII_IDLE}};
        feed_rxc = '1;
      end
    end
  endtask

  // Reset in the middle of the stream: the unit must come back empty and quiet, and take a
  // host access in the first cycle after reset
  task automatic reset_in_traffic(input int words, input int at);
    int cycle;
    logic [31:0] rdata;
    logic error;
    cycle = at;
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) begin
      {feed_rxc, feed_rxd} = stimulus[cycle%words];
      cycle++;
      @(negedge clk);
    end
    rst_n = 1'b1;
    host_access(1'b0, 16'h000C, 32'd0, rdata, error);
    if (error || rdata != 32'h0000_05F2) begin
      $display("FAIL first access after reset read 0x%08x (error %0d)", rdata, error);
      errors++;
    end
    host_expect(16'h0024, 32'd0, "channel entry after reset");
    host_expect(16'h0100, 32'd0, "good frames after reset");
    for (int n = 0; n < 200; n++) begin
      {feed_rxc, feed_rxd} = stimulus[cycle%words];
      cycle++;
      @(negedge clk);
      if (beat.valid || rx_seq.valid || verdict.valid || frame_start) begin
        $display("FAIL output from an empty channel table after reset");
        errors++;
      end
    end
    feed_rxd = {8{XGMII_IDLE}};
    feed_rxc = '1;
    repeat (4) @(negedge clk);
  endtask

  initial begin
    int words;
    int reset_at;
    logic [31:0] counter_base[NUM_COUNTERS];
    logic error;

    errors = 0;
    checked_beats = 0;
    checked_verdicts = 0;
    checked_seqs = 0;
    host_req = '0;
    feed_rxd = {8{XGMII_IDLE}};
    feed_rxc = '1;
    seq_cfg = '0;
    rst_n = 1'b0;
    if (!$value$plusargs("case=%s", case_name)) begin
      $fatal(1, "FAIL no +case given");
    end
    if (!$value$plusargs("reset_at=%d", reset_at)) begin
      reset_at = 0;
    end
    $readmemh({case_name, ".in"}, stimulus);
    $readmemh({case_name, ".exp"}, expected);
    $readmemh({case_name, ".cfg"}, config_words);
    words = int'(config_words[10]);
    if (words == 0 || words > MAX_WORDS) begin
      $fatal(1, "FAIL case %s has %0d words", case_name, words);
    end

    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    if (reset_at > 0) begin
      configure();
      run_stream(words, reset_at);
      reset_in_traffic(words, reset_at);
      checked_beats = 0;
      checked_verdicts = 0;
      checked_seqs = 0;
    end

    // Counters from here on, since frames after a reset count as unmatched
    for (int n = 0; n < NUM_COUNTERS; n++) begin
      host_access(1'b0, 16'h0100 + 16'(4 * n), 32'd0, counter_base[n], error);
    end

    configure();
    run_stream(words, words + DRAIN);

    for (int n = 0; n < NUM_COUNTERS; n++) begin
      host_expect(16'h0100 + 16'(4 * n), config_words[11+n] + counter_base[n], $sformatf(
                  "counter %0d", n));
    end

    if (errors == 0) begin
      $display("PASS %s: %0d words, %0d beats, %0d sequence numbers, %0d verdicts", case_name,
               words, checked_beats, checked_seqs, checked_verdicts);
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "FAIL %s: %0d mismatches", case_name, errors);
    end
  end

endmodule
