// Event stream sink with random backpressure; logs every four-beat record
`timescale 1ps / 1ps
module tbt_tb_evt_mon (
    input     logic         clk,
    input var int           cycle,
    input     logic         in_reset,
    input var string        run_dir,
    input     logic  [63:0] tdata,
    input     logic         tvalid,
    input     logic         tlast,
    output    logic         tready,
    output    int           errors,
    output    int           records
);

  localparam int RECORD_BEATS = 4;

  int log_file;
  int ready_percent;
  int beat;
  int cut_records;
  logic [63:0] record[RECORD_BEATS];

  function automatic void fault(string what);
    errors++;
    $display("FAIL event stream cycle %0d: %s", cycle, what);
  endfunction

  initial begin
    tready = 1'b0;
    errors = 0;
    records = 0;
    beat = 0;
    cut_records = 0;
    log_file = 0;
    if (!$value$plusargs("evt_ready_percent=%d", ready_percent)) ready_percent = 70;
    wait (run_dir != "");
    log_file = $fopen({run_dir, "/events.txt"}, "w");
  end

  // A record cut by reset is dropped whole, so the next one starts at its first beat
  always @(posedge clk) begin
    if (in_reset && beat != 0) begin
      cut_records++;
      $display("event record cut by reset at cycle %0d after %0d beats", cycle, beat);
      beat = 0;
    end
    if (tvalid && tready && !in_reset) begin
      record[beat] = tdata;
      if (tlast != (beat == RECORD_BEATS - 1)) begin
        fault($sformatf("tlast %0d on beat %0d", tlast, beat));
      end
      if (tlast || beat == RECORD_BEATS - 1) begin
        if (log_file != 0) begin
          $fwrite(log_file, "%0d %016x %016x %016x %016x\n", cycle, record[0], record[1],
                  record[2], record[3]);
        end
        records++;
        beat = 0;
      end else begin
        beat++;
      end
    end
    tready <= ($urandom_range(99) < ready_percent);
  end

  function automatic void close_files();
    if (log_file != 0) $fclose(log_file);
    log_file = 0;
  endfunction

  final close_files();

endmodule
