// XGMII source for one feed line, replaying a word file from the stimulus generator
`timescale 1ps / 1ps
module tbt_tb_xgmii_src #(
    parameter string FILE_NAME = "feed_a.txt"
) (
    input     logic         clk,
    input var int           cycle,
    input var string        case_dir,
    output    logic  [63:0] rxd,
    output    logic  [ 7:0] rxc,
    output    logic         done
);

  localparam logic [63:0] IDLE_WORD = {8{8'h07}};

  string path;
  int file;
  int code;
  int start;
  int count;
  int words_sent;
  logic [7:0] ctrl;
  logic [63:0] data;
  string line;

  // Next line that is not a comment
  function automatic bit next_line(output string text);
    while ($fgets(
        text, file
    ) > 0) begin
      if (text.len() > 0 && text[0] != "#" && text != "\n") return 1'b1;
    end
    return 1'b0;
  endfunction

  // Word c goes out on the edge that ends cycle c-1, so the port shows it in cycle c
  initial begin
    rxd = IDLE_WORD;
    rxc = 8'hff;
    done = 1'b0;
    words_sent = 0;
    file = 0;
    wait (case_dir != "");
    path = {case_dir, "/", FILE_NAME};
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "FAIL cannot open feed stimulus %s", path);
    @(posedge clk);
    while (next_line(
        line
    )) begin
      code = $sscanf(line, "F %d %d", start, count);
      if (code != 2) $fatal(1, "FAIL bad feed stimulus line in %s: %s", path, line);
      if (start - 1 < cycle) begin
        $fatal(1, "FAIL %s frame for cycle %0d comes too late (cycle %0d)", FILE_NAME, start,
               cycle);
      end
      // Idle is written only while waiting, so no variable takes two writes in one step
      while (cycle < start - 1) begin
        rxd <= IDLE_WORD;
        rxc <= 8'hff;
        @(posedge clk);
      end
      for (int word = 0; word < count; word++) begin
        if (!next_line(line) || $sscanf(line, "%h %h", ctrl, data) != 2) begin
          $fatal(1, "FAIL truncated feed stimulus %s", path);
        end
        rxd <= data;
        rxc <= ctrl;
        words_sent++;
        @(posedge clk);
      end
    end
    rxd <= IDLE_WORD;
    rxc <= 8'hff;
    if (file != 0) $fclose(file);
    done = 1'b1;
  end

endmodule
