// Order port monitor: frame checks, word log and a pcap of every captured frame
`timescale 1ps / 1ps
module tbt_tb_xgmii_mon (
    input     logic         clk,
    input var int           cycle,
    input     logic         in_reset,
    input     logic  [63:0] txd,
    input     logic  [ 7:0] txc,
    input var string        run_dir
);

  localparam int MAX_FRAME = 16384;
  localparam logic [7:0] IDLE = 8'h07;
  localparam logic [7:0] START = 8'hfb;
  localparam logic [7:0] TERM = 8'hfd;
  localparam logic [7:0] ERROR = 8'hfe;

  int words_file;
  int frames_file;
  int pcap_file;
  int errors;
  int frames;
  int aborted;
  bit in_frame;
  bit frame_error;
  int start_cycle;
  int length;
  logic [7:0] frame_bytes[MAX_FRAME];

  function automatic void put_le32(int fd, int unsigned value);
    for (int i = 0; i < 4; i++) $fwrite(fd, "%c", value[8*i+:8]);
  endfunction

  function automatic void put_le16(int fd, int unsigned value);
    for (int i = 0; i < 2; i++) $fwrite(fd, "%c", value[8*i+:8]);
  endfunction

  function automatic void open_files(string dir);
    words_file  = $fopen({dir, "/ord_words.txt"}, "w");
    frames_file = $fopen({dir, "/ord_frames.txt"}, "w");
    pcap_file   = $fopen({dir, "/orders.pcap"}, "wb");
    if (words_file == 0 || frames_file == 0 || pcap_file == 0) begin
      $fatal(1, "FAIL cannot write order captures in %s", dir);
    end
    put_le32(pcap_file, 32'ha1b23c4d);
    put_le16(pcap_file, 2);
    put_le16(pcap_file, 4);
    put_le32(pcap_file, 0);
    put_le32(pcap_file, 0);
    put_le32(pcap_file, 65535);
    put_le32(pcap_file, 1);
  endfunction

  function automatic void fault(string what);
    errors++;
    $display("FAIL order port cycle %0d: %s", cycle, what);
  endfunction

  // Stamp in ns from the cycle count at 2.56 ns a cycle
  function automatic void close_frame(bit is_abort);
    longint unsigned stamp;
    if (pcap_file == 0) return;
    stamp = (longint'(start_cycle) * 256) / 100;
    frames++;
    if (is_abort) aborted++;
    $fwrite(frames_file, "%0d %0d %0d\n", start_cycle, length, is_abort);
    put_le32(pcap_file, 32'(stamp / 64'd1000000000));
    put_le32(pcap_file, 32'(stamp % 64'd1000000000));
    put_le32(pcap_file, length);
    put_le32(pcap_file, length);
    for (int i = 0; i < length; i++) $fwrite(pcap_file, "%c", frame_bytes[i]);
    $fflush(pcap_file);
  endfunction

  initial begin
    errors   = 0;
    frames   = 0;
    aborted  = 0;
    in_frame = 1'b0;
    length   = 0;
    wait (run_dir != "");
    open_files(run_dir);
  end

  always @(posedge clk) begin
    if (words_file != 0 && !(txc == 8'hff && txd == {8{IDLE}})) begin
      $fwrite(words_file, "%0d %02x %016x %0d\n", cycle, txc, txd, in_reset);
    end

    if (!in_reset && words_file != 0) begin
      for (int lane = 0; lane < 8; lane++) begin
        logic [7:0] value;
        value = txd[8*lane+:8];
        if (!in_frame) begin
          if (txc[lane] && value == START) begin
            if (lane != 0) fault($sformatf("start in lane %0d", lane));
            if (txc[7:1] != 7'd0 || txd[63:8] != 56'hd5_5555_5555_5555) begin
              fault("bad preamble or SFD");
            end
            in_frame = 1'b1;
            frame_error = 1'b0;
            start_cycle = cycle;
            length = 0;
            break;
          end else if (!txc[lane] || !(value == IDLE || value == ERROR)) begin
            fault($sformatf("byte %02x outside a frame", value));
          end
        end else if (txc[lane]) begin
          if (value == TERM) begin
            close_frame(frame_error);
            in_frame = 1'b0;
          end else if (value == ERROR) begin
            frame_error = 1'b1;
          end else if (value == IDLE) begin
            if (!frame_error) fault("frame ended without /T/ or /E/");
            close_frame(1'b1);
            in_frame = 1'b0;
          end else begin
            fault($sformatf("control %02x inside a frame", value));
          end
        end else if (length < MAX_FRAME) begin
          frame_bytes[length] = value;
          length++;
        end else begin
          fault("frame longer than the capture buffer");
        end
      end
    end else if (in_reset && in_frame) begin
      close_frame(1'b1);
      in_frame = 1'b0;
    end
  end

  function automatic void close_files();
    if (words_file != 0) begin
      $fclose(words_file);
      $fclose(frames_file);
      $fclose(pcap_file);
    end
    words_file  = 0;
    frames_file = 0;
    pcap_file   = 0;
  endfunction

  final close_files();

endmodule
