// Host frame source on AXI4-Stream, from a beat file written by the stimulus generator
`timescale 1ps / 1ps
module tbt_tb_axis_host_drv (
    input     logic         clk,
    input var int           cycle,
    input     logic         in_reset,
    input var string        case_dir,
    input var string        run_dir,
    output    logic  [63:0] tdata,
    output    logic  [ 7:0] tkeep,
    output    logic         tlast,
    output    logic  [ 2:0] tuser,
    output    logic         tvalid,
    input     logic         tready,
    output    logic         done
);

  string path;
  int file;
  int log_file;
  int code;
  int at;
  int beats;
  logic [2:0] user;
  logic [7:0] keep;
  logic [63:0] data;
  int resume;
  string line;
  bit cut;

  // Next line that is not a comment
  function automatic bit next_line(output string text);
    while ($fgets(
        text, file
    ) > 0) begin
      if (text.len() > 0 && text[0] != "#" && text != "\n") return 1'b1;
    end
    return 1'b0;
  endfunction

  initial begin
    tdata  = '0;
    tkeep  = '0;
    tlast  = 1'b0;
    tuser  = '0;
    tvalid = 1'b0;
    done   = 1'b0;
    file   = 0;
    wait (case_dir != "" && run_dir != "");
    path = {case_dir, "/host.txt"};
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "FAIL cannot open host frame file %s", path);
    log_file = $fopen({run_dir, "/host_log.txt"}, "w");
    @(posedge clk);
    while (next_line(
        line
    )) begin
      code = $sscanf(line, "H %d %h %d", at, user, beats);
      if (code != 3) $fatal(1, "FAIL bad host frame line in %s: %s", path, line);
      // Idle is written only while waiting, so no variable takes two writes in one step
      while (cycle < at - 1) begin
        tvalid <= 1'b0;
        tlast  <= 1'b0;
        @(posedge clk);
      end
      // A frame that reset cuts is given up, and its remaining beats are skipped
      cut = 1'b0;
      for (int beat = 0; beat < beats; beat++) begin
        if (!next_line(line) || $sscanf(line, "%h %h", keep, data) != 2) begin
          $fatal(1, "FAIL truncated host frame file %s", path);
        end
        // A beat line may end with the first cycle in which that beat is offered. Verilator
        // returns -1 rather than 2 when the line has no third field.
        if ($sscanf(line, "%h %h %d", keep, data, resume) != 3) resume = 0;
        if (cut) continue;
        while (cycle < resume - 1) begin
          tvalid <= 1'b0;
          tlast  <= 1'b0;
          @(posedge clk);
          if (in_reset) cut = 1'b1;
        end
        if (cut) begin
          $fwrite(log_file, "%0d cut %0d\n", cycle, beat);
          while (in_reset) @(posedge clk);
          continue;
        end
        tdata  <= data;
        tkeep  <= keep;
        tuser  <= user;
        tlast  <= (beat == beats - 1);
        tvalid <= 1'b1;
        do begin
          @(posedge clk);
          if (in_reset) cut = 1'b1;
        end while (!tready && !cut);
        if (cut) begin
          tvalid <= 1'b0;
          tlast  <= 1'b0;
          $fwrite(log_file, "%0d cut %0d\n", cycle, beat);
          while (in_reset) @(posedge clk);
          continue;
        end
        if (beat == 0) $fwrite(log_file, "%0d %0d\n", cycle, user);
      end
    end
    tvalid <= 1'b0;
    tlast  <= 1'b0;
    if (file != 0) $fclose(file);
    $fflush(log_file);
    done = 1'b1;
  end

endmodule
