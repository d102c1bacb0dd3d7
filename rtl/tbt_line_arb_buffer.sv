// Buffer context of the merged stream.
// Replay beats of two words are split into words in a four-word queue, and each cycle the part
// takes as many words from its head as the live contexts leave room for. A part that is not taken
// is formed again from the same head, so when a live frame starts it gives up its upper word and
// keeps the lower one.
module tbt_line_arb_buffer
  import tbt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Replay buffer read port of the line being replayed
    input  logic                  rd_valid,
    input  logic [MRG_DATA_W-1:0] rd_data,
    input  logic [ MRG_BYTES-1:0] rd_keep,
    input  logic [  OFFSET_W-1:0] rd_offset,
    input  logic                  rd_sof,
    input  logic                  rd_eof,
    output logic                  rd_ready,

    // Words the next cycle may carry, and what the arbiter adds to every part
    input logic [          1:0] space,
    input logic                 flush,
    input logic                 closing,
    input logic [  EPOCH_W-1:0] epoch,
    input logic                 open,
    input logic [CHANNEL_W-1:0] channel,

    input  logic          ext_arb_ready,
    output tbt_mrg_part_t part,
    output logic          pending,
    output logic          first_load,
    output logic          last_taken
);

  localparam int unsigned DEPTH = 4;

  typedef struct packed {
    logic [XGMII_DATA_W-1:0]   data;
    logic [XGMII_DATA_W/8-1:0] keep;
    logic [OFFSET_W-1:0]       offset;
    logic                      sof;
    logic                      eof;
  } word_t;

  word_t queue_q[DEPTH];
  word_t queue_d[DEPTH];
  logic [2:0] count_q;
  logic [2:0] count_d;
  logic [1:0] shown_q;
  logic [1:0] shown_d;
  tbt_mrg_part_t part_q;
  tbt_mrg_part_t part_d;

  logic taken;
  assign taken = part_q.valid && ext_arb_ready;
  assign pending = part_q.valid && !ext_arb_ready;
  assign last_taken = taken && part_q.eof;
  assign rd_ready = (count_q - (taken ? 3'(shown_q) : 3'd0)) <= 3'd2;

  always_comb begin
    word_t low;
    word_t high;
    logic [1:0] push;
    logic [1:0] take;

    queue_d = queue_q;
    count_d = count_q;
    low = '{
        data: rd_data[XGMII_DATA_W-1:0],
        keep: rd_keep[XGMII_DATA_W/8-1:0],
        offset: rd_offset,
        sof: rd_sof,
        eof: rd_eof && (rd_keep[MRG_BYTES-1:XGMII_DATA_W/8] == '0)
    };
    high = '{
        data: rd_data[MRG_DATA_W-1:XGMII_DATA_W],
        keep: rd_keep[MRG_BYTES-1:XGMII_DATA_W/8],
        offset: rd_offset + OFFSET_W'(8),
        sof: 1'b0,
        eof: rd_eof
    };
    push = '0;
    take = '0;
    part_d = '0;
    first_load = 1'b0;

    // Words taken leave the head
    if (taken) begin
      for (int w = 0; w < DEPTH; w++) begin
        if (w + int'(shown_q) < DEPTH) queue_d[w] = queue_q[w+int'(shown_q)];
      end
      count_d = count_q - 3'(shown_q);
    end

    // One replay beat when its words fit
    if (flush) begin
      count_d = '0;
    end else if (rd_valid && rd_ready) begin
      push = low.eof ? 2'd1 : 2'd2;
      queue_d[count_d[1:0]] = low;
      if (!low.eof) queue_d[count_d[1:0]+2'd1] = high;
      count_d = count_d + 3'(push);
    end

    // The part of the next cycle. A closing part holds no queued word, so it stays as it is until
    // taken.
    if (pending && (shown_q == '0)) begin
      part_d = part_q;
    end else if (closing) begin
      part_d = '{
          valid: 1'b1,
          data: '0,
          keep: '0,
          offset: '0,
          sof: 1'b0,
          eof: 1'b1,
          channel: channel,
          epoch: epoch,
          open: 1'b0,
          replay: 1'b1
      };
      count_d = '0;
    end else if ((count_d != '0) && (space != '0)) begin
      take = ((space >= 2'd2) && (count_d >= 3'd2) && !queue_d[0].eof) ? 2'd2 : 2'd1;
      part_d = '{
          valid: 1'b1,
          data: {(take == 2'd2) ? queue_d[1].data : '0, queue_d[0].data},
          keep: {(take == 2'd2) ? queue_d[1].keep : '0, queue_d[0].keep},
          offset: queue_d[0].offset,
          sof: queue_d[0].sof,
          eof: (take == 2'd2) ? queue_d[1].eof : queue_d[0].eof,
          channel: channel,
          epoch: epoch,
          open: open,
          replay: 1'b1
      };
      first_load = queue_d[0].sof;
    end
    shown_d = take;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      shown_q <= '0;
      part_q  <= '0;
    end else begin
      count_q <= count_d;
      shown_q <= shown_d;
      part_q  <= part_d;
    end
  end

  // Queued words carry no control state of their own
  always_ff @(posedge clk) begin
    queue_q <= queue_d;
  end

  assign part = part_q;

endmodule
