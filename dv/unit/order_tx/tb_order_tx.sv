// Unit testbench of the order builder; +test=NAME picks the scenario
module tb_order_tx;
  import tbt_pkg::*;
  import tbt_order_pkg::tbt_order_next_t;
  import tbt_order_pkg::STANDING_SLOTS;

  localparam int unsigned SESSIONS = 4;
  localparam int unsigned MAX_BODIES = 16;
  localparam int unsigned HOST_WORDS = 4096;
  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned ORDER_FRAME_WORDS = 17;
  // Main-path cycle of a push, and of an early one
  localparam int unsigned PUSH_CYCLE = LAT_TICK_TO_TRADE - LAT_ORDER_TX;
  localparam logic [15:0] REG_ORDER_ID = 16'h0004;
  localparam logic [15:0] REG_ORDERS_SENT = 16'h0008;
  localparam logic [15:0] REG_ORDERS_ABORTED = 16'h000C;
  localparam logic [15:0] REG_HOST_FRAMES_DROPPED = 16'h0014;
  localparam logic [15:0] REG_PARITY_ERRORS = 16'h0018;
  localparam logic [15:0] REG_UNVERIFIED_SENDS = 16'h001C;
  localparam logic [15:0] REG_PARITY_INJECT = 16'h0020;
  localparam logic [15:0] REG_BODY_STAGE = 16'h0100;
  localparam logic [15:0] REG_BODY_COMMIT = 16'h0140;
  localparam logic [15:0] REG_BODY_LOAD = 16'h0144;
  localparam logic [15:0] REG_BODY_SUM = 16'h0148;
  localparam logic [15:0] REG_HEADER_STAGE = 16'h0200;
  localparam logic [15:0] REG_PATCH_SIDE = 16'h0238;
  localparam logic [15:0] REG_PATCH_FIELDS = 16'h023C;
  localparam logic [15:0] REG_HEADER_COMMIT = 16'h0240;
  localparam logic [15:0] REG_SESSION = 16'h0400;

  // Clock, reset, time
  logic clk;
  logic rst_n;
  int unsigned cycle;
  logic [TIME_W-1:0] time_all_tod;
  logic [STAMP_W-1:0] time_all_cycle;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    time_all_cycle <= time_all_cycle + 1'b1;
    time_all_tod <= time_all_tod + 64'd3;
  end

  // Ports
  tbt_host_req_t host_req;
  tbt_host_rsp_t host_rsp;
  tbt_event_t evt;
  logic evt_valid;
  logic evt_ready;
  tbt_unit_drop_t evt_drop;
  tbt_order_entry_t [2*NUM_LANES-1:0] risk_ord_push;
  logic risk_ord_kill;
  tbt_verdict_t arb_all_verdict;
  logic [63:0] s_axis_host_tdata;
  logic [7:0] s_axis_host_tkeep;
  logic s_axis_host_tlast;
  logic [2:0] s_axis_host_tuser;
  logic s_axis_host_tvalid;
  logic s_axis_host_tready;
  logic [63:0] ord_txd;
  logic [7:0] ord_txc;
  tbt_order_entry_t [ORDER_QUEUE_DEPTH-1:0] ord_all_queue;
  tbt_order_done_t ord_risk_done;
  logic [QUEUE_IDX_W:0] ord_risk_free;
  logic ord_lane_halt_valid;
  logic [PAIR_W-1:0] ord_lane_halt_pair;
  logic ord_time_sample_valid;
  logic [STAMP_W-1:0] ord_time_sample_cycles;
  tbt_order_stat_t ord_time_stat;

  tbt_order_tx dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .host_req              (host_req),
      .host_rsp              (host_rsp),
      .evt                   (evt),
      .evt_valid             (evt_valid),
      .evt_ready             (evt_ready),
      .evt_drop              (evt_drop),
      .time_all_tod          (time_all_tod),
      .time_all_cycle        (time_all_cycle),
      .risk_ord_push         (risk_ord_push),
      .risk_ord_kill         (risk_ord_kill),
      .arb_all_verdict       (arb_all_verdict),
      .s_axis_host_tdata     (s_axis_host_tdata),
      .s_axis_host_tkeep     (s_axis_host_tkeep),
      .s_axis_host_tlast     (s_axis_host_tlast),
      .s_axis_host_tuser     (s_axis_host_tuser),
      .s_axis_host_tvalid    (s_axis_host_tvalid),
      .s_axis_host_tready    (s_axis_host_tready),
      .ord_txd               (ord_txd),
      .ord_txc               (ord_txc),
      .ord_all_queue         (ord_all_queue),
      .ord_risk_done         (ord_risk_done),
      .ord_risk_free         (ord_risk_free),
      .ord_lane_halt_valid   (ord_lane_halt_valid),
      .ord_lane_halt_pair    (ord_lane_halt_pair),
      .ord_time_sample_valid (ord_time_sample_valid),
      .ord_time_sample_cycles(ord_time_sample_cycles),
      .ord_time_stat         (ord_time_stat)
  );

  // Test cases
  logic [31:0] session_words[SESSIONS*18];
  logic [31:0] body_words[MAX_BODIES*17];
  logic [63:0] host_beats[HOST_WORDS];
  logic [31:0] config_words[2];
  int unsigned num_bodies;
  int unsigned host_first[$];

  string test_name;
  string out_base;
  int unsigned errors;
  int capture_fd;
  int expect_fd;

  task automatic fail(input string message);
    errors++;
    $display("FAIL %s at cycle %0d", message, cycle);
  endtask

  // Host register access
  task automatic host_access(input logic write, input logic [15:0] addr, input logic [31:0] wdata,
                             output logic [31:0] rdata, output logic error);
    int unsigned waited;
    @(negedge clk);
    host_req.valid = 1'b1;
    host_req.write = write;
    host_req.addr = addr;
    host_req.wdata = wdata;
    waited = 0;
    do begin
      @(posedge clk);
      #0.1;
      waited++;
      if (waited > 1000) begin
        fail("host access not answered");
        break;
      end
    end while (!host_rsp.ready);
    rdata = host_rsp.rdata;
    error = host_rsp.error;
    @(posedge clk);
    #0.1;
    host_req = '0;
  endtask

  task automatic host_write(input logic [15:0] addr, input logic [31:0] wdata);
    logic [31:0] rdata;
    logic error;
    host_access(1'b1, addr, wdata, rdata, error);
    if (error) fail($sformatf("host write %h answered with an error", addr));
  endtask

  task automatic host_read(input logic [15:0] addr, output logic [31:0] rdata);
    logic error;
    host_access(1'b0, addr, '0, rdata, error);
    if (error) fail($sformatf("host read %h answered with an error", addr));
  endtask

  task automatic load_session(input int unsigned s, input logic counters = 1'b1);
    for (int w = 0; w < 14; w++) host_write(REG_HEADER_STAGE + 16'(4 * w), session_words[18*s+w]);
    host_write(REG_PATCH_SIDE, session_words[18*s+14]);
    host_write(REG_PATCH_FIELDS, session_words[18*s+15]);
    host_write(REG_HEADER_COMMIT, 32'(s));
    if (counters) begin
      host_write(REG_SESSION + 16'(32 * s), session_words[18*s+16]);
      host_write(REG_SESSION + 16'(32 * s) + 16'h4, session_words[18*s+17]);
    end
  endtask

  task automatic load_body(input int unsigned index);
    for (int w = 0; w < 16; w++) host_write(REG_BODY_STAGE + 16'(4 * w), body_words[17*index+1+w]);
    host_write(REG_BODY_COMMIT, body_words[17*index]);
  endtask

  task automatic load_config();
    for (int s = 0; s < SESSIONS; s++) load_session(s);
    for (int b = 0; b < num_bodies - 1; b++) load_body(b);
    host_write(REG_ORDER_ID, config_words[1]);
  endtask

  function automatic int unsigned instrument_of(input int unsigned index);
    return body_words[17*index];
  endfunction

  // Orders and what the checker should see of them
  typedef struct {
    int unsigned session;
    int unsigned instrument;
    int qty;
    int unsigned price;
    string outcome;
    string versions;
  } expect_t;

  // Orders are expected in the order they start, so each waits in pending until its start
  expect_t expected[$];
  expect_t pending[$];
  int unsigned next_stamp;

  function automatic tbt_emask_t id_mask(input logic [EPOCH_W-1:0] epoch);
    return tbt_emask_t'(1) << epoch;
  endfunction

  // An order of one frame depends on that frame's id, and is the last leg of its action
  function automatic tbt_order_entry_t make_entry(
      input int unsigned body, input int unsigned session, input int qty, input int unsigned price,
      input logic [EPOCH_W-1:0] epoch, input logic verify, input int unsigned pair);
    tbt_order_entry_t entry;
    entry = '0;
    entry.valid = 1'b1;
    entry.verify = verify;
    entry.last_leg = 1'b1;
    entry.dep = id_mask(epoch);
    entry.instrument = INST_W'(instrument_of(body));
    entry.qty = qty;
    entry.price = price;
    entry.pair = PAIR_W'(pair);
    entry.session = SESSION_W'(session);
    entry.epoch = epoch;
    entry.stamp = time_all_cycle;
    return entry;
  endfunction

  function automatic int add_expect(input tbt_order_entry_t entry, input string outcome,
                                    input string versions = "0");
    expect_t item;
    item.session = entry.session;
    item.instrument = entry.instrument;
    item.qty = entry.qty;
    item.price = entry.price;
    item.outcome = outcome;
    item.versions = versions;
    pending.push_back(item);
    return pending.size() - 1;
  endfunction

  always @(posedge clk) begin
    if (rst_n && dut.u_build.start_order) begin
      tbt_order_next_t next;
      int found;
      next = dut.u_queue.queue_build_next;
      found = -1;
      foreach (pending[i]) begin
        if (found < 0 && pending[i].session == next.session
            && pending[i].instrument == next.instrument && pending[i].qty == next.qty
            && pending[i].price == next.price) begin
          found = i;
        end
      end
      if (found >= 0) begin
        expected.push_back(pending[found]);
        pending.delete(found);
      end
    end
  end

  // Pushes in one cycle; returns the push cycle
  task automatic push_orders(input tbt_order_entry_t entries[$], output int unsigned push_cycle);
    @(negedge clk);
    risk_ord_push = '0;
    // Stamped as if the deciding price had been on the feed port PUSH_CYCLE cycles ago
    foreach (entries[i]) begin
      risk_ord_push[i] = entries[i];
      risk_ord_push[i].stamp = time_all_cycle - STAMP_W'(PUSH_CYCLE - int'(entries[i].early));
    end
    push_cycle = cycle;
    @(negedge clk);
    risk_ord_push = '0;
  endtask

  task automatic push_one(input tbt_order_entry_t entry, output int unsigned push_cycle);
    tbt_order_entry_t entries[$];
    entries.push_back(entry);
    push_orders(entries, push_cycle);
  endtask

  function automatic tbt_verdict_t verdict_of(input logic [EPOCH_W-1:0] epoch, input logic good);
    tbt_verdict_t result;
    result.good = good ? id_mask(epoch) : '0;
    result.bad  = good ? '0 : id_mask(epoch);
    return result;
  endfunction

  task automatic verdict(input logic [EPOCH_W-1:0] epoch, input logic good);
    @(negedge clk);
    arb_all_verdict = verdict_of(epoch, good);
    @(negedge clk);
    arb_all_verdict = '0;
  endtask

  // Port monitor
  byte unsigned frame_bytes[$];
  logic in_frame;
  int unsigned gap_lanes;
  int unsigned starts[$];
  logic [TIME_W-1:0] start_tods[$];
  int unsigned ends[$];
  int unsigned aborts[$];
  int unsigned frames_good;
  int unsigned frames_aborted;
  logic after_reset;

  task automatic write_frame(input string status);
    string line;
    $fwrite(capture_fd, "%s ", status);
    foreach (frame_bytes[i]) $fwrite(capture_fd, "%02x", frame_bytes[i]);
    $fwrite(capture_fd, "\n");
    frame_bytes.delete();
  endtask

  always @(negedge clk) begin
    if (!rst_n) begin
      if (in_frame) begin
        write_frame("aborted");
        frames_aborted++;
        aborts.push_back(cycle);
      end
      in_frame  = 1'b0;
      gap_lanes = 100;
      if (after_reset && cycle > 2 && (ord_txd != {8{XGMII_ERROR}} || ord_txc != 8'hFF)) begin
        fail("order port not sending error words in reset");
      end
      after_reset = 1'b1;
    end else if (after_reset && ord_txc == 8'hFF && ord_txd == {8{XGMII_ERROR}}) begin
      // The reset value stays until the first edge after reset
    end else begin
      after_reset = 1'b0;
      for (int lane = 0; lane < 8; lane++) begin
        logic control;
        byte unsigned value;
        control = ord_txc[lane];
        value   = ord_txd[8*lane+:8];
        if (!in_frame) begin
          if (control && value == XGMII_START) begin
            if (lane != 0) fail("start outside lane 0");
            if (ord_txd[63:8] != {ETH_SFD, {6{ETH_PREAMBLE}}} || ord_txc != 8'h01)
              fail("bad preamble");
            if (gap_lanes < 12) fail($sformatf("inter-packet gap of %0d bytes", gap_lanes));
            in_frame = 1'b1;
            starts.push_back(cycle);
            start_tods.push_back(time_all_tod);
            break;
          end else if (control && (value == XGMII_IDLE || value == XGMII_TERM)) begin
            gap_lanes++;
          end else begin
            fail($sformatf("unexpected byte %02x control %0d between frames", value, control));
          end
        end else if (!control) begin
          frame_bytes.push_back(value);
        end else if (value == XGMII_TERM) begin
          write_frame("good");
          frames_good++;
          ends.push_back(cycle);
          in_frame  = 1'b0;
          gap_lanes = 1;
        end else if (value == XGMII_ERROR) begin
          write_frame("aborted");
          frames_aborted++;
          aborts.push_back(cycle);
          in_frame  = 1'b0;
          gap_lanes = 0;
        end else begin
          fail($sformatf("unexpected control %02x in a frame", value));
        end
      end
    end
  end

  // Port words while port_log is set
  logic port_log;
  logic [71:0] port_words[$];

  always @(negedge clk) begin
    if (rst_n && port_log) port_words.push_back({ord_txc, ord_txd});
  end

  // Store rows written with an injected parity fault, and the cycle of each write
  int unsigned inject_rows[$];
  int unsigned inject_cycles[$];

  always @(posedge clk) begin
    if (rst_n && dut.u_store.store_host_row_written && dut.u_host.host_store_inject) begin
      inject_rows.push_back(dut.u_store.pending_q.row);
      inject_cycles.push_back(cycle);
    end
  end

  // Completions, halts, samples and events
  tbt_order_done_t dones[$];
  int unsigned done_cycles[$];
  int unsigned halts[$];
  int unsigned samples[$];
  tbt_event_t events[$];
  logic evt_backpressure;
  logic evt_hold;
  logic evt_lossy;
  int unsigned drop_counts[$];

  // Error pulses for time and statistics, counted from the last reset
  int unsigned stat_aborted;
  int unsigned stat_unverified;
  int unsigned stat_parity;

  always @(negedge clk) begin
    if (!rst_n) begin
      stat_aborted = 0;
      stat_unverified = 0;
      stat_parity = 0;
    end else begin
      stat_aborted += ord_time_stat.aborted;
      stat_unverified += ord_time_stat.unverified;
      stat_parity += ord_time_stat.parity;
    end
  end

  // Each error pulse matches the unit's own counter
  task automatic check_stat_pulses();
    logic [31:0] value;
    host_read(REG_ORDERS_ABORTED, value);
    if (value != stat_aborted) fail($sformatf("%0d abort pulses, ORDERS_ABORTED %0d", stat_aborted, value));
    host_read(REG_UNVERIFIED_SENDS, value);
    if (value != stat_unverified) begin
      fail($sformatf("%0d unverified pulses, UNVERIFIED_SENDS %0d", stat_unverified, value));
    end
    host_read(REG_PARITY_ERRORS, value);
    if (value != stat_parity) fail($sformatf("%0d parity pulses, PARITY_ERRORS %0d", stat_parity, value));
  endtask

  always @(negedge clk) begin
    if (rst_n) begin
      if (ord_risk_done.valid) begin
        dones.push_back(ord_risk_done);
        done_cycles.push_back(cycle);
      end
      if (ord_lane_halt_valid) halts.push_back(ord_lane_halt_pair);
      if (ord_time_sample_valid) samples.push_back(ord_time_sample_cycles);
      if (evt_drop != '0) begin
        if (evt_lossy) drop_counts.push_back(evt_drop);
        else fail("event dropped");
      end
      evt_ready = evt_hold ? 1'b0 : evt_backpressure ? ($urandom_range(0, 3) == 0) : 1'b1;
      if (evt_valid && evt_ready) events.push_back(evt);
    end
  end

  function automatic int count_events(input tbt_evt_code_e code);
    int count;
    count = 0;
    foreach (events[i]) if (events[i].code == code) count++;
    return count;
  endfunction

  // Host frames
  task automatic send_host_frame(input int unsigned index, input logic gaps);
    logic [63:0] head;
    int unsigned length;
    int unsigned beats;
    int unsigned position;
    position = host_first[index];
    head = host_beats[position];
    length = head[15:0];
    beats = (length + 7) / 8;
    for (int b = 0; b < beats; b++) begin
      @(negedge clk);
      while (gaps && $urandom_range(
          0, 2
      ) == 0) begin
        s_axis_host_tvalid = 1'b0;
        @(negedge clk);
      end
      s_axis_host_tvalid = 1'b1;
      s_axis_host_tdata = host_beats[position+1+b];
      s_axis_host_tlast = b == beats - 1;
      s_axis_host_tuser = head[50:48];
      s_axis_host_tkeep = (b == beats - 1 && length % 8 != 0) ? 8'((1 << (length % 8)) - 1) : 8'hFF;
      do @(posedge clk); while (!s_axis_host_tready);
    end
    @(negedge clk);
    s_axis_host_tvalid = 1'b0;
    s_axis_host_tlast  = 1'b0;
  endtask

  task automatic expect_host(input int unsigned index, input string outcome);
    $fwrite(expect_fd, "host %0d %s\n", index, outcome);
  endtask

  task automatic flush_expect();
    foreach (pending[i]) expected.push_back(pending[i]);
    pending.delete();
    foreach (expected[i]) begin
      $fwrite(expect_fd, "order %0d %0d %0d %0d %s %s\n", expected[i].session,
              expected[i].instrument, expected[i].qty, expected[i].price, expected[i].outcome,
              expected[i].versions);
    end
    expected.delete();
  endtask

  task automatic wait_idle(input int unsigned limit = 5000);
    int unsigned waited;
    waited = 0;
    while ((ord_risk_free != ($bits(
        ord_risk_free
    ))'(ORDER_QUEUE_DEPTH)) || in_frame || dut.u_store.desc_count_q != 0 ||
        dut.u_build.busy_q) begin
      @(negedge clk);
      waited++;
      if (waited > limit) begin
        fail("order port did not go idle");
        break;
      end
    end
    repeat (4) @(negedge clk);
  endtask

  task automatic wait_start(input int unsigned count_before, output int unsigned start_cycle);
    int unsigned waited;
    waited = 0;
    while (starts.size() <= count_before && waited < 2000) begin
      @(negedge clk);
      waited++;
    end
    start_cycle = starts.size() > count_before ? starts[count_before] : 0;
    if (waited >= 2000) fail("no frame started");
  endtask

  function automatic int random_qty();
    int qty;
    qty = int'($urandom_range(1, 100000));
    return $urandom_range(0, 1) ? -qty : qty;
  endfunction

  `include "tb_order_tx_tests.svh"

  // Watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "FAIL watchdog: test %s hung", test_name);
  end

  initial begin
    int rc;
    string tag;
    string sim;
    int unsigned number;

    host_req = '0;
    risk_ord_push = '0;
    risk_ord_kill = 1'b0;
    arb_all_verdict = '0;
    s_axis_host_tvalid = 1'b0;
    s_axis_host_tlast = 1'b0;
    s_axis_host_tdata = '0;
    s_axis_host_tkeep = '0;
    s_axis_host_tuser = '0;
    evt_ready = 1'b1;
    evt_backpressure = 1'b0;
    evt_hold = 1'b0;
    evt_lossy = 1'b0;
    port_log = 1'b0;
    cycle = 0;
    time_all_cycle = '0;
    time_all_tod = '0;
    errors = 0;
    in_frame = 1'b0;
    gap_lanes = 100;
    next_stamp = 0;

    if (!$value$plusargs("test=%s", test_name)) test_name = "idle_latency";
`ifdef VERILATOR
    sim = "verilator";
`else
    sim = "sim";
`endif
    tag = $sformatf("%08x", $urandom());
    out_base = $sformatf("build/order_tx_runs/%s_%s_%s", test_name, sim, tag);
    void'($system("mkdir -p build/order_tx_runs"));
    capture_fd = $fopen({out_base, ".capture"}, "w");
    expect_fd  = $fopen({out_base, ".expect"}, "w");
    if (capture_fd == 0 || expect_fd == 0) $fatal(1, "FAIL cannot open %s", out_base);

    $readmemh("dv/tests/cases/order_tx/sessions.memh", session_words);
    $readmemh("dv/tests/cases/order_tx/bodies.memh", body_words);
    $readmemh("dv/tests/cases/order_tx/host_frames.memh", host_beats);
    $readmemh("dv/tests/cases/order_tx/config.memh", config_words);
    num_bodies = config_words[0];
    number = 0;
    while (host_beats[number] != '0) begin
      host_first.push_back(number);
      number += 1 + (int'(host_beats[number][15:0]) + 7) / 8;
    end

    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    #0.5 rst_n = 1'b1;
    load_config();

    run_test(test_name);

    repeat (50) @(negedge clk);
    check_stat_pulses();
    flush_expect();
    $fclose(capture_fd);
    $fclose(expect_fd);

    rc = $system(
        $sformatf(
            {
              "python3 dv/unit/order_tx/check_capture.py --cases dv/tests/cases/order_tx",
              " --capture %s.capture --expect %s.expect --pcap %s"
            },
            out_base,
            out_base,
            out_base
        )
    );
    if (rc != 0) fail($sformatf("capture check exit %0d (files %s.*)", rc, out_base));

    if (errors == 0) begin
      $display("PASS %s: %0d frames, %0d aborted", test_name, frames_good, frames_aborted);
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "FAIL %s: %0d errors", test_name, errors);
    end
  end

endmodule
