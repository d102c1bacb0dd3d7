// Host window of one receive MAC: channel table, maximum length and counters
module tbt_rx_mac_regs
  import tbt_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  tbt_host_req_t                            host_req,
    output tbt_host_rsp_t                            host_rsp,
    output logic            [NUM_CHANNELS-1:0]       chan_valid,
    output logic            [NUM_CHANNELS-1:0][31:0] chan_addr,
    output logic            [NUM_CHANNELS-1:0][15:0] chan_port,
    output logic            [            15:0]       max_frame_len,
    input  tbt_rx_verdict_t                          verdict,
    input  logic                                     ignored_framing,
    input  logic                                     ignored_channel,
    input  logic                                     length_mismatch,
    input  logic                                     late_error
);

  localparam logic [15:0] REG_CHAN_STAGE_ADDR = 16'h0000;
  localparam logic [15:0] REG_CHAN_STAGE_PORT = 16'h0004;
  localparam logic [15:0] REG_CHAN_COMMIT = 16'h0008;
  localparam logic [15:0] REG_MAX_FRAME_LEN = 16'h000C;
  localparam logic [15:0] REG_CHAN_BASE = 16'h0020;
  localparam logic [15:0] REG_COUNT_BASE = 16'h0100;
  localparam int unsigned NUM_COUNTERS = 14;
  localparam logic [15:0] MAX_FRAME_LEN_RESET = 16'h05F2;

  // Counter order in the window
  localparam int unsigned CNT_GOOD = 0;
  localparam int unsigned CNT_BAD = 1;
  localparam int unsigned CNT_FRAMING = 2;
  localparam int unsigned CNT_CHANNEL = 3;
  localparam int unsigned CNT_REASON = 4;
  localparam int unsigned CNT_LENGTH = 12;
  localparam int unsigned CNT_LATE = 13;

  typedef struct packed {
    logic        parity;
    logic        valid;
    logic [31:0] addr;
    logic [15:0] port;
  } chan_entry_t;

  chan_entry_t [NUM_CHANNELS-1:0] chan_q;
  logic [31:0] stage_addr_q;
  logic [16:0] stage_port_q;
  logic [15:0] max_len_q;
  logic [NUM_COUNTERS-1:0][31:0] count_q;
  logic [NUM_COUNTERS-1:0] count_inc;

  logic host_done_q;
  logic [31:0] host_rdata_q;
  logic host_error_q;
  logic host_access;
  logic host_write;
  logic [31:0] read_data;
  logic read_error;
  logic [15:0] chan_offset;
  logic [15:0] count_offset;
  chan_entry_t read_entry;

  assign host_access  = host_req.valid && !host_done_q;
  assign host_write   = host_access && host_req.write;
  assign chan_offset  = host_req.addr - REG_CHAN_BASE;
  assign count_offset = host_req.addr - REG_COUNT_BASE;

  // Staging and commit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_addr_q <= '0;
      stage_port_q <= '0;
      max_len_q <= MAX_FRAME_LEN_RESET;
    end else if (host_write) begin
      if (host_req.addr == REG_CHAN_STAGE_ADDR) begin
        stage_addr_q <= host_req.wdata;
      end
      if (host_req.addr == REG_CHAN_STAGE_PORT) begin
        stage_port_q <= host_req.wdata[16:0];
      end
      if (host_req.addr == REG_MAX_FRAME_LEN) begin
        max_len_q <= host_req.wdata[15:0];
      end
    end
  end

  // Entries are flops, so they reset to invalid with good parity
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_chan
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        chan_q[c] <= '0;
      end else if (host_write && (host_req.addr == REG_CHAN_COMMIT)
                   && (host_req.wdata[CHANNEL_W-1:0] == CHANNEL_W'(c))) begin
        chan_q[c].valid  <= stage_port_q[16];
        chan_q[c].addr   <= stage_addr_q;
        chan_q[c].port   <= stage_port_q[15:0];
        chan_q[c].parity <= parity_of(512'({stage_port_q, stage_addr_q}));
      end
    end

    assign chan_valid[c] = chan_q[c].valid && (chan_q[c].parity == parity_of(
        512'({chan_q[c].valid, chan_q[c].port, chan_q[c].addr})
    ));
    assign chan_addr[c] = chan_q[c].addr;
    assign chan_port[c] = chan_q[c].port;
  end

  assign max_frame_len = max_len_q;

  // Counters; the pulses are registered once to keep them off the parse and port paths
  logic ignored_framing_q;
  logic ignored_channel_q;
  logic length_mismatch_q;
  logic late_error_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ignored_framing_q <= 1'b0;
      ignored_channel_q <= 1'b0;
      length_mismatch_q <= 1'b0;
      late_error_q <= 1'b0;
    end else begin
      ignored_framing_q <= ignored_framing;
      ignored_channel_q <= ignored_channel;
      length_mismatch_q <= length_mismatch;
      late_error_q <= late_error;
    end
  end

  always_comb begin
    count_inc = '0;
    count_inc[CNT_GOOD] = verdict.valid && verdict.good;
    count_inc[CNT_BAD] = verdict.valid && !verdict.good;
    count_inc[CNT_FRAMING] = ignored_framing_q;
    count_inc[CNT_CHANNEL] = ignored_channel_q;
    for (int r = 0; r < 8; r++) begin
      count_inc[CNT_REASON+r] = verdict.valid && verdict.reason[7-r];
    end
    count_inc[CNT_LENGTH] = length_mismatch_q;
    count_inc[CNT_LATE]   = late_error_q;
  end

  for (genvar n = 0; n < NUM_COUNTERS; n++) begin : g_count
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q[n] <= '0;
      end else if (count_inc[n]) begin
        count_q[n] <= count_q[n] + 32'd1;
      end
    end
  end

  // Read mux
  always_comb begin
    read_data  = '0;
    read_error = 1'b0;
    read_entry = chan_q[chan_offset[4:3]];
    if (host_req.addr == REG_CHAN_STAGE_ADDR) begin
      read_data = stage_addr_q;
    end else if (host_req.addr == REG_CHAN_STAGE_PORT) begin
      read_data = {15'd0, stage_port_q};
    end else if (host_req.addr == REG_CHAN_COMMIT) begin
      read_data = '0;
    end else if (host_req.addr == REG_MAX_FRAME_LEN) begin
      read_data = {16'd0, max_len_q};
    end else if ((chan_offset < 16'(8 * NUM_CHANNELS)) && (chan_offset[1:0] == 2'd0)) begin
      read_data = chan_offset[2] ? {15'd0, read_entry.valid, read_entry.port} : read_entry.addr;
      read_error = read_entry.parity !=
          parity_of(512'({read_entry.valid, read_entry.port, read_entry.addr}));
    end else if ((count_offset < 16'(4 * NUM_COUNTERS)) && (count_offset[1:0] == 2'd0)) begin
      for (int n = 0; n < NUM_COUNTERS; n++) begin
        if (count_offset[5:2] == 4'(n)) begin
          read_data = count_q[n];
        end
      end
    end else begin
      read_error = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_done_q  <= 1'b0;
      host_rdata_q <= '0;
      host_error_q <= 1'b0;
    end else begin
      host_done_q <= host_access;
      if (host_access) begin
        host_rdata_q <= host_req.write ? 32'd0 : read_data;
        host_error_q <= host_req.write ? (read_error && (host_req.addr != REG_CHAN_COMMIT)) : read_error;
      end
    end
  end

  assign host_rsp.ready = host_done_q;
  assign host_rsp.rdata = host_rdata_q;
  assign host_rsp.error = host_error_q;

endmodule
