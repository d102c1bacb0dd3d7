// Top-level testbench of the tick-to-trade engine
`timescale 1ps / 1ps

module tbt_tb_top;

  localparam int CLOCK_PERIOD_PS = 2560;
  localparam int FIRST_RESET_CYCLES = 16;
  localparam int RESET_SYNC_EDGES = 3;
  localparam int AXIL_ADDR_W = 20;

  logic clk;
  logic rst_n;
  logic in_reset;
  int cycle;
  string run_dir;
  string case_dir;
  string control_path;
  int max_cycles;
  int drain_cycles;
  int end_cycle;

  // Feed lines
  logic [63:0] feed_a_rxd;
  logic [7:0] feed_a_rxc;
  logic [63:0] feed_b_rxd;
  logic [7:0] feed_b_rxc;
  logic feed_a_done;
  logic feed_b_done;

  // Order port
  logic [63:0] ord_txd;
  logic [7:0] ord_txc;

  // Register port
  logic [AXIL_ADDR_W-1:0] s_axil_awaddr;
  logic s_axil_awvalid;
  logic s_axil_awready;
  logic [31:0] s_axil_wdata;
  logic [3:0] s_axil_wstrb;
  logic s_axil_wvalid;
  logic s_axil_wready;
  logic [1:0] s_axil_bresp;
  logic s_axil_bvalid;
  logic s_axil_bready;
  logic [AXIL_ADDR_W-1:0] s_axil_araddr;
  logic s_axil_arvalid;
  logic s_axil_arready;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic s_axil_rvalid;
  logic s_axil_rready;
  logic axil_done;
  int axil_errors;

  // Host frames
  logic [63:0] s_axis_host_tdata;
  logic [7:0] s_axis_host_tkeep;
  logic s_axis_host_tlast;
  logic [2:0] s_axis_host_tuser;
  logic s_axis_host_tvalid;
  logic s_axis_host_tready;
  logic host_done;

  // Events
  logic [63:0] m_axis_evt_tdata;
  logic m_axis_evt_tvalid;
  logic m_axis_evt_tready;
  logic m_axis_evt_tlast;
  logic irq;
  int evt_errors;
  int evt_records;

  // Clock and cycle count
  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD_PS / 2) clk = ~clk;
  end

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Run folder and options
  string post_check;

  function automatic string base_name(string path);
    int cut;
    cut = -1;
    for (int i = 0; i < path.len(); i++) if (path[i] == "/") cut = i;
    return path.substr(cut + 1, path.len() - 1);
  endfunction

  // Without +run_dir, the folder is named after the case, the simulator and the seed's first draw
  initial begin
    string folder;
    string simulator;
`ifdef VERILATOR
    simulator = "verilator";
