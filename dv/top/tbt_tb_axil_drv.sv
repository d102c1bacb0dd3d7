// AXI4-Lite master running a register script, one access a line, in order. A line waits for every
// earlier access to be answered before it is offered, except N and M lines, writes offered as soon
// as the access before them has been handshaken, and Y lines, reads offered in the same way. We take
// the responses of offered accesses later, in the order of their handshakes. M, V and Y lines accept
// either response and leave it to the post-check.
`timescale 1ps / 1ps
module tbt_tb_axil_drv #(
    parameter int ADDR_W = 20
) (
    input     logic               clk,
    input var int                 cycle,
    input     logic               in_reset,
    input var string              case_dir,
    input var string              run_dir,
    output    logic  [ADDR_W-1:0] awaddr,
    output    logic               awvalid,
    input     logic               awready,
    output    logic  [      31:0] wdata,
    output    logic  [       3:0] wstrb,
    output    logic               wvalid,
    input     logic               wready,
    input     logic  [       1:0] bresp,
    input     logic               bvalid,
    output    logic               bready,
    output    logic  [ADDR_W-1:0] araddr,
    output    logic               arvalid,
    input     logic               arready,
    input     logic  [      31:0] rdata,
    input     logic  [       1:0] rresp,
    input     logic               rvalid,
    output    logic               rready,
    output    logic               done,
    output    int                 errors
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int ACCESS_TIMEOUT = 2000;
  // An offered write can sit behind a book access that waits for a gap in the feed
  localparam int OFFERED_TIMEOUT = 20000;

  typedef struct {
    logic [31:0] address;
    logic [31:0] value;
    bit judged;
  } offered_t;

  string path;
  string line;
  string op;
  int file;
  int log_file;
  int handshake_file;
  int offer_file;
  int at;
  int limit;
  int fields;
  logic [31:0] address;
  logic [31:0] value;
  logic [31:0] expect_value;
  logic [31:0] mask;
  logic [31:0] read_value;
  logic [1:0] response;
  bit abandoned;
  logic bready_wait;
  logic bready_offered;
  logic rready_wait;
  logic rready_offered;
  offered_t offered[$];
  offered_t answered;
  logic [31:0] read_offered[$];
  int offered_waited;
  int read_waited;
  bit stray_seen;
  realtime valid_dropped = -1.0;

  assign bready = bready_wait || bready_offered;
  assign rready = rready_wait || rready_offered;

  function automatic void fault(string what);
    errors++;
    $display("FAIL register access cycle %0d: %s", cycle, what);
  endfunction

  // One clock edge. Responses of offered writes are taken here in the order of their handshakes,
  // and a response with no write outstanding is an error.
  task automatic tick();
    @(posedge clk);
    if (in_reset) begin
      while (offered.size() != 0) begin
        answered = offered.pop_front();
        $fwrite(log_file, "%0d A %05x\n", cycle, answered.address);
        fault($sformatf("write %05x cut by reset", answered.address));
      end
      while (read_offered.size() != 0) begin
        $fwrite(log_file, "%0d A %05x\n", cycle, read_offered.pop_front());
        fault("offered read cut by reset");
      end
      bready_offered <= 1'b0;
      rready_offered <= 1'b0;
      return;
    end
    if (bvalid && !bready) begin
      if (!stray_seen) fault("write response with no write outstanding");
      stray_seen = 1'b1;
    end
    if (read_offered.size() != 0) take_read();
    if (offered.size() == 0) return;
    if (bvalid && bready_offered) begin
      answered = offered.pop_front();
      $fwrite(log_file, "%0d W %05x %08x %0d\n", cycle + 1, answered.address, answered.value,
              bresp);
      if (bresp != RESP_OKAY && !answered.judged) begin
        fault($sformatf("write %05x answered %0d", answered.address, bresp));
      end
      offered_waited = 0;
      bready_offered <= offered.size() != 0;
    end else begin
      offered_waited++;
      if (offered_waited > OFFERED_TIMEOUT) begin
        $fatal(1, "FAIL AXI4-Lite write to %05x got no response", offered[0].address);
      end
    end
  endtask

  // Data of an offered read, logged with its response for the post-check
  task automatic take_read();
    if (rvalid && rready_offered) begin
      $fwrite(log_file, "%0d R %05x %08x %0d\n", cycle + 1, read_offered.pop_front(), rdata, rresp);
      read_waited = 0;
      rready_offered <= 1'b0;
    end else begin
      read_waited++;
      if (read_waited > OFFERED_TIMEOUT) begin
        $fatal(1, "FAIL AXI4-Lite read of %05x got no data", read_offered[0]);
      end
    end
  endtask

  task automatic settle_offered();
    while (offered.size() != 0 || read_offered.size() != 0) tick();
  endtask

  // One offered read at a time, so its data cannot be confused with a later one
  task automatic offer_read(input logic [31:0] addr);
    int waited;
    if (read_offered.size() != 0) $fatal(1, "FAIL second offered read of %05x", addr);
    $fwrite(offer_file, "%0d Y %05x\n", cycle, addr);
    araddr  <= addr[ADDR_W-1:0];
    arvalid <= 1'b1;
    waited = 0;
    do begin
      tick();
      if (in_reset) begin
        give_up();
        return;
      end
      waited++;
      if (waited > ACCESS_TIMEOUT) $fatal(1, "FAIL AXI4-Lite read of %05x not accepted", addr);
    end while (!arready);
    arvalid <= 1'b0;
    $fwrite(offer_file, "%0d T %05x\n", cycle, addr);
    read_waited = 0;
    read_offered.push_back(addr);
    rready_offered <= 1'b1;
  endtask

  task automatic offer_write(input logic [31:0] addr, input logic [31:0] data, input bit judged);
    bit aw_done;
    bit w_done;
    int waited;
    int patience;
    patience = held_outstanding() ? OFFERED_TIMEOUT : ACCESS_TIMEOUT;
    // A second nonblocking write of a variable in one time step is lost here in the Verilator
    // build, so a write offered in the step that dropped the valids before it waits one cycle.
    if (valid_dropped == $realtime) tick();
    $fwrite(offer_file, "%0d %s %05x\n", cycle, judged ? "M" : "N", addr);
    awaddr  <= addr[ADDR_W-1:0];
    wdata   <= data;
    wstrb   <= 4'hf;
    awvalid <= 1'b1;
    wvalid  <= 1'b1;
    aw_done = 1'b0;
    w_done  = 1'b0;
    waited  = 0;
    do begin
      tick();
      if (in_reset) begin
        give_up();
        return;
      end
      if (awvalid && awready) begin
        aw_done = 1'b1;
        awvalid <= 1'b0;
        valid_dropped = $realtime;
      end
      if (wvalid && wready) begin
        w_done = 1'b1;
        wvalid <= 1'b0;
        valid_dropped = $realtime;
      end
      waited++;
      if (waited > patience) $fatal(1, "FAIL AXI4-Lite write to %05x not accepted", addr);
    end while (!(aw_done && w_done));
    $fwrite(handshake_file, "%0d %05x %08x\n", cycle, addr, data);
    if (offered.size() == 0) offered_waited = 0;
    offered.push_back('{address: addr, value: data, judged: judged});
    bready_offered <= 1'b1;
  endtask

  // An access that reset cuts is given up: valids drop and the driver waits for the reset to end
  task automatic give_up();
    awvalid <= 1'b0;
    wvalid <= 1'b0;
    bready_wait <= 1'b0;
    arvalid <= 1'b0;
    rready_wait <= 1'b0;
    abandoned = 1'b1;
    while (in_reset) @(posedge clk);
  endtask

  // An access whose answer the post-check judges may be held by the feeds, so the accesses offered
  // behind it wait longer before we give up
  function automatic bit held_outstanding();
    foreach (offered[i]) if (offered[i].judged) return 1'b1;
    return read_offered.size() != 0;
  endfunction

  task automatic write_access(input logic [31:0] addr, input logic [31:0] data, input int patience,
                              output logic [1:0] resp);
    bit aw_done;
    bit w_done;
    int waited;
    awaddr <= addr[ADDR_W-1:0];
    wdata <= data;
    wstrb <= 4'hf;
    awvalid <= 1'b1;
    wvalid <= 1'b1;
    bready_wait <= 1'b1;
    aw_done = 1'b0;
    w_done  = 1'b0;
    waited  = 0;
    do begin
      tick();
      if (in_reset) begin
        give_up();
        return;
      end
      if (awvalid && awready) begin
        aw_done = 1'b1;
        awvalid <= 1'b0;
      end
      if (wvalid && wready) begin
        w_done = 1'b1;
        wvalid <= 1'b0;
      end
      waited++;
      if (waited > ACCESS_TIMEOUT) $fatal(1, "FAIL AXI4-Lite write to %05x not accepted", addr);
    end while (!(aw_done && w_done));
    if (handshake_file != 0) $fwrite(handshake_file, "%0d %05x %08x\n", cycle, addr, data);
    while (!bvalid) begin
      tick();
      if (in_reset) begin
        give_up();
        return;
      end
      waited++;
      if (waited > patience) $fatal(1, "FAIL AXI4-Lite write to %05x got no response", addr);
    end
    resp = bresp;
    bready_wait <= 1'b0;
    tick();
  endtask

  // A response can only be seen on the edge after the address was taken
  task automatic read_access(input logic [31:0] addr, output logic [31:0] data,
                             output logic [1:0] resp);
    int waited;
    araddr <= addr[ADDR_W-1:0];
    arvalid <= 1'b1;
    rready_wait <= 1'b1;
    waited = 0;
    do begin
      tick();
      if (in_reset) begin
        give_up();
        return;
      end
      waited++;
      if (waited > ACCESS_TIMEOUT) $fatal(1, "FAIL AXI4-Lite read of %05x not accepted", addr);
    end while (!arready);
    arvalid <= 1'b0;
    while (!rvalid) begin
      tick();
      if (in_reset) begin
        give_up();
        return;
      end
      waited++;
      if (waited > ACCESS_TIMEOUT) $fatal(1, "FAIL AXI4-Lite read of %05x got no data", addr);
    end
    data = rdata;
    resp = rresp;
    rready_wait <= 1'b0;
    tick();
  endtask

  initial begin
    awaddr = '0;
    awvalid = 1'b0;
    wdata = '0;
    wstrb = '0;
    wvalid = 1'b0;
    bready_wait = 1'b0;
    bready_offered = 1'b0;
    offered_waited = 0;
    stray_seen = 1'b0;
    araddr = '0;
    arvalid = 1'b0;
    rready_wait = 1'b0;
    rready_offered = 1'b0;
    read_waited = 0;
    done = 1'b0;
    errors = 0;
    file = 0;
    log_file = 0;
    handshake_file = 0;
    offer_file = 0;
    wait (case_dir != "" && run_dir != "");
    path = {case_dir, "/axil.txt"};
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "FAIL cannot open register script %s", path);
    log_file = $fopen({run_dir, "/axil_log.txt"}, "w");
    // Cycle in which each write's address and data have both been taken
    handshake_file = $fopen({run_dir, "/axil_handshakes.txt"}, "w");
    // Cycle in which each access was first offered, and each offered read's address handshake
    offer_file = $fopen({run_dir, "/axil_offers.txt"}, "w");
    @(posedge clk);
    while (file != 0 && $fgets(
        line, file
    ) > 0) begin
      fields = $sscanf(line, "%s %d %h %h %h %d", op, at, address, value, mask, limit);
      if (fields < 3 || op == "#") continue;
      while (cycle < at - 1) tick();
      if (op != "N" && op != "M" && op != "Y") settle_offered();
      case (op)
        "N", "M": begin
          abandoned = 1'b0;
          offer_write(address, value, op == "M");
          if (abandoned) begin
            $fwrite(log_file, "%0d A %05x\n", cycle, address);
            fault($sformatf("write %05x cut by reset", address));
          end
        end
        "Y": begin
          abandoned = 1'b0;
          offer_read(address);
          if (abandoned) begin
            $fwrite(log_file, "%0d A %05x\n", cycle, address);
            fault($sformatf("read %05x cut by reset", address));
          end
        end
        "W", "E", "Z", "V": begin
          $fwrite(offer_file, "%0d %s %05x\n", cycle, op, address);
          abandoned = 1'b0;
          write_access(address, value, op == "V" ? OFFERED_TIMEOUT : ACCESS_TIMEOUT, response);
          if (abandoned) begin
            $fwrite(log_file, "%0d A %05x\n", cycle, address);
            if (op != "Z") fault($sformatf("write %05x cut by reset", address));
            continue;
          end
          $fwrite(log_file, "%0d W %05x %08x %0d\n", cycle, address, value, response);
          if (op == "W" && response != RESP_OKAY) begin
            fault($sformatf("write %05x answered %0d", address, response));
          end
          if (op == "E" && response != RESP_SLVERR) begin
            fault($sformatf("write %05x should answer SLVERR, got %0d", address, response));
          end
        end
        "R", "L", "X": begin
          $fwrite(offer_file, "%0d %s %05x\n", cycle, op, address);
          abandoned = 1'b0;
          read_access(address, read_value, response);
          if (abandoned) begin
            $fwrite(log_file, "%0d A %05x\n", cycle, address);
            if (op != "L") fault($sformatf("read %05x cut by reset", address));
            continue;
          end
          $fwrite(log_file, "%0d R %05x %08x %0d\n", cycle, address, read_value, response);
          if (op == "R" && (response != RESP_OKAY || ((read_value ^ value) & mask) != 0)) begin
            fault($sformatf(
                  "read %05x gave %08x resp %0d, expected %08x mask %08x",
                  address,
                  read_value,
                  response,
                  value,
                  mask
                  ));
          end
          if (op == "X" && response != RESP_SLVERR) begin
            fault($sformatf("read %05x should answer SLVERR, got %0d", address, response));
          end
        end
        "P": begin
          expect_value = value;
          do begin
            read_access(address, read_value, response);
            limit--;
          end while (((read_value ^ expect_value) & mask) != 0 && limit > 0);
          $fwrite(log_file, "%0d R %05x %08x %0d\n", cycle, address, read_value, response);
          if (((read_value ^ expect_value) & mask) != 0) begin
            fault($sformatf("poll of %05x stuck at %08x", address, read_value));
          end
        end
        default: fault($sformatf("unknown script line: %s", line));
      endcase
    end
    settle_offered();
    if (file != 0) $fclose(file);
    $fflush(log_file);
    $fflush(handshake_file);
    $fflush(offer_file);
    done = 1'b1;
  end

endmodule
