// Unit testbench of tbt_ctrl; +test=NAME picks the sequence
module tb_ctrl #(
    parameter int unsigned EVT_OVERFLOW_W = 32
);

  import tbt_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned ACCESS_TIMEOUT = 2000;
  localparam int unsigned EVT_CAPACITY = 64;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // Control window
  localparam logic [15:0] CTRL_ID = 16'h0000;
  localparam logic [15:0] CTRL_VERSION = 16'h0004;
  localparam logic [15:0] CTRL_SIZES0 = 16'h0008;
  localparam logic [15:0] CTRL_SIZES1 = 16'h000C;
  localparam logic [15:0] CTRL_SCRATCH = 16'h0010;
  localparam logic [15:0] CTRL_IRQ_STATUS = 16'h0020;
  localparam logic [15:0] CTRL_IRQ_ENABLE = 16'h0024;
  localparam logic [15:0] CTRL_EVT_OVERFLOW = 16'h0028;
  localparam logic [15:0] CTRL_EVT_LEVEL = 16'h002C;
  localparam logic [15:0] CTRL_EVT_CTRL = 16'h0030;

  // Stub answers: offsets that a stub refuses
  localparam logic [15:0] STUB_ERROR_OFFSET = 16'hEEE0;
  localparam logic [15:0] LANE_ERROR_OFFSET = 16'h7FF0;
  localparam int unsigned LANE_ERROR_LANE = 2;

  logic                                 clk;
  logic                                 rst_n;
  logic                                 s_axil_awvalid;
  logic                                 s_axil_awready;
  logic           [    AXIL_ADDR_W-1:0] s_axil_awaddr;
  logic           [                2:0] s_axil_awprot;
  logic                                 s_axil_wvalid;
  logic                                 s_axil_wready;
  logic           [               31:0] s_axil_wdata;
  logic           [                3:0] s_axil_wstrb;
  logic                                 s_axil_bvalid;
  logic                                 s_axil_bready;
  logic           [                1:0] s_axil_bresp;
  logic                                 s_axil_arvalid;
  logic                                 s_axil_arready;
  logic           [    AXIL_ADDR_W-1:0] s_axil_araddr;
  logic           [                2:0] s_axil_arprot;
  logic                                 s_axil_rvalid;
  logic                                 s_axil_rready;
  logic           [               31:0] s_axil_rdata;
  logic           [                1:0] s_axil_rresp;
  tbt_host_req_t  [               15:0] ctrl_unit_req;
  tbt_host_rsp_t  [               15:0] unit_ctrl_rsp;
  tbt_host_req_t  [      NUM_LANES-1:0] ctrl_lane_req;
  tbt_host_rsp_t  [      NUM_LANES-1:0] lane_ctrl_rsp;
  tbt_event_t     [NUM_EVT_SOURCES-1:0] unit_ctrl_evt;
  logic           [NUM_EVT_SOURCES-1:0] unit_ctrl_evt_valid;
  logic           [NUM_EVT_SOURCES-1:0] ctrl_unit_evt_ready;
  tbt_unit_drop_t [NUM_EVT_SOURCES-1:0] unit_ctrl_evt_drop;
  logic           [ EVT_DROP_SUM_W-1:0] ctrl_time_evt_drop;
  logic           [         TIME_W-1:0] time_all_tod;
  logic           [               63:0] m_axis_evt_tdata;
  logic                                 m_axis_evt_tvalid;
  logic                                 m_axis_evt_tready;
  logic                                 m_axis_evt_tlast;
  logic                                 irq;

  longint                               cycle = 0;
  int                                   errors;
  int                                   checks;
  string                                test_name;

  initial begin
    clk = 1'b0;
    forever #1.28ns clk = !clk;
  end

  tbt_ctrl #(
      .EVT_OVERFLOW_W(EVT_OVERFLOW_W)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_axil_awvalid     (s_axil_awvalid),
      .s_axil_awready     (s_axil_awready),
      .s_axil_awaddr      (s_axil_awaddr),
      .s_axil_awprot      (s_axil_awprot),
      .s_axil_wvalid      (s_axil_wvalid),
      .s_axil_wready      (s_axil_wready),
      .s_axil_wdata       (s_axil_wdata),
      .s_axil_wstrb       (s_axil_wstrb),
      .s_axil_bvalid      (s_axil_bvalid),
      .s_axil_bready      (s_axil_bready),
      .s_axil_bresp       (s_axil_bresp),
      .s_axil_arvalid     (s_axil_arvalid),
      .s_axil_arready     (s_axil_arready),
      .s_axil_araddr      (s_axil_araddr),
      .s_axil_arprot      (s_axil_arprot),
      .s_axil_rvalid      (s_axil_rvalid),
      .s_axil_rready      (s_axil_rready),
      .s_axil_rdata       (s_axil_rdata),
      .s_axil_rresp       (s_axil_rresp),
      .ctrl_unit_req      (ctrl_unit_req),
      .unit_ctrl_rsp      (unit_ctrl_rsp),
      .ctrl_lane_req      (ctrl_lane_req),
      .lane_ctrl_rsp      (lane_ctrl_rsp),
      .unit_ctrl_evt      (unit_ctrl_evt),
      .unit_ctrl_evt_valid(unit_ctrl_evt_valid),
      .ctrl_unit_evt_ready(ctrl_unit_evt_ready),
      .unit_ctrl_evt_drop (unit_ctrl_evt_drop),
      .ctrl_time_evt_drop (ctrl_time_evt_drop),
      .time_all_tod       (time_all_tod),
      .m_axis_evt_tdata   (m_axis_evt_tdata),
      .m_axis_evt_tvalid  (m_axis_evt_tvalid),
      .m_axis_evt_tready  (m_axis_evt_tready),
      .m_axis_evt_tlast   (m_axis_evt_tlast),
      .irq                (irq)
  );

  task automatic fail(input string what);
    errors++;
    $display("FAIL %s: %s (cycle %0d)", test_name, what, cycle);
  endtask

  task automatic expect_eq(input string what, input logic [63:0] seen, input logic [63:0] want);
    checks++;
    if (seen !== want) fail($sformatf("%s is 0x%0h, expected 0x%0h", what, seen, want));
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  // Cycle count and a time of day that the testbench owns
  always @(posedge clk) begin
    cycle <= cycle + 1;
    time_all_tod <= time_all_tod + 64'd3 + 64'(cycle[0]);
  end

  // ---------------------------------------------------------------------------
  // Unit stubs

  // Where the access in flight must go
  bit                            expect_valid;
  logic          [          3:0] expect_window;
  logic          [         15:0] expect_offset;
  bit                            expect_write;
  logic          [         31:0] expect_wdata;
  logic          [NUM_LANES-1:0] expect_lanes;
  int                            served_units;
  int                            served_lanes         [NUM_LANES];
  int                            stub_max_delay = 6;
  int                            unit_hold            [       16];
  int                            lane_hold = 0;
  bit                            check_routing = 1'b1;

  logic          [         31:0] unit_mem             [       16] [logic [15:0]];

  // Each stub drives its own element, so the answers are kept unpacked
  tbt_host_rsp_t                 unit_answer          [       16];
  tbt_host_rsp_t                 lane_answer          [NUM_LANES];

  always_comb begin
    for (int window = 0; window < 16; window++) unit_ctrl_rsp[window] = unit_answer[window];
    for (int lane = 0; lane < NUM_LANES; lane++) lane_ctrl_rsp[lane] = lane_answer[lane];
  end
  logic [31:0] lane_mem[NUM_LANES][logic [15:0]];

  function automatic logic [31:0] unit_value(int window, logic [15:0] offset);
    if (unit_mem[window].exists(offset)) return unit_mem[window][offset];
    return {4'(window), 12'hA5C, offset};
  endfunction

  function automatic logic [31:0] lane_value(int lane, logic [15:0] offset);
    if (lane_mem[lane].exists(offset)) return lane_mem[lane][offset];
    return {4'h6, 2'(lane), 10'h35C, offset};
  endfunction

  function automatic logic [3:0] window_of(logic [AXIL_ADDR_W-1:0] addr);
    return addr[19:16];
  endfunction

  function automatic bit unit_window(logic [3:0] window);
    return window != WIN_CTRL && window != WIN_LANE && window <= WIN_TIME;
  endfunction

  // Stub for one unit: answers after a random delay and checks that the request holds
  task automatic unit_stub(input int window);
    tbt_host_req_t held;
    int delay;
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        unit_answer[window] <= '0;
        continue;
      end
      if (unit_answer[window].ready) begin
        unit_answer[window] <= '0;
        continue;
      end
      if (!ctrl_unit_req[window].valid) continue;
      held = ctrl_unit_req[window];
      if (!check_routing) begin
      end else if (!expect_valid || expect_window != 4'(window) || expect_window == WIN_LANE) begin
        fail($sformatf("request on window %0d, none expected there", window));
      end else begin
        checks++;
        if (held.addr !== expect_offset || held.write !== expect_write
            || (expect_write && held.wdata !== expect_wdata)) begin
          fail($sformatf(
               "window %0d request %h, expected offset %h write %0b data %h",
               window,
               held,
               expect_offset,
               expect_write,
               expect_wdata
               ));
        end
      end
      served_units++;
      delay = (unit_hold[window] > 0) ? unit_hold[window] : $urandom_range(stub_max_delay, 0);
      repeat (delay) begin
        @(posedge clk);
        if (!rst_n) break;
        if (ctrl_unit_req[window] !== held) fail($sformatf("window %0d request changed", window));
      end
      if (!rst_n) continue;
      unit_answer[window].ready <= 1'b1;
      unit_answer[window].error <= (held.addr == STUB_ERROR_OFFSET);
      unit_answer[window].rdata <= held.write ? $urandom() : unit_value(window, held.addr);
      if (held.write && held.addr != STUB_ERROR_OFFSET) unit_mem[window][held.addr] = held.wdata;
    end
  endtask

  task automatic lane_stub(input int lane);
    tbt_host_req_t held;
    int delay;
    bit refuse;
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        lane_answer[lane] <= '0;
        continue;
      end
      if (lane_answer[lane].ready) begin
        lane_answer[lane] <= '0;
        continue;
      end
      if (!ctrl_lane_req[lane].valid) continue;
      held = ctrl_lane_req[lane];
      if (!check_routing) begin
      end else if (!expect_valid || expect_window != WIN_LANE || !expect_lanes[lane]) begin
        fail($sformatf("request on lane %0d, none expected there", lane));
      end else begin
        checks++;
        if (held.addr !== expect_offset || held.write !== expect_write
            || (expect_write && held.wdata !== expect_wdata)) begin
          fail($sformatf(
               "lane %0d request %h, expected offset %h write %0b data %h",
               lane,
               held,
               expect_offset,
               expect_write,
               expect_wdata
               ));
        end
      end
      served_lanes[lane]++;
      delay = (lane_hold > 0) ? lane_hold : $urandom_range(stub_max_delay, 0);
      repeat (delay) begin
        @(posedge clk);
        if (!rst_n) break;
        if (ctrl_lane_req[lane] !== held) fail($sformatf("lane %0d request changed", lane));
      end
      if (!rst_n) continue;
      refuse = held.addr == LANE_ERROR_OFFSET && lane == LANE_ERROR_LANE;
      lane_answer[lane].ready <= 1'b1;
      lane_answer[lane].error <= refuse;
      lane_answer[lane].rdata <= held.write ? $urandom() : lane_value(lane, held.addr);
      if (held.write && !refuse) lane_mem[lane][held.addr] = held.wdata;
    end
  endtask

  // ---------------------------------------------------------------------------
  // AXI4-Lite master

  int response_delay_max = 3;
  int offer_delay_max = 2;

  // Accepted accesses in order, for the alternation test
  bit accepted_write[$];
  bit accepted_contended[$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (s_axil_awvalid && s_axil_awready) begin
        accepted_write.push_back(1'b1);
        accepted_contended.push_back(s_axil_arvalid);
      end
      if (s_axil_arvalid && s_axil_arready) begin
        accepted_write.push_back(1'b0);
        accepted_contended.push_back(s_axil_awvalid && s_axil_wvalid);
      end
    end
  end

  function automatic void set_expect(input logic [AXIL_ADDR_W-1:0] addr, input bit write,
                                     input logic [31:0] data);
    logic [15:0] offset;
    offset = {addr[15:2], 2'b00};
    expect_window = window_of(addr);
    expect_offset = offset;
    expect_write = write;
    expect_wdata = data;
    expect_lanes = '0;
    if (expect_window == WIN_LANE) begin
      if (offset >= 16'h4000) expect_lanes = write ? '1 : NUM_LANES'(1);
      else expect_lanes[offset[7:6]] = 1'b1;
    end
    expect_valid = 1'b1;
  endfunction

  task automatic axi_write(input logic [AXIL_ADDR_W-1:0] addr, input logic [31:0] data,
                           input logic [3:0] strb, output logic [1:0] resp);
    int waited;
    int w_waited;
    int aw_delay;
    int w_delay;
    if (check_routing) set_expect(addr, 1'b1, data);
    aw_delay = $urandom_range(offer_delay_max, 0);
    w_delay  = $urandom_range(offer_delay_max, 0);
    fork
      begin
        repeat (aw_delay) @(posedge clk);
        s_axil_awaddr  <= addr;
        s_axil_awprot  <= 3'($urandom());
        s_axil_awvalid <= 1'b1;
        waited = 0;
        do begin
          @(posedge clk);
          waited++;
        end while (!s_axil_awready && waited < ACCESS_TIMEOUT);
        s_axil_awvalid <= 1'b0;
      end
      begin
        repeat (w_delay) @(posedge clk);
        s_axil_wdata  <= data;
        s_axil_wstrb  <= strb;
        s_axil_wvalid <= 1'b1;
        w_waited = 0;
        do begin
          @(posedge clk);
          w_waited++;
        end while (!s_axil_wready && w_waited < ACCESS_TIMEOUT);
        s_axil_wvalid <= 1'b0;
      end
    join
    if (waited >= ACCESS_TIMEOUT || w_waited >= ACCESS_TIMEOUT) begin
      fail($sformatf("write 0x%05h not accepted", addr));
    end
    repeat ($urandom_range(response_delay_max, 0)) @(posedge clk);
    s_axil_bready <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!s_axil_bvalid && waited < ACCESS_TIMEOUT);
    resp = s_axil_bresp;
    s_axil_bready <= 1'b0;
    if (waited >= ACCESS_TIMEOUT) fail($sformatf("write 0x%05h not answered", addr));
    expect_valid = 1'b0;
  endtask

  task automatic axi_read(input logic [AXIL_ADDR_W-1:0] addr, output logic [31:0] data,
                          output logic [1:0] resp);
    int waited;
    if (check_routing) set_expect(addr, 1'b0, '0);
    repeat ($urandom_range(offer_delay_max, 0)) @(posedge clk);
    s_axil_araddr  <= addr;
    s_axil_arprot  <= 3'($urandom());
    s_axil_arvalid <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!s_axil_arready && waited < ACCESS_TIMEOUT);
    s_axil_arvalid <= 1'b0;
    if (waited >= ACCESS_TIMEOUT) fail($sformatf("read 0x%05h not accepted", addr));
    repeat ($urandom_range(response_delay_max, 0)) @(posedge clk);
    s_axil_rready <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!s_axil_rvalid && waited < ACCESS_TIMEOUT);
    data = s_axil_rdata;
    resp = s_axil_rresp;
    s_axil_rready <= 1'b0;
    if (waited >= ACCESS_TIMEOUT) fail($sformatf("read 0x%05h not answered", addr));
    expect_valid = 1'b0;
  endtask

  task automatic write_ok(input logic [AXIL_ADDR_W-1:0] addr, input logic [31:0] data);
    logic [1:0] resp;
    axi_write(addr, data, 4'hF, resp);
    expect_eq($sformatf("bresp of write 0x%05h", addr), 64'(resp), 64'(RESP_OKAY));
  endtask

  task automatic read_check(input logic [AXIL_ADDR_W-1:0] addr, input logic [31:0] want);
    logic [31:0] data;
    logic [ 1:0] resp;
    axi_read(addr, data, resp);
    expect_eq($sformatf("rresp of read 0x%05h", addr), 64'(resp), 64'(RESP_OKAY));
    expect_eq($sformatf("read 0x%05h", addr), 64'(data), 64'(want));
  endtask

  task automatic read_value(input logic [AXIL_ADDR_W-1:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    axi_read(addr, data, resp);
    expect_eq($sformatf("rresp of read 0x%05h", addr), 64'(resp), 64'(RESP_OKAY));
  endtask

  task automatic expect_slverr_write(input logic [AXIL_ADDR_W-1:0] addr, input logic [3:0] strb);
    logic [1:0] resp;
    axi_write(addr, $urandom(), strb, resp);
    expect_eq($sformatf("bresp of write 0x%05h strb %h", addr, strb), 64'(resp), 64'(RESP_SLVERR));
  endtask

  task automatic expect_slverr_read(input logic [AXIL_ADDR_W-1:0] addr);
    logic [31:0] data;
    logic [ 1:0] resp;
    axi_read(addr, data, resp);
    expect_eq($sformatf("rresp of read 0x%05h", addr), 64'(resp), 64'(RESP_SLVERR));
  endtask

  function automatic logic [AXIL_ADDR_W-1:0] address(input logic [3:0] window,
                                                     input logic [15:0] offset);
    return {window, offset};
  endfunction

  // ---------------------------------------------------------------------------
  // Event sources and the event stream

  typedef struct packed {
    tbt_event_t  event_record;
    logic [63:0] tod;
  } taken_t;

  tbt_event_t        source_queue             [NUM_EVT_SOURCES] [$];
  taken_t            taken                    [              $];
  int                takes;
  int                unit_drops;
  int                drops_reported;
  int                records_out;
  int                last_grant;
  bit                check_round_robin = 1'b1;
  int                tready_percent = 100;
  logic       [63:0] beats                    [              4];
  int                beat_index;

  function automatic tbt_event_t random_event(input int source, input tbt_evt_code_e code);
    tbt_event_t event_record;
    event_record.code = code;
    if (source < EVT_SRC_LANE0) event_record.unit = tbt_unit_e'(source + 1);
    else if (source < EVT_SRC_RISK) event_record.unit = UNIT_LANE;
    else if (source == EVT_SRC_RISK) event_record.unit = UNIT_RISK;
    else event_record.unit = UNIT_ORDER;
    event_record.flags = 4'($urandom());
    event_record.id = 16'($urandom());
    event_record.aux = $urandom();
    event_record.data0 = {$urandom(), $urandom()};
    event_record.data1 = {$urandom(), $urandom()};
    return event_record;
  endfunction

  // Sources present their oldest event and hold it until taken
  always @(posedge clk) begin
    if (!rst_n) begin
      unit_ctrl_evt_valid <= '0;
    end else begin
      for (int source = 0; source < NUM_EVT_SOURCES; source++) begin
        if (unit_ctrl_evt_valid[source] && ctrl_unit_evt_ready[source]) begin
          void'(source_queue[source].pop_front());
        end
      end
      for (int source = 0; source < NUM_EVT_SOURCES; source++) begin
        unit_ctrl_evt_valid[source] <= source_queue[source].size() != 0;
        unit_ctrl_evt[source] <= source_queue[source].size() != 0 ? source_queue[source][0] :
            tbt_event_t'({$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()});
      end
    end
  end

  // Takes, round robin: the first requester after the last one taken
  always @(posedge clk) begin
    logic [NUM_EVT_SOURCES-1:0] granted;
    int want;
    if (!rst_n) begin
      last_grant = -1;
    end else begin
      granted = unit_ctrl_evt_valid & ctrl_unit_evt_ready;
      for (int source = 0; source < NUM_EVT_SOURCES; source++) begin
        unit_drops += unit_ctrl_evt_drop[source];
      end
      drops_reported += ctrl_time_evt_drop;
      if (!$onehot0(granted)) fail($sformatf("events taken from several sources %b", granted));
      want = -1;
      if (last_grant >= 0)
        for (int step = 1; step <= NUM_EVT_SOURCES; step++) begin
          int source;
          source = (last_grant + step) % NUM_EVT_SOURCES;
          if (want < 0 && unit_ctrl_evt_valid[source]) want = source;
        end
      if (check_round_robin && want >= 0) begin
        checks++;
        if (!granted[want]) begin
          fail(
              $sformatf(
              "sources %b waiting, took %b, expected source %0d", unit_ctrl_evt_valid, granted, want
              ));
        end
      end
      for (int source = 0; source < NUM_EVT_SOURCES; source++) begin
        if (granted[source]) begin
          taken_t record;
          record.event_record = unit_ctrl_evt[source];
          record.tod = time_all_tod;
          taken.push_back(record);
          takes++;
          last_grant = source;
        end
      end
    end
  end

  // Drop model: the queue level from takes and last beats, the drops of each cycle, and the
  // overflow count with its saturation and clear
  typedef tbt_unit_drop_t [NUM_EVT_SOURCES-1:0] drop_counts_t;

  int              model_level;
  int              model_drops_last;
  longint unsigned model_overflow;
  bit              model_saturated;
  int              drops_together;

  function automatic longint unsigned overflow_limit();
    return (longint'(1) << EVT_OVERFLOW_W) - 1;
  endfunction

  always @(posedge clk) begin
    int drops;
    int above_one;
    bit full_drop;
    bit clear;
    if (!rst_n) begin
      model_level = 0;
      model_drops_last = 0;
      model_overflow = 0;
    end else begin
      expect_eq("ctrl_time_evt_drop", 64'(ctrl_time_evt_drop), 64'(model_drops_last));

      full_drop = (unit_ctrl_evt_valid & ctrl_unit_evt_ready) != '0 && model_level == EVT_CAPACITY;
      drops = int'(full_drop);
      above_one = 0;
      for (int source = 0; source < NUM_EVT_SOURCES; source++) begin
        drops += unit_ctrl_evt_drop[source];
        if (unit_ctrl_evt_drop[source] > 1) above_one++;
      end
      if (full_drop && above_one >= 2) drops_together++;
      model_drops_last = drops;

      clear = s_axil_awvalid && s_axil_awready && s_axil_wvalid && s_axil_wready &&
          window_of(s_axil_awaddr) == WIN_CTRL && {s_axil_awaddr[15:2], 2'b00} == CTRL_EVT_CTRL &&
          s_axil_wstrb == 4'hF && s_axil_wdata[0];
      if (clear) model_overflow = 0;
      if (model_overflow + longint'(drops) >= overflow_limit())
        model_overflow = overflow_limit();
      else model_overflow += longint'(drops);
      if (model_overflow == overflow_limit()) model_saturated = 1'b1;

      if ((unit_ctrl_evt_valid & ctrl_unit_evt_ready) != '0 && !full_drop) model_level++;
      if (m_axis_evt_tvalid && m_axis_evt_tready && m_axis_evt_tlast) model_level--;
    end
  end

  // One drop from each source whose bit is set
  function automatic drop_counts_t one_each(input logic [NUM_EVT_SOURCES-1:0] sources);
    drop_counts_t counts;
    for (int source = 0; source < NUM_EVT_SOURCES; source++) begin
      counts[source] = tbt_unit_drop_t'(sources[source]);
    end
    return counts;
  endfunction

  // Records out, checked against the takes in order
  always @(posedge clk) begin
    if (!rst_n) begin
      beat_index = 0;
      m_axis_evt_tready <= 1'b0;
    end else begin
      if (m_axis_evt_tvalid && m_axis_evt_tready) begin
        beats[beat_index] = m_axis_evt_tdata;
        if (m_axis_evt_tlast !== (beat_index == 3)) fail("tlast not on the fourth beat");
        beat_index = (beat_index + 1) % 4;
        if (beat_index == 0) begin
          records_out++;
          if (taken.size() == 0) begin
            fail("record with no event taken");
          end else begin
            taken_t want;
            want = taken.pop_front();
            checks++;
            if (beats[0] !== want.event_record[191:128] || beats[1] !== want.event_record.data0
                || beats[2] !== want.event_record.data1 || beats[3] !== want.tod) begin
              fail($sformatf(
                   "record %h %h %h %h, expected %h %h %h %h",
                   beats[0],
                   beats[1],
                   beats[2],
                   beats[3],
                   want.event_record[191:128],
                   want.event_record.data0,
                   want.event_record.data1,
                   want.tod
                   ));
            end
          end
        end
      end
      m_axis_evt_tready <= ($urandom_range(99, 0) < tready_percent);
    end
  end

  task automatic wait_events_out(input int timeout);
    int waited;
    waited = 0;
    while (waited < timeout) begin
      bit busy;
      busy = taken.size() != 0 || m_axis_evt_tvalid;
      foreach (source_queue[source]) busy |= source_queue[source].size() != 0;
      if (!busy) break;
      @(posedge clk);
      waited++;
    end
    if (waited >= timeout) fail("events did not drain");
    wait_cycles(4);
  endtask

  // ---------------------------------------------------------------------------
  // Reset

  task automatic reset_dut(input int cycles);
    rst_n <= 1'b0;
    expect_valid = 1'b0;
    s_axil_awvalid <= 1'b0;
    s_axil_wvalid <= 1'b0;
    s_axil_arvalid <= 1'b0;
    s_axil_bready <= 1'b0;
    s_axil_rready <= 1'b0;
    unit_ctrl_evt_drop <= '0;
    foreach (source_queue[source]) source_queue[source].delete();
    taken.delete();
    wait_cycles(cycles);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Tests

  logic [3:0] unit_windows[$] = '{4'h1, 4'h2, 4'h3, 4'h4, 4'h5, 4'h7, 4'h8, 4'h9};

  task automatic test_windows(input int rounds);
    logic [31:0] data;
    logic [31:0] written[logic [19:0]];
    for (int round = 0; round < rounds; round++) begin
      logic [ 3:0] window;
      logic [15:0] offset;
      logic [19:0] addr;
      window = unit_windows[$urandom_range(unit_windows.size()-1, 0)];
      offset = 16'(4 * $urandom_range(16'h3FFF, 0));
      if (offset == STUB_ERROR_OFFSET) offset = 16'h0000;
      // Address bits [1:0] are not part of the offset
      addr = {window, offset[15:2], 2'($urandom())};
      if ($urandom_range(1, 0)) begin
        data = $urandom();
        write_ok(addr, data);
        written[{window, offset}] = data;
      end else if (written.exists({window, offset})) begin
        read_check(addr, written[{window, offset}]);
      end else begin
        read_check(addr, unit_value(window, offset));
      end
    end
    foreach (unit_windows[index]) begin
      read_check(address(unit_windows[index], 16'hFFFC), unit_value(unit_windows[index], 16'hFFFC));
      write_ok(address(unit_windows[index], 16'h0004), 32'hC0DE_0000 | index);
      read_check(address(unit_windows[index], 16'h0004), 32'hC0DE_0000 | index);
    end
    expect_eq("unit requests served", served_units, rounds + 3 * unit_windows.size());
  endtask

  task automatic test_lanes(input int rounds);
    int served_before[NUM_LANES];
    for (int round = 0; round < rounds; round++) begin
      int pair;
      logic [15:0] offset;
      logic [31:0] data;
      pair   = $urandom_range(NUM_PAIRS - 1, 0);
      offset = 16'(pair * 64 + 4 * $urandom_range(15, 0));
      foreach (served_before[lane]) served_before[lane] = served_lanes[lane];
      if ($urandom_range(1, 0)) begin
        data = $urandom();
        write_ok(address(WIN_LANE, offset), data);
        read_check(address(WIN_LANE, offset), data);
        expect_eq($sformatf("lane %0d services for pair %0d", pair % NUM_LANES, pair),
                  served_lanes[pair%NUM_LANES] - served_before[pair%NUM_LANES], 2);
      end else begin
        read_check(address(WIN_LANE, offset), lane_value(pair % NUM_LANES, offset));
        expect_eq($sformatf("lane %0d services for pair %0d", pair % NUM_LANES, pair),
                  served_lanes[pair%NUM_LANES] - served_before[pair%NUM_LANES], 1);
      end
    end

    // Common registers: written to every lane, read from lane 0
    for (int round = 0; round < rounds / 4; round++) begin
      logic [15:0] offset;
      logic [31:0] data;
      offset = 16'h4000 + 16'(4 * $urandom_range(16'h0FF0, 0));
      data   = $urandom();
      foreach (served_before[lane]) served_before[lane] = served_lanes[lane];
      write_ok(address(WIN_LANE, offset), data);
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        expect_eq($sformatf("lane %0d common value", lane), 64'(lane_value(lane, offset)),
                  64'(data));
        expect_eq($sformatf("lane %0d common write services", lane),
                  served_lanes[lane] - served_before[lane], 1);
        lane_mem[lane][offset] = data ^ 32'(lane);
      end
      read_check(address(WIN_LANE, offset), data);
    end
    expect_eq("unit requests during lane accesses", served_units, 0);
  endtask

  logic [15:0] missing_offsets[$] = '{16'h0014, 16'h0018, 16'h001C, 16'h0034, 16'h0100, 16'hFFFC};

  task automatic test_errors();
    logic [ 1:0] resp;
    logic [31:0] data;
    // Partial writes change nothing, in every window
    write_ok(address(WIN_CTRL, CTRL_SCRATCH), 32'h1234_5678);
    for (int strb = 0; strb < 15; strb++) begin
      check_routing = 1'b0;
      expect_slverr_write(address(WIN_CTRL, CTRL_SCRATCH), 4'(strb));
      check_routing = 1'b1;
    end
    read_check(address(WIN_CTRL, CTRL_SCRATCH), 32'h1234_5678);
    foreach (unit_windows[index]) begin
      int served;
      served = served_units;
      check_routing = 1'b0;
      expect_slverr_write(address(unit_windows[index], 16'h0100), 4'($urandom_range(14, 0)));
      check_routing = 1'b1;
      expect_eq("unit requests for a partial write", served_units - served, 0);
    end
    check_routing = 1'b0;
    expect_slverr_write(address(WIN_LANE, 16'h4000), 4'h7);
    expect_slverr_write(address(WIN_LANE, 16'h0040), 4'h0);
    check_routing = 1'b1;
    foreach (served_lanes[lane])
      expect_eq("lane requests for partial writes", served_lanes[lane], 0);

    // Windows that do not exist
    check_routing = 1'b0;
    for (int window = 4'hA; window <= 4'hF; window++) begin
      expect_slverr_read(address(4'(window), 16'(4 * $urandom_range(16'h3FFF, 0))));
      expect_slverr_write(address(4'(window), 16'(4 * $urandom_range(16'h3FFF, 0))), 4'hF);
    end
    check_routing = 1'b1;
    expect_eq("unit requests for missing windows", served_units, 0);

    // Offsets of the control window that do not exist
    foreach (missing_offsets[index]) begin
      logic [15:0] offset;
      offset = missing_offsets[index];
      expect_slverr_read(address(WIN_CTRL, offset));
      expect_slverr_write(address(WIN_CTRL, offset), 4'hF);
    end

    // A unit's error answer
    foreach (unit_windows[index]) begin
      expect_slverr_read(address(unit_windows[index], STUB_ERROR_OFFSET));
      expect_slverr_write(address(unit_windows[index], STUB_ERROR_OFFSET), 4'hF);
      read_check(address(unit_windows[index], 16'h0000), unit_value(unit_windows[index], 16'h0));
    end
    // One lane refusing a common write fails the access, after every lane was asked
    expect_slverr_write(address(WIN_LANE, LANE_ERROR_OFFSET), 4'hF);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      expect_eq($sformatf("lane %0d asked for the refused write", lane), served_lanes[lane], 1);
    end
    read_check(address(WIN_LANE, LANE_ERROR_OFFSET), lane_value(0, LANE_ERROR_OFFSET));
    axi_write(address(WIN_LANE, 16'h0000), 32'h55, 4'hF, resp);
    expect_eq("bresp after the refused write", 64'(resp), 64'(RESP_OKAY));
    axi_read(address(WIN_CTRL, CTRL_ID), data, resp);
    expect_eq("rresp after the errors", 64'(resp), 64'(RESP_OKAY));
  endtask

  // Writes and reads offered together alternate
  task automatic test_alternate(input int rounds);
    bit last_write;
    int contended;
    check_routing = 1'b0;
    offer_delay_max = 0;
    response_delay_max = 0;
    accepted_write.delete();
    accepted_contended.delete();
    fork
      for (int round = 0; round < rounds; round++) begin
        write_ok(address(WIN_CTRL, CTRL_SCRATCH), 32'(round));
      end
      for (int round = 0; round < rounds; round++) begin
        logic [31:0] data;
        read_value(address(WIN_CTRL, CTRL_SCRATCH), data);
      end
    join
    contended = 0;
    foreach (accepted_write[index]) begin
      if (index > 0 && accepted_contended[index]) begin
        contended++;
        checks++;
        if (accepted_write[index] == last_write) begin
          fail($sformatf(
               "access %0d: %s taken again with both offered", index, last_write ? "write" : "read"
               ));
        end
      end
      last_write = accepted_write[index];
    end
    if (contended < rounds) fail($sformatf("only %0d contended accesses", contended));

    // Through unit windows, with the stubs' delays
    offer_delay_max = 2;
    response_delay_max = 3;
    fork
      for (int round = 0; round < rounds; round++) begin
        write_ok(address(WIN_BOOK, 16'h0040), 32'(round));
      end
      for (int round = 0; round < rounds; round++) begin
        logic [31:0] data;
        read_value(address(WIN_RISK, 16'h0080), data);
        expect_eq("read beside writes", 64'(data), 64'(unit_value(WIN_RISK, 16'h0080)));
      end
    join
    read_check(address(WIN_BOOK, 16'h0040), 32'(rounds - 1));
    check_routing = 1'b1;
  endtask

  task automatic test_registers();
    logic [31:0] data;
    logic [ 1:0] resp;
    read_check(address(WIN_CTRL, CTRL_ID), 32'h5442_5432);
    read_check(address(WIN_CTRL, CTRL_VERSION), 32'h0001_0000);
    read_check(address(WIN_CTRL, CTRL_SIZES0), 32'h1004_0404);
    read_check(address(WIN_CTRL, CTRL_SIZES1), 32'h0100_0400);
    read_check(address(WIN_CTRL, CTRL_SCRATCH), 32'h0);
    read_check(address(WIN_CTRL, CTRL_IRQ_STATUS), 32'h0);
    read_check(address(WIN_CTRL, CTRL_IRQ_ENABLE), 32'h0);
    read_check(address(WIN_CTRL, CTRL_EVT_OVERFLOW), 32'h0);
    read_check(address(WIN_CTRL, CTRL_EVT_LEVEL), 32'h0);
    expect_eq("irq after reset", 64'(irq), 0);
    for (int round = 0; round < 20; round++) begin
      data = $urandom();
      write_ok(address(WIN_CTRL, CTRL_SCRATCH), data);
      read_check(address(WIN_CTRL, CTRL_SCRATCH), data);
    end
    // Read-only registers keep their values
    axi_write(address(WIN_CTRL, CTRL_ID), 32'hFFFF_FFFF, 4'hF, resp);
    axi_write(address(WIN_CTRL, CTRL_SIZES0), 32'h0, 4'hF, resp);
    axi_write(address(WIN_CTRL, CTRL_EVT_LEVEL), 32'h7, 4'hF, resp);
    read_check(address(WIN_CTRL, CTRL_ID), 32'h5442_5432);
    read_check(address(WIN_CTRL, CTRL_SIZES0), 32'h1004_0404);
    read_check(address(WIN_CTRL, CTRL_EVT_LEVEL), 32'h0);
    write_ok(address(WIN_CTRL, CTRL_IRQ_ENABLE), 32'hFFFF_FFFF);
    read_check(address(WIN_CTRL, CTRL_IRQ_ENABLE), 32'h7F);
    write_ok(address(WIN_CTRL, CTRL_IRQ_ENABLE), 32'h0);
    expect_eq("unit requests for the control window", served_units, 0);
  endtask

  task automatic push_event(input int source, input tbt_evt_code_e code);
    source_queue[source].push_back(random_event(source, code));
  endtask

  function automatic tbt_evt_code_e quiet_code();
    tbt_evt_code_e quiet[$] = '{
        EVT_FRAME_BAD,
        EVT_REPLAY,
        EVT_MSG_SHORT,
        EVT_MSG_OVERRUN,
        EVT_BAND,
        EVT_CROSSED,
        EVT_RISK_FAIL,
        EVT_SHADOW,
        EVT_ORDER_SENT,
        EVT_ORDER_ABORT,
        EVT_HOST_FRAME_DROP
    };
    return quiet[$urandom_range(quiet.size()-1, 0)];
  endfunction

  task automatic test_events_random(input int rounds);
    tready_percent = 50;
    for (int round = 0; round < rounds; round++) begin
      for (int source = 0; source < NUM_EVT_SOURCES; source++) begin
        if ($urandom_range(799, 0) == 0) begin
          repeat ($urandom_range(3, 1)) push_event(source, quiet_code());
        end
      end
      // A burst from every source at once
      if (round % 500 == 250) begin
        for (int source = 0; source < NUM_EVT_SOURCES; source++) push_event(source, quiet_code());
      end
      @(posedge clk);
    end
    wait_events_out(5000);
    expect_eq("records out", records_out, takes);
    read_check(address(WIN_CTRL, CTRL_EVT_OVERFLOW), 32'h0);
    read_check(address(WIN_CTRL, CTRL_EVT_LEVEL), 32'h0);
    if (takes < rounds / 100) fail($sformatf("only %0d events taken", takes));
  endtask

  task automatic test_events_capacity();
    tready_percent = 0;
    wait_cycles(4);
    for (int index = 0; index < EVT_CAPACITY; index++) begin
      push_event(index % NUM_EVT_SOURCES, quiet_code());
    end
    wait_cycles(EVT_CAPACITY + 10);
    expect_eq("takes for a full queue", takes, EVT_CAPACITY);
    read_check(address(WIN_CTRL, CTRL_EVT_LEVEL), EVT_CAPACITY);
    read_check(address(WIN_CTRL, CTRL_EVT_OVERFLOW), 32'h0);

    // Six more are dropped, and so are five unit drop pulses
    for (int index = 0; index < 6; index++) push_event(index, quiet_code());
    wait_cycles(20);
    for (int index = 0; index < 6; index++) void'(taken.pop_back());
    unit_ctrl_evt_drop <= one_each(11'b000_0000_0100);
    @(posedge clk);
    unit_ctrl_evt_drop <= one_each(11'b100_0000_0000);
    @(posedge clk);
    unit_ctrl_evt_drop <= one_each(11'b000_0001_0000);
    @(posedge clk);
    unit_ctrl_evt_drop <= '0;
    wait_cycles(3);
    unit_ctrl_evt_drop <= one_each(11'b000_0000_0001);
    @(posedge clk);
    unit_ctrl_evt_drop <= one_each(11'b000_1000_0000);
    @(posedge clk);
    unit_ctrl_evt_drop <= '0;
    wait_cycles(3);
    expect_eq("unit drops sent", unit_drops, 5);
    read_check(address(WIN_CTRL, CTRL_EVT_OVERFLOW), 32'd11);
    expect_eq("drops reported to the error counters", drops_reported, 11);
    read_check(address(WIN_CTRL, CTRL_EVT_LEVEL), EVT_CAPACITY);
    read_check(address(WIN_CTRL, CTRL_IRQ_STATUS), 32'h3);

    // Drain with random backpressure
    tready_percent = 40;
    wait_events_out(5000);
    expect_eq("records out of a full queue", records_out, EVT_CAPACITY);
    read_check(address(WIN_CTRL, CTRL_EVT_LEVEL), 32'h0);
    read_check(address(WIN_CTRL, CTRL_EVT_OVERFLOW), 32'd11);

    // Clear
    write_ok(address(WIN_CTRL, CTRL_EVT_CTRL), 32'h0);
    read_check(address(WIN_CTRL, CTRL_EVT_OVERFLOW), 32'd11);
    write_ok(address(WIN_CTRL, CTRL_EVT_CTRL), 32'h1);
    read_check(address(WIN_CTRL, CTRL_EVT_OVERFLOW), 32'h0);
    read_check(address(WIN_CTRL, CTRL_IRQ_STATUS), 32'h2);
    write_ok(address(WIN_CTRL, CTRL_IRQ_STATUS), 32'h2);
    read_check(address(WIN_CTRL, CTRL_IRQ_STATUS), 32'h0);

    // Back to back with no backpressure
    tready_percent = 100;
    for (int index = 0; index < 8; index++) push_event(index % 3, quiet_code());
    wait_events_out(2000);
    expect_eq("records out", records_out, EVT_CAPACITY + 8);
  endtask

  task automatic irq_settle_check(input logic [31:0] status, input logic [31:0] enable);
    read_check(address(WIN_CTRL, CTRL_IRQ_STATUS), status);
    wait_cycles(2);
    expect_eq($sformatf("irq with status %h enable %h", status, enable), 64'(irq),
              64'(|(status & enable)));
  endtask

  task automatic test_irq();
    tbt_evt_code_e cause_code[7] = '{
        EVT_PARITY,
        EVT_GAP,
        EVT_STALE,
        EVT_KILL,
        EVT_HEARTBEAT_LAPSE,
        EVT_UNVERIFIED_SEND,
        EVT_PENDING_TIMEOUT
    };
    int cause_bit[7] = '{2, 3, 3, 4, 4, 5, 6};
    logic [31:0] enable;
    tready_percent = 100;

    // Codes that raise no cause
    for (int index = 0; index < 11; index++) push_event(index, quiet_code());
    wait_events_out(2000);
    read_check(address(WIN_CTRL, CTRL_IRQ_STATUS), 32'h0);

    // Each cause by itself, with and without its enable
    foreach (cause_code[index]) begin
      push_event($urandom_range(NUM_EVT_SOURCES - 1, 0), cause_code[index]);
      wait_events_out(2000);
      enable = $urandom_range(1, 0) ? 32'h7F : 32'h7F & ~(32'h1 << cause_bit[index]);
      write_ok(address(WIN_CTRL, CTRL_IRQ_ENABLE), enable);
      irq_settle_check(32'h1 << cause_bit[index], enable);
      // Writing zeros and other bits leaves it set
      write_ok(address(WIN_CTRL, CTRL_IRQ_STATUS), ~(32'h1 << cause_bit[index]));
      irq_settle_check(32'h1 << cause_bit[index], enable);
      write_ok(address(WIN_CTRL, CTRL_IRQ_STATUS), 32'h1 << cause_bit[index]);
      irq_settle_check(32'h0, enable);
    end

    // Event waiting follows the level and cannot be cleared
    tready_percent = 0;
    wait_cycles(4);
    push_event(3, EVT_ORDER_SENT);
    wait_cycles(10);
    write_ok(address(WIN_CTRL, CTRL_IRQ_ENABLE), 32'h1);
    write_ok(address(WIN_CTRL, CTRL_IRQ_STATUS), 32'h7F);
    irq_settle_check(32'h1, 32'h1);
    expect_eq("irq with an event waiting", 64'(irq), 1);
    tready_percent = 100;
    wait_events_out(2000);
    irq_settle_check(32'h0, 32'h1);

    // Several causes at once, cleared one by one
    for (int index = 0; index < 11; index++) push_event(index, cause_code[index%7]);
    wait_events_out(2000);
    write_ok(address(WIN_CTRL, CTRL_IRQ_ENABLE), 32'h50);
    irq_settle_check(32'h7C, 32'h50);
    write_ok(address(WIN_CTRL, CTRL_IRQ_STATUS), 32'h10);
    irq_settle_check(32'h6C, 32'h50);
    write_ok(address(WIN_CTRL, CTRL_IRQ_STATUS), 32'h40);
    irq_settle_check(32'h2C, 32'h50);
    write_ok(address(WIN_CTRL, CTRL_IRQ_STATUS), 32'h2C);
    irq_settle_check(32'h0, 32'h50);
  endtask

  // Drop pulses from several units in one cycle each count
  task automatic test_drops_together();
    unit_ctrl_evt_drop <= one_each(11'b100_0001_0000);
    @(posedge clk);
    unit_ctrl_evt_drop <= '0;
    wait_cycles(2);
    unit_ctrl_evt_drop <= one_each(11'b011_0000_0001);
    @(posedge clk);
    unit_ctrl_evt_drop <= '0;
    wait_cycles(3);
    expect_eq("unit drops sent", unit_drops, 5);
    read_check(address(WIN_CTRL, CTRL_EVT_OVERFLOW), 32'd5);
    expect_eq("drops reported to the error counters", drops_reported, 5);
    read_check(address(WIN_CTRL, CTRL_IRQ_STATUS), 32'h2);
  endtask

  // Drop counts of one cycle, in the cycle that an event from source finds the queue full
  task automatic drop_at_full_queue(input int source, input drop_counts_t counts);
    @(negedge clk);
    push_event(source, quiet_code());
    @(negedge clk);
    unit_ctrl_evt_drop = counts;
    @(negedge clk);
    unit_ctrl_evt_drop = '0;
  endtask

  task automatic wait_sources_idle();
    bit busy;
    do begin
      @(posedge clk);
      busy = 1'b0;
      foreach (source_queue[source]) busy |= source_queue[source].size() != 0;
    end while (busy);
    wait_cycles(3);
  endtask

  task automatic overflow_check(input string what);
    logic [31:0] data;
    read_value(address(WIN_CTRL, CTRL_EVT_OVERFLOW), data);
    expect_eq(what, 64'(data), model_overflow);
  endtask

  // Counts above one from several units in the cycle of a queue-full drop, up to saturation
  task automatic test_drop_counts(input int rounds);
    drop_counts_t counts;
    int reported;
    tready_percent = 0;
    wait_cycles(4);
    for (int index = 0; index < EVT_CAPACITY; index++) begin
      push_event(index % NUM_EVT_SOURCES, quiet_code());
    end
    wait_cycles(EVT_CAPACITY + 10);
    read_check(address(WIN_CTRL, CTRL_EVT_LEVEL), EVT_CAPACITY);
    read_check(address(WIN_CTRL, CTRL_EVT_OVERFLOW), 32'h0);

    // The largest count of each unit at the default sizes, 26 with the queue-full drop
    counts = '0;
    counts[EVT_SRC_ARB] = 4'd8;
    counts[EVT_SRC_EXTRACT] = 4'd1;
    counts[EVT_SRC_BOOK] = 4'd2;
    for (int lane = 0; lane < NUM_LANES; lane++) counts[EVT_SRC_LANE0+lane] = 4'd1;
    counts[EVT_SRC_RISK] = 4'd7;
    counts[EVT_SRC_ORDER] = 4'd3;
    reported = drops_reported;
    drop_at_full_queue(EVT_SRC_BOOK, counts);
    wait_cycles(3);
    expect_eq("drops reported for the default sizes", drops_reported - reported, 26);
    overflow_check("CTRL_EVT_OVERFLOW after the default sizes' largest cycle");
    read_check(address(WIN_CTRL, CTRL_IRQ_STATUS), 32'h3);

    // Every source at 15 and the queue-full drop, the most one cycle can carry
    counts   = '1;
    reported = drops_reported;
    drop_at_full_queue($urandom_range(NUM_EVT_SOURCES - 1, 0), counts);
    wait_cycles(3);
    expect_eq("drops reported for the largest cycle", drops_reported - reported,
              NUM_EVT_SOURCES * 15 + 1);
    overflow_check("CTRL_EVT_OVERFLOW after the largest cycle");

    // Random counts back to back, some beside a queue-full drop
    for (int round = 0; round < rounds; round++) begin
      @(negedge clk);
      for (int source = 0; source < NUM_EVT_SOURCES; source++) begin
        counts[source] = $urandom_range(1, 0) ? tbt_unit_drop_t'($urandom_range(15, 0)) : '0;
      end
      unit_ctrl_evt_drop = counts;
      if ($urandom_range(3, 0) == 0)
        push_event($urandom_range(NUM_EVT_SOURCES - 1, 0), quiet_code());
      if (round % 50 == 49) begin
        @(negedge clk);
        unit_ctrl_evt_drop = '0;
        wait_sources_idle();
        overflow_check("CTRL_EVT_OVERFLOW between random cycles");
      end
    end
    @(negedge clk);
    unit_ctrl_evt_drop = '0;
    wait_sources_idle();
    overflow_check("CTRL_EVT_OVERFLOW after random cycles");
    if (drops_together < 2)
      fail($sformatf("only %0d cycles of counts beside a full queue", drops_together));
    if (EVT_OVERFLOW_W < 32 && !model_saturated) fail("CTRL_EVT_OVERFLOW never saturated");
    expect_eq("drops reported in all", drops_reported, unit_drops + takes - EVT_CAPACITY);

    // Drain, then clear and count again from zero
    while (taken.size() > EVT_CAPACITY) void'(taken.pop_back());
    tready_percent = 100;
    wait_events_out(5000);
    expect_eq("records out of a full queue", records_out, EVT_CAPACITY);
    write_ok(address(WIN_CTRL, CTRL_EVT_CTRL), 32'h1);
    read_check(address(WIN_CTRL, CTRL_EVT_OVERFLOW), 32'h0);
    counts = '0;
    counts[EVT_SRC_RISK] = 4'd7;
    counts[EVT_SRC_ARB] = 4'd8;
    counts[EVT_SRC_ORDER] = 4'd3;
    @(negedge clk);
    unit_ctrl_evt_drop = counts;
    @(negedge clk);
    unit_ctrl_evt_drop = '0;
    wait_cycles(3);
    read_check(address(WIN_CTRL, CTRL_EVT_OVERFLOW), 32'd18);

    // Drops in every cycle of a clear, the clear's own included, are counted after it
    counts = '0;
    counts[EVT_SRC_RISK] = 4'd2;
    @(negedge clk);
    unit_ctrl_evt_drop = counts;
    write_ok(address(WIN_CTRL, CTRL_EVT_CTRL), 32'h1);
    @(negedge clk);
    unit_ctrl_evt_drop = '0;
    wait_cycles(3);
    overflow_check("CTRL_EVT_OVERFLOW after drops beside its clear");
  endtask

  // A PARITY event dropped at a full queue never entered it
  task automatic test_irq_dropped();
    tready_percent = 0;
    wait_cycles(4);
    for (int index = 0; index < EVT_CAPACITY; index++) push_event(index % 11, quiet_code());
    wait_cycles(EVT_CAPACITY + 10);
    push_event(0, EVT_PARITY);
    wait_cycles(10);
    void'(taken.pop_back());
    read_check(address(WIN_CTRL, CTRL_EVT_OVERFLOW), 32'h1);
    read_check(address(WIN_CTRL, CTRL_IRQ_STATUS), 32'h3);
    tready_percent = 100;
    wait_events_out(5000);
  endtask

  task automatic test_reset_mid(input int rounds);
    logic [31:0] data;
    for (int round = 0; round < rounds; round++) begin
      int hold;
      stub_max_delay = 30;
      write_ok(address(WIN_CTRL, CTRL_SCRATCH), 32'hDEAD_BEEF);
      write_ok(address(WIN_CTRL, CTRL_IRQ_ENABLE), 32'h7F);
      // Queue a few records and leave them waiting
      tready_percent = 0;
      for (int index = 0; index < 5; index++) push_event(index, EVT_KILL);
      wait_cycles(10);
      hold = $urandom_range(20, 1);
      fork
        begin
          fork
            begin
              case ($urandom_range(
                  2, 0
              ))
                0: write_ok(address(WIN_ORDER, 16'h0010), 32'h1);
                1: read_value(address(WIN_LANE, 16'h4000), data);
                default: read_value(address(WIN_ARB, 16'h0000), data);
              endcase
            end
            wait_cycles(hold);
          join_any
          disable fork;
        end
      join

      // Ports stay closed in reset and in the first cycle after; an access waits there
      rst_n <= 1'b0;
      @(posedge clk);
      expect_valid = 1'b0;
      served_units = 0;
      foreach (served_lanes[lane]) served_lanes[lane] = 0;
      takes = 0;
      records_out = 0;
      unit_drops = 0;
      s_axil_awvalid <= 1'b0;
      s_axil_wvalid  <= 1'b0;
      s_axil_bready  <= 1'b0;
      s_axil_rready  <= 1'b0;
      s_axil_araddr  <= address(WIN_CTRL, CTRL_SCRATCH);
      s_axil_arvalid <= 1'b1;
      foreach (source_queue[source]) source_queue[source].delete();
      taken.delete();
      wait_cycles($urandom_range(4, 1));
      expect_eq("irq in reset", 64'(irq), 0);
      rst_n <= 1'b1;
      @(posedge clk);
      expect_eq("arready in the first cycle after reset", 64'(s_axil_arready), 0);
      hold = 0;
      while (!s_axil_arready && hold < 10) begin
        @(posedge clk);
        hold++;
      end
      expect_eq("arready within ten cycles of reset", 64'(s_axil_arready), 1);
      s_axil_arvalid <= 1'b0;
      s_axil_rready  <= 1'b1;
      do @(posedge clk); while (!s_axil_rvalid);
      expect_eq("scratch after reset", 64'(s_axil_rdata), 0);
      expect_eq("rresp after reset", 64'(s_axil_rresp), 64'(RESP_OKAY));
      s_axil_rready <= 1'b0;
      @(posedge clk);
      tready_percent = 100;
      stub_max_delay = 6;
      expect_eq("unit requests after reset", served_units, 0);
      read_check(address(WIN_CTRL, CTRL_EVT_LEVEL), 32'h0);
      read_check(address(WIN_CTRL, CTRL_IRQ_STATUS), 32'h0);
      read_check(address(WIN_CTRL, CTRL_IRQ_ENABLE), 32'h0);
      wait_cycles(5);
      expect_eq("records after reset", records_out, 0);
      expect_eq("irq after reset", 64'(irq), 0);
      test_windows(10);
      served_units = 0;
    end
  endtask


  // ---------------------------------------------------------------------------
  // Risk window writes beside a held access

  // Write responses in the order they leave
  logic   [1:0] bresp_seen  [$];
  longint       bresp_cycle [$];
  longint       rresp_cycle;

  always @(posedge clk) begin
    if (rst_n && s_axil_bvalid && s_axil_bready) begin
      bresp_seen.push_back(s_axil_bresp);
      bresp_cycle.push_back(cycle);
    end
    if (rst_n && s_axil_rvalid && s_axil_rready) rresp_cycle = cycle;
  end

  // Another unit holds the first access for many cycles, and a write to the risk window offered
  // behind it must be taken at once and reach the risk window in the next cycle. Write responses
  // still leave in order.
  task automatic test_risk_beside(input int rounds);
    longint second_taken;
    check_routing = 1'b0;
    s_axil_bready = 1'b1;
    s_axil_rready = 1'b1;
    for (int round = 0; round < rounds; round++) begin
      logic [3:0] window;
      bit main_write;
      bit main_error;
      bit risk_error;
      bit risk_partial;
      logic [15:0] main_offset;
      logic [15:0] risk_offset;
      logic [31:0] risk_data;
      longint offered;
      longint taken;
      longint held_until;
      int hold;
      int waited;

      do window = 4'($urandom_range(WIN_TIME, 1)); while (window == WIN_RISK);
      main_write = 1'($urandom());
      main_error = 1'($urandom());
      hold = $urandom_range(300, 40);
      if (window == WIN_LANE) begin
        main_error  = main_error && main_write;
        main_offset = main_error ? LANE_ERROR_OFFSET : {8'h00, 6'($urandom()), 2'b00};
        lane_hold   = hold;
      end else begin
        main_offset = main_error ? STUB_ERROR_OFFSET : {8'h00, 6'($urandom()), 2'b00};
        unit_hold[window] = hold;
      end
      risk_error = ($urandom_range(3, 0) == 0);
      risk_partial = ($urandom_range(7, 0) == 0);
      risk_offset = risk_error ? STUB_ERROR_OFFSET : {8'h00, 6'($urandom()), 2'b00};
      risk_data = $urandom();
      bresp_seen.delete();
      bresp_cycle.delete();
      rresp_cycle = 0;

      // The held access
      @(posedge clk);
      if (main_write) begin
        s_axil_awaddr  <= address(window, main_offset);
        s_axil_wdata   <= $urandom();
        s_axil_wstrb   <= 4'hF;
        s_axil_awvalid <= 1'b1;
        s_axil_wvalid  <= 1'b1;
        do @(posedge clk); while (!s_axil_awready);
        s_axil_awvalid <= 1'b0;
        s_axil_wvalid  <= 1'b0;
      end else begin
        s_axil_araddr  <= address(window, main_offset);
        s_axil_arvalid <= 1'b1;
        do @(posedge clk); while (!s_axil_arready);
        s_axil_arvalid <= 1'b0;
      end
      held_until = cycle + hold;

      // The risk window write, offered while the first access is held
      repeat ($urandom_range(20, 0)) @(posedge clk);
      s_axil_awaddr  <= address(WIN_RISK, risk_offset);
      s_axil_wdata   <= risk_data;
      s_axil_wstrb   <= risk_partial ? 4'h7 : 4'hF;
      s_axil_awvalid <= 1'b1;
      s_axil_wvalid  <= 1'b1;
      @(posedge clk);
      offered = cycle;
      waited  = 0;
      while (!s_axil_awready && waited < ACCESS_TIMEOUT) begin
        @(posedge clk);
        waited++;
      end
      taken = cycle;
      s_axil_awvalid <= 1'b0;
      s_axil_wvalid  <= 1'b0;
      checks++;
      if (waited != 0) begin
        fail($sformatf("risk write taken %0d cycles after it was offered", waited));
      end

      // On the risk window's port in the cycle after the handshake
      @(posedge clk);
      if (!risk_partial) begin
        checks++;
        if (!ctrl_unit_req[WIN_RISK].valid || !ctrl_unit_req[WIN_RISK].write
            || ctrl_unit_req[WIN_RISK].addr !== risk_offset
            || ctrl_unit_req[WIN_RISK].wdata !== risk_data) begin
          fail($sformatf(
               "risk write not on the risk port one cycle after its handshake: %h",
               ctrl_unit_req[WIN_RISK]
               ));
        end
      end else if (ctrl_unit_req[WIN_RISK].valid) begin
        fail("a partial risk write reached the risk port");
      end

      // Responses
      waited = 0;
      while ((bresp_seen.size() < (main_write ? 2 : 1) || (!main_write && rresp_cycle == 0))
             && waited < ACCESS_TIMEOUT) begin
        @(posedge clk);
        waited++;
      end
      if (waited >= ACCESS_TIMEOUT) begin
        fail("responses missing");
      end else if (main_write) begin
        expect_eq("first bresp, the held write", 64'(bresp_seen[0]),
                  64'(main_error ? RESP_SLVERR : RESP_OKAY));
        expect_eq("second bresp, the risk write", 64'(bresp_seen[1]),
                  64'((risk_error || risk_partial) ? RESP_SLVERR : RESP_OKAY));
        checks++;
        if (bresp_cycle[0] < held_until) fail("held write answered before its unit");
      end else begin
        expect_eq("bresp of the risk write", 64'(bresp_seen[0]),
                  64'((risk_error || risk_partial) ? RESP_SLVERR : RESP_OKAY));
        checks++;
        if (bresp_cycle[0] >= rresp_cycle || bresp_cycle[0] > taken + stub_max_delay + 4) begin
          fail($sformatf("risk write answered in %0d, read in %0d", bresp_cycle[0], rresp_cycle));
        end
      end
      unit_hold[window] = 0;
      lane_hold = 0;
      wait_cycles(2);
    end

    // An access held by the risk window itself keeps a second risk write waiting
    unit_hold[WIN_RISK] = 60;
    @(posedge clk);
    s_axil_araddr  <= address(WIN_RISK, 16'h0010);
    s_axil_arvalid <= 1'b1;
    do @(posedge clk); while (!s_axil_arready);
    s_axil_arvalid <= 1'b0;
    rresp_cycle = 0;
    repeat (3) @(posedge clk);
    s_axil_awaddr  <= address(WIN_RISK, 16'h0014);
    s_axil_wdata   <= $urandom();
    s_axil_wstrb   <= 4'hF;
    s_axil_awvalid <= 1'b1;
    s_axil_wvalid  <= 1'b1;
    do @(posedge clk); while (!s_axil_awready);
    second_taken = cycle;
    s_axil_awvalid <= 1'b0;
    s_axil_wvalid  <= 1'b0;
    @(posedge clk);
    checks++;
    if (rresp_cycle == 0 || rresp_cycle > second_taken) begin
      fail($sformatf("second risk access taken in %0d while the first was held", second_taken));
    end
    unit_hold[WIN_RISK] = 0;
    wait_cycles(80);
    s_axil_bready = 1'b0;
    s_axil_rready = 1'b0;
  endtask

  // Risk window handshakes and the requests on the risk port, in order
  longint        risk_taken_cycle [$];
  longint        port_start_cycle [$];
  longint        port_answer_cycle[$];
  logic   [15:0] port_offset      [$];
  logic   [31:0] port_wdata       [$];
  bit            port_busy = 1'b0;

  always @(posedge clk) begin
    if (rst_n && s_axil_awvalid && s_axil_awready && window_of(s_axil_awaddr) == WIN_RISK) begin
      risk_taken_cycle.push_back(cycle);
    end
    if (rst_n && ctrl_unit_req[WIN_RISK].valid) begin
      if (!port_busy) begin
        port_start_cycle.push_back(cycle);
        port_offset.push_back(ctrl_unit_req[WIN_RISK].addr);
        port_wdata.push_back(ctrl_unit_req[WIN_RISK].wdata);
      end
      if (unit_ctrl_rsp[WIN_RISK].ready) port_answer_cycle.push_back(cycle);
    end
    port_busy = rst_n && ctrl_unit_req[WIN_RISK].valid && !unit_ctrl_rsp[WIN_RISK].ready;
  end

  // A heartbeat, a kill and three more risk window writes offered back to back behind a held
  // access. The first four are taken in the cycle they are offered and go to the risk port in
  // order, each in the cycle after its handshake or after the gate answered the one before. The
  // fifth waits until the first of them has had its response.
  task automatic test_risk_queue(input int rounds);
    localparam int unsigned QUEUE_DEPTH = 4;
    localparam logic [15:0] RISK_CONTROL = 16'h0000;
    localparam logic [15:0] RISK_HEARTBEAT = 16'h000C;
    check_routing = 1'b0;
    s_axil_rready = 1'b1;
    for (int round = 0; round < rounds; round++) begin
      logic [3:0] window;
      bit main_write;
      bit main_error;
      logic [15:0] main_offset;
      logic [15:0] offset[QUEUE_DEPTH+1];
      logic [31:0] data[QUEUE_DEPTH+1];
      bit partial[QUEUE_DEPTH+1];
      longint offered[QUEUE_DEPTH+1];
      int sent[$];
      int first_side;
      int waited;
      int hold;

      do window = 4'($urandom_range(WIN_TIME, 1)); while (window == WIN_RISK);
      main_write = 1'($urandom());
      main_error = 1'($urandom());
      hold = $urandom_range(200, 80);
      if (window == WIN_LANE) begin
        main_error  = main_error && main_write;
        main_offset = main_error ? LANE_ERROR_OFFSET : {8'h00, 6'($urandom()), 2'b00};
        lane_hold   = hold;
      end else begin
        main_offset = main_error ? STUB_ERROR_OFFSET : {8'h00, 6'($urandom()), 2'b00};
        unit_hold[window] = hold;
      end
      for (int k = 0; k <= QUEUE_DEPTH; k++) begin
        partial[k] = (k > 1) && ($urandom_range(5, 0) == 0);
        data[k] = $urandom();
        if (k == 0) offset[k] = RISK_HEARTBEAT;
        else if (k == 1) offset[k] = RISK_CONTROL;
        else if ($urandom_range(3, 0) == 0) offset[k] = STUB_ERROR_OFFSET;
        else offset[k] = {8'h00, 6'($urandom()), 2'b00};
      end
      data[1][0] = 1'b1;

      // A held write keeps the risk writes' responses behind its own. Behind a held read the
      // master keeps them waiting itself.
      s_axil_bready = 1'b0;
      wait_cycles(2);
      bresp_seen.delete();
      bresp_cycle.delete();
      risk_taken_cycle.delete();
      port_start_cycle.delete();
      port_answer_cycle.delete();
      port_offset.delete();
      port_wdata.delete();
      rresp_cycle   = 0;
      s_axil_bready = main_write;

      // The held access
      @(posedge clk);
      if (main_write) begin
        s_axil_awaddr  <= address(window, main_offset);
        s_axil_wdata   <= $urandom();
        s_axil_wstrb   <= 4'hF;
        s_axil_awvalid <= 1'b1;
        s_axil_wvalid  <= 1'b1;
        do @(posedge clk); while (!s_axil_awready);
        s_axil_awvalid <= 1'b0;
        s_axil_wvalid  <= 1'b0;
      end else begin
        s_axil_araddr  <= address(window, main_offset);
        s_axil_arvalid <= 1'b1;
        do @(posedge clk); while (!s_axil_arready);
        s_axil_arvalid <= 1'b0;
      end

      // The risk writes, back to back
      repeat ($urandom_range(10, 0)) @(posedge clk);
      for (int k = 0; k <= QUEUE_DEPTH; k++) begin
        s_axil_awaddr  <= address(WIN_RISK, offset[k]);
        s_axil_wdata   <= data[k];
        s_axil_wstrb   <= partial[k] ? 4'h3 : 4'hF;
        s_axil_awvalid <= 1'b1;
        s_axil_wvalid  <= 1'b1;
        @(posedge clk);
        offered[k] = cycle;
        if (k < QUEUE_DEPTH) begin
          checks++;
          if (!s_axil_awready) begin
            fail($sformatf("risk write %0d not taken in the cycle it was offered", k));
            waited = 0;
            while (!s_axil_awready && waited < ACCESS_TIMEOUT) begin
              @(posedge clk);
              waited++;
            end
          end
        end else begin
          // The fifth finds the queue full
          waited = 0;
          while (!s_axil_awready && waited < 30) begin
            @(posedge clk);
            waited++;
          end
          checks++;
          if (s_axil_awready) fail("a fifth risk write taken while four wait for responses");
          s_axil_bready = 1'b1;
          while (!s_axil_awready && waited < ACCESS_TIMEOUT) begin
            @(posedge clk);
            waited++;
          end
        end
      end
      s_axil_awvalid <= 1'b0;
      s_axil_wvalid  <= 1'b0;

      // Responses
      waited = 0;
      while ((bresp_seen.size() < QUEUE_DEPTH + 1 + int'(main_write)
              || (!main_write && rresp_cycle == 0)) && waited < ACCESS_TIMEOUT) begin
        @(posedge clk);
        waited++;
      end
      wait_cycles(4 * (stub_max_delay + 2));
      unit_hold[window] = 0;
      lane_hold = 0;
      if (waited >= ACCESS_TIMEOUT || risk_taken_cycle.size() != QUEUE_DEPTH + 1) begin
        fail($sformatf(
             "%0d risk writes taken and %0d responses seen",
             risk_taken_cycle.size(),
             bresp_seen.size()
             ));
        continue;
      end
      first_side = int'(main_write);
      if (main_write) begin
        expect_eq("bresp of the held write", 64'(bresp_seen[0]),
                  64'(main_error ? RESP_SLVERR : RESP_OKAY));
      end
      expect_eq("bresp count", 64'(bresp_seen.size()), 64'(QUEUE_DEPTH + 1 + first_side));
      for (int k = 0; k <= QUEUE_DEPTH; k++) begin
        expect_eq($sformatf("bresp of risk write %0d", k), 64'(bresp_seen[first_side+k]),
                  64'((partial[k] || offset[k] == STUB_ERROR_OFFSET) ? RESP_SLVERR : RESP_OKAY));
        if (k < QUEUE_DEPTH)
          expect_eq("risk write taken", 64'(risk_taken_cycle[k]), 64'(offered[k]));
        if (!partial[k]) sent.push_back(k);
      end
      checks++;
      if (risk_taken_cycle[QUEUE_DEPTH] <= bresp_cycle[first_side]) begin
        fail($sformatf(
             "fifth risk write taken in %0d, first risk response in %0d",
             risk_taken_cycle[QUEUE_DEPTH],
             bresp_cycle[first_side]
             ));
      end

      // On the risk port in order, each as early as the gate lets it
      expect_eq("risk port requests", 64'(port_start_cycle.size()), 64'(sent.size()));
      for (int i = 0; i < sent.size() && i < port_start_cycle.size(); i++) begin
        longint earliest;
        earliest = risk_taken_cycle[sent[i]] + 1;
        if (i > 0 && port_answer_cycle[i-1] + 1 > earliest) earliest = port_answer_cycle[i-1] + 1;
        expect_eq($sformatf("risk port offset %0d", i), 64'(port_offset[i]), 64'(offset[sent[i]]));
        expect_eq($sformatf("risk port data %0d", i), 64'(port_wdata[i]), 64'(data[sent[i]]));
        expect_eq($sformatf("risk port cycle %0d", i), 64'(port_start_cycle[i]), 64'(earliest));
      end
    end
    wait_cycles(20);
    s_axil_bready = 1'b0;
    s_axil_rready = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Run

  initial begin
    int rounds;
    errors = 0;
    checks = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "windows";
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 200;
    // Reset falls after time zero, so the asynchronous reset sees an edge
    rst_n = 1'b1;
    s_axil_awvalid = 1'b0;
    s_axil_wvalid = 1'b0;
    s_axil_arvalid = 1'b0;
    s_axil_bready = 1'b0;
    s_axil_rready = 1'b0;
    s_axil_awaddr = '0;
    s_axil_araddr = '0;
    s_axil_awprot = '0;
    s_axil_arprot = '0;
    s_axil_wdata = '0;
    s_axil_wstrb = '0;
    foreach (unit_answer[window]) unit_answer[window] = '0;
    foreach (lane_answer[lane]) lane_answer[lane] = '0;
    unit_ctrl_evt = '0;
    unit_ctrl_evt_valid = '0;
    unit_ctrl_evt_drop = '0;
    m_axis_evt_tready = 1'b0;
    for (int window = 0; window < 16; window++) begin
      automatic int index = window;
      if (unit_window(4'(index)))
        fork
          unit_stub(index);
        join_none
    end
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      automatic int index = lane;
      fork
        lane_stub(index);
      join_none
    end
    #1ns;
    reset_dut(5);

    case (test_name)
      "windows": test_windows(rounds);
      "lanes": test_lanes(rounds);
      "errors": test_errors();
      "alternate": test_alternate(rounds);
      "registers": test_registers();
      "events_random": test_events_random(rounds);
      "events_capacity": test_events_capacity();
      "irq": test_irq();
      "drops_together": test_drops_together();
      "drop_counts": test_drop_counts(rounds);
      "irq_dropped": test_irq_dropped();
      "reset_mid": test_reset_mid(rounds);
      "risk_beside": test_risk_beside(rounds);
      "risk_queue": test_risk_queue(rounds);
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    wait_cycles(10);
    if (errors == 0 && checks > 0) begin
      $display("PASS %s: %0d checks", test_name, checks);
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "FAIL %s: %0d errors in %0d checks", test_name, errors, checks);
    end
  end

  // Unit requests on windows with no unit behind them
  always @(posedge clk) begin
    if (rst_n) begin
      for (int window = 0; window < 16; window++) begin
        if (!unit_window(4'(window)) && ctrl_unit_req[window].valid) begin
          fail($sformatf("request on window %0d, which has no unit port", window));
        end
      end
    end
  end

  initial begin
    wait (cycle >= WATCHDOG_CYCLES);
    $fatal(1, "FAIL %s: watchdog after %0d cycles", test_name, WATCHDOG_CYCLES);
  end

endmodule

// The same bench with an 8-bit overflow count, so that it saturates within a test
module tb_ctrl_narrow;
  tb_ctrl #(.EVT_OVERFLOW_W(8)) tb ();
endmodule