`else
    simulator = "sim";
`endif
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 200000;
    if (!$value$plusargs("drain_cycles=%d", drain_cycles)) drain_cycles = 400;
    if (!$value$plusargs("post=%s", post_check)) post_check = "";
    if (!$value$plusargs("case=%s", case_dir)) $fatal(1, "FAIL no +case=<folder> given");
    if (!$value$plusargs("run_dir=%s", folder)) begin
      folder = $sformatf("build/top_runs/%s_%s_%08x", base_name(case_dir), simulator, $urandom);
    end
    if ($system({"mkdir -p ", folder}) != 0) $fatal(1, "FAIL cannot make run folder %s", folder);
    $display("run folder %s", folder);
    control_path = {case_dir, "/control.txt"};
    run_dir = folder;
  end

  // Control file: "END <cycle> 0", "RESET <assert> <release>" after the first reset, and
  // "EVT_READY <cycle> <percent>" for the event sink's ready from that cycle on
  int reset_assert [$];
  int reset_release[$];
  int ready_cycle  [$];
  int ready_percent[$];
  bit control_read;

  initial begin
    int file;
    int code;
    int first;
    int second;
    string word;
    string line;
    control_read = 1'b0;
    end_cycle = 0;
    wait (control_path != "");
    file = $fopen(control_path, "r");
    if (file == 0) $fatal(1, "FAIL cannot open control file %s", control_path);
    while ($fgets(
        line, file
    ) > 0) begin
      if (line.len() == 0 || line[0] == "#" || line == "\n") continue;
      code = $sscanf(line, "%s %d %d", word, first, second);
      if (code == 3 && word == "END") begin
        end_cycle = first;
      end else if (code == 3 && word == "RESET") begin
        reset_assert.push_back(first);
        reset_release.push_back(second);
      end else if (code == 3 && word == "EVT_READY") begin
        ready_cycle.push_back(first);
        ready_percent.push_back(second);
      end else begin
        $fatal(1, "FAIL bad control line: %s", line);
      end
    end
    $fclose(file);
    control_read = 1'b1;
  end

  initial begin
    rst_n = 1'b0;
    in_reset = 1'b1;
    repeat (FIRST_RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    in_reset <= 1'b0;
    wait (control_read);
    foreach (reset_assert[i]) begin
      while (cycle < reset_assert[i] - 1) @(posedge clk);
      rst_n <= 1'b0;
      in_reset <= 1'b1;
      while (cycle < reset_release[i] - 1) @(posedge clk);
      rst_n <= 1'b1;
      in_reset <= 1'b0;
    end
  end

  tbt_top dut (
      .clk(clk),
      .rst_n(rst_n),
      .feed_a_rxd(feed_a_rxd),
      .feed_a_rxc(feed_a_rxc),
      .feed_b_rxd(feed_b_rxd),
      .feed_b_rxc(feed_b_rxc),
      .ord_txd(ord_txd),
      .ord_txc(ord_txc),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(3'b000),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arprot(3'b000),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .s_axis_host_tdata(s_axis_host_tdata),
      .s_axis_host_tkeep(s_axis_host_tkeep),
      .s_axis_host_tlast(s_axis_host_tlast),
      .s_axis_host_tuser(s_axis_host_tuser),
      .s_axis_host_tvalid(s_axis_host_tvalid),
      .s_axis_host_tready(s_axis_host_tready),
      .m_axis_evt_tdata(m_axis_evt_tdata),
      .m_axis_evt_tvalid(m_axis_evt_tvalid),
      .m_axis_evt_tready(m_axis_evt_tready),
      .m_axis_evt_tlast(m_axis_evt_tlast),
      .irq(irq)
  );

  tbt_tb_xgmii_src #(
      .FILE_NAME("feed_a.txt")
  ) line_a (
      .clk(clk),
      .cycle(cycle),
      .case_dir(case_dir),
      .rxd(feed_a_rxd),
      .rxc(feed_a_rxc),
      .done(feed_a_done)
  );

  tbt_tb_xgmii_src #(
      .FILE_NAME("feed_b.txt")
  ) line_b (
      .clk(clk),
      .cycle(cycle),
      .case_dir(case_dir),
      .rxd(feed_b_rxd),
      .rxc(feed_b_rxc),
      .done(feed_b_done)
  );

  tbt_tb_xgmii_mon order_port (
      .clk(clk),
      .cycle(cycle),
      .in_reset(in_reset),
      .txd(ord_txd),
      .txc(ord_txc),
      .run_dir(run_dir)
  );

  tbt_tb_axil_drv #(
      .ADDR_W(AXIL_ADDR_W)
  ) host_regs (
      .clk(clk),
      .cycle(cycle),
      .in_reset(in_reset),
      .case_dir(case_dir),
      .run_dir(run_dir),
      .awaddr(s_axil_awaddr),
      .awvalid(s_axil_awvalid),
      .awready(s_axil_awready),
      .wdata(s_axil_wdata),
      .wstrb(s_axil_wstrb),
      .wvalid(s_axil_wvalid),
      .wready(s_axil_wready),
      .bresp(s_axil_bresp),
      .bvalid(s_axil_bvalid),
      .bready(s_axil_bready),
      .araddr(s_axil_araddr),
      .arvalid(s_axil_arvalid),
      .arready(s_axil_arready),
      .rdata(s_axil_rdata),
      .rresp(s_axil_rresp),
      .rvalid(s_axil_rvalid),
      .rready(s_axil_rready),
      .done(axil_done),
      .errors(axil_errors)
  );

  tbt_tb_axis_host_drv host_frames (
      .clk(clk),
      .cycle(cycle),
      .in_reset(in_reset),
      .case_dir(case_dir),
      .run_dir(run_dir),
      .tdata(s_axis_host_tdata),
      .tkeep(s_axis_host_tkeep),
      .tlast(s_axis_host_tlast),
      .tuser(s_axis_host_tuser),
      .tvalid(s_axis_host_tvalid),
      .tready(s_axis_host_tready),
      .done(host_done)
  );

  tbt_tb_evt_mon events (
      .clk(clk),
      .cycle(cycle),
      .in_reset(in_reset),
      .run_dir(run_dir),
      .tdata(m_axis_evt_tdata),
      .tvalid(m_axis_evt_tvalid),
      .tlast(m_axis_evt_tlast),
      .tready(m_axis_evt_tready),
      .errors(evt_errors),
      .records(evt_records)
  );

  // Event sink's ready, as scheduled, taking over from the sink's own setting after the first edge
  initial begin
    wait (control_read);
    @(posedge clk);
    foreach (ready_cycle[i]) begin
      while (cycle < ready_cycle[i]) @(posedge clk);
      events.ready_percent = ready_percent[i];
    end
  end

  // Interrupt line, logged at every change
  int   irq_file;
  logic irq_seen;
  initial begin
    irq_file = 0;
    irq_seen = 1'b0;
    wait (run_dir != "");
    irq_file = $fopen({run_dir, "/irq.txt"}, "w");
  end
  always @(posedge clk) begin
    if (irq_file != 0 && !in_reset && irq !== irq_seen) begin
      $fwrite(irq_file, "%0d %0d\n", cycle, irq);
      irq_seen = irq;
    end
  end

  // No port takes a transfer from reset assertion until its release has taken effect: with rst_n
  // high from cycle r, AXI4-Lite may accept in cycle r+3 at the earliest
  int closed_until;
  int closed_errors;
  initial begin
    closed_until  = FIRST_RESET_CYCLES + RESET_SYNC_EDGES;
    closed_errors = 0;
    wait (control_read);
    foreach (reset_release[i]) begin
      while (cycle < reset_assert[i]) @(posedge clk);
      closed_until = reset_release[i] + RESET_SYNC_EDGES;
    end
  end

  always @(posedge clk) begin
    if ((in_reset || cycle < closed_until) && cycle > 2 && (s_axil_awready || s_axil_wready
        || s_axil_arready || s_axil_bvalid || s_axil_rvalid || s_axis_host_tready
        || m_axis_evt_tvalid)) begin
      closed_errors++;
      if (closed_errors <= 4) begin
        $display("FAIL cycle %0d in reset: awready %0d wready %0d arready %0d bvalid %0d", cycle,
                 s_axil_awready, s_axil_wready, s_axil_arready, s_axil_bvalid);
        $display("  rvalid %0d host tready %0d event tvalid %0d", s_axil_rvalid,
                 s_axis_host_tready, m_axis_evt_tvalid);
      end
    end
  end

  // The order port carries idles in the first cycle after a reset's release has taken effect
  always @(posedge clk) begin
    if (cycle == closed_until && cycle > FIRST_RESET_CYCLES + RESET_SYNC_EDGES
        && !(ord_txc == 8'hff && ord_txd == {8{8'h07}})) begin
      closed_errors++;
      $display("FAIL order port cycle %0d: %02x %016x in the first cycle after reset", cycle,
               ord_txc, ord_txd);
    end
  end

  // Reset value of the order port: error words while reset is asserted
  int reset_word_errors;
  initial reset_word_errors = 0;
  always @(posedge clk) begin
    if (in_reset && cycle > 2 && !(ord_txc == 8'hff && ord_txd == {8{8'hfe}})) begin
      reset_word_errors++;
      if (reset_word_errors <= 4) begin
        $display("FAIL order port cycle %0d: %02x %016x during reset", cycle, ord_txc, ord_txd);
      end
    end
  end

  // Risk window requests, the risk gate's parity events and the book's host port, written by the
  // monitors bound into the design
  initial begin
    tbt_tb_probe_pkg::risk_host_file = 0;
    tbt_tb_probe_pkg::risk_parity_file = 0;
    tbt_tb_probe_pkg::book_host_file = 0;
    wait (run_dir != "");
    tbt_tb_probe_pkg::risk_host_file = $fopen({run_dir, "/risk_host.txt"}, "w");
    if (tbt_tb_probe_pkg::risk_host_file == 0) begin
      $fatal(1, "FAIL cannot write %s/risk_host.txt", run_dir);
    end
    tbt_tb_probe_pkg::risk_parity_file = $fopen({run_dir, "/risk_parity.txt"}, "w");
    if (tbt_tb_probe_pkg::risk_parity_file == 0) begin
      $fatal(1, "FAIL cannot write %s/risk_parity.txt", run_dir);
    end
    tbt_tb_probe_pkg::book_host_file = $fopen({run_dir, "/book_host.txt"}, "w");
    if (tbt_tb_probe_pkg::book_host_file == 0) begin
      $fatal(1, "FAIL cannot write %s/book_host.txt", run_dir);
    end
  end

  // The handles are cleared before the close, so a monitor write in the same step is skipped
  task automatic close_probes();
    int file;
    file = tbt_tb_probe_pkg::risk_host_file;
    tbt_tb_probe_pkg::risk_host_file = 0;
    if (file != 0) $fclose(file);
    file = tbt_tb_probe_pkg::risk_parity_file;
    tbt_tb_probe_pkg::risk_parity_file = 0;
    if (file != 0) $fclose(file);
    file = tbt_tb_probe_pkg::book_host_file;
    tbt_tb_probe_pkg::book_host_file = 0;
    if (file != 0) $fclose(file);
  endtask

  // Finish once every source is done and the pipeline has drained
  initial begin
    int total;
    int meta;
    wait (run_dir != "");
    meta = $fopen({run_dir, "/meta.txt"}, "w");
    if (meta == 0) $fatal(1, "FAIL cannot write %s/meta.txt", run_dir);
    $fwrite(meta, "case %s\n", case_dir);
    $fclose(meta);
    wait (control_read);
    wait (feed_a_done && feed_b_done && axil_done && host_done && cycle >= end_cycle);
    repeat (drain_cycles) @(posedge clk);
    total = axil_errors + evt_errors + order_port.errors + reset_word_errors + closed_errors;
    $display("cycles %0d, order frames %0d (%0d aborted), events %0d", cycle, order_port.frames,
             order_port.aborted, evt_records);
    if (total != 0) $fatal(1, "TEST FAILED: %0d testbench errors", total);
    order_port.close_files();
    events.close_files();
    if (irq_file != 0) $fclose(irq_file);
    irq_file = 0;
    close_probes();
    if (post_check != "") begin
      $display("post-check %s %s", post_check, run_dir);
      if ($system({"python3 ", post_check, " ", run_dir}) != 0) begin
        $fatal(1, "TEST FAILED: post-check %s", post_check);
      end
    end
    $display("TEST PASSED");
    $finish;
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle >= max_cycles) $fatal(1, "FAIL watchdog: test still running at cycle %0d", cycle);
  end

endmodule
