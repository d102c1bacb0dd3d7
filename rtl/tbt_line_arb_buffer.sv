// Buffer context of the merged stream.
// It replays one held frame at a time, chosen by the arbiter, and gives the frame an epoch id at
// its first part unless the frame is already known good. Replay beats of two words are split into
// words in a four-word queue, and each cycle the part takes as many words from its head as the
// live contexts leave room for. A part that is not taken is formed again from the same head, so
// when a live frame starts it gives up its upper word and keeps the lower one.
module tbt_line_arb_buffer
  import tbt_pkg::*;
#(
    parameter int unsigned SLOT_W = 4
) (
    input logic clk,
    input logic rst_n,

    // Replay offered by the arbiter, and the verdict of the frame being replayed
    input logic                 offer,
    input logic                 offer_line,
    input logic [   SLOT_W-1:0] offer_slot,
    input logic [CHANNEL_W-1:0] offer_channel,
    input logic                 verdict,
    input logic                 verdict_good,
    input logic                 known_good,

    // Id for the first part, lowest free after the live starts of this cycle
    input logic [EPOCH_W-1:0] epoch_offer,

    // Replay buffer read port of the line being replayed
    input  logic                  rd_valid,
    input  logic [MRG_DATA_W-1:0] rd_data,
    input  logic [ MRG_BYTES-1:0] rd_keep,
    input  logic [  OFFSET_W-1:0] rd_offset,
    input  logic                  rd_sof,
    input  logic                  rd_eof,
    output logic                  rd_start,
    output logic                  rd_abort,
    output logic                  rd_ready,

    // Words the next cycle may carry
    input logic [1:0] space,

    input  logic          ext_arb_ready,
    output tbt_mrg_part_t part,

    // State for the arbiter and its broadcast
    output logic                         busy,
    output logic         [CHANNEL_W-1:0] channel,
    output logic                         line,
    output logic         [   SLOT_W-1:0] slot,
    output logic                         has_id,
    output logic         [  EPOCH_W-1:0] epoch,
    output tbt_verdict_t                 shown,
    output logic                         close,
    output logic                         release_slot,
    output logic                         first_shown,
    output logic         [  EPOCH_W-1:0] first_epoch
);

  // Frame being replayed
  logic active_q;
  logic active_d;
  logic line_q;
  logic [SLOT_W-1:0] slot_q;
  logic [CHANNEL_W-1:0] channel_q;
  logic seen_q;
  logic seen_d;
  logic done_q;
  logic done_d;
  logic open_q;
  logic open_a;
  logic open_d;
  logic [EPOCH_W-1:0] epoch_q;
  logic [EPOCH_W-1:0] epoch_d;
  logic abort_q;
  logic abort_d;
  logic close_q;
  logic close_d;

  logic flush;
  logic closing;
  logic load_ok;
  logic first_load;
  logic pending;
  logic last_taken;
  logic part_open;
  logic [EPOCH_W-1:0] part_epoch;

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
  logic room;
  logic pop;
  assign taken = part_q.valid && ext_arb_ready;
  assign pending = part_q.valid && !ext_arb_ready;
  assign last_taken = taken && part_q.eof;
  assign room = (count_q - (taken ? 3'(shown_q) : 3'd0)) <= 3'd2;
  assign pop = load_ok && rd_valid && room;
  assign rd_ready = pop;

  // Control: start, close, cut short
  always_comb begin
    active_d = active_q;
    done_d = done_q;
    open_a = open_q;
    abort_d = abort_q;
    close_d = 1'b0;
    close = close_q;
    release_slot = 1'b0;
    shown = '0;
    flush = 1'b0;
    closing = 1'b0;
    load_ok = 1'b0;
    rd_start = 1'b0;
    rd_abort = 1'b0;

    if (close_q) begin
      if (open_q) shown.good[epoch_q] = 1'b1;
      open_a   = 1'b0;
      active_d = 1'b0;
    end

    // A good verdict after the last part is taken closes at once
    if (active_q && verdict) begin
      if (verdict_good && done_q) begin
        close = 1'b1;
        if (open_q) shown.good[epoch_q] = 1'b1;
        open_a   = 1'b0;
        active_d = 1'b0;
      end else if (!verdict_good && !seen_q) begin
        // Nothing of the frame was shown, so it leaves no trace on the stream
        rd_abort = 1'b1;
        flush = 1'b1;
        active_d = 1'b0;
        release_slot = 1'b1;
      end else if (!verdict_good) begin
        abort_d = 1'b1;
      end
    end

    // A replay cut short by its verdict ends with an empty closing part once nothing of it waits
    // for the extractor. Its bad verdict is broadcast in that cycle, so no payload of the epoch is
    // taken after it.
    if (active_q && abort_d && !pending) begin
      if (open_q) shown.bad[epoch_q] = 1'b1;
      closing = !done_q && !last_taken;
      flush = 1'b1;
      rd_abort = 1'b1;
      abort_d = 1'b0;
      open_a = 1'b0;
      active_d = 1'b0;
      release_slot = 1'b1;
    end else if (active_q && active_d && !abort_d) begin
      load_ok = 1'b1;
      // A closing part of the replay before may still be taken after this one started
      if (last_taken && seen_q) begin
        done_d = 1'b1;
        if (known_good) close_d = 1'b1;
      end
    end

    // A new replay waits until the closing part before it has been taken
    if (offer && !busy && !close_q) begin
      rd_start = 1'b1;
      flush = 1'b1;
      active_d = 1'b1;
      done_d = 1'b0;
      open_a = 1'b0;
      abort_d = 1'b0;
    end
  end

  // The first part takes the offered id unless the frame is known good by then
  always_comb begin
    seen_d = seen_q;
    open_d = open_a;
    epoch_d = epoch_q;
    first_shown = 1'b0;
    if (rd_start) begin
      seen_d  = 1'b0;
      epoch_d = '0;
    end else if (load_ok && first_load && !seen_q) begin
      seen_d = 1'b1;
      open_d = !known_good;
      epoch_d = known_good ? '0 : epoch_offer;
      first_shown = 1'b1;
    end
  end
  assign first_epoch = epoch_d;
  assign part_open   = seen_q ? open_a : !known_good;
  assign part_epoch  = seen_q ? epoch_q : (known_good ? '0 : epoch_offer);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      line_q <= 1'b0;
      slot_q <= '0;
      channel_q <= '0;
      seen_q <= 1'b0;
      done_q <= 1'b0;
      open_q <= 1'b0;
      epoch_q <= '0;
      abort_q <= 1'b0;
      close_q <= 1'b0;
    end else begin
      active_q <= active_d;
      seen_q   <= seen_d;
      done_q   <= done_d;
      open_q   <= open_d;
      epoch_q  <= epoch_d;
      abort_q  <= abort_d;
      close_q  <= close_d;
      if (rd_start) begin
        line_q <= offer_line;
        slot_q <= offer_slot;
        channel_q <= offer_channel;
      end
    end
  end

  // A closing part still waiting for the extractor keeps its channel
  assign busy = active_q || part_q.valid;
  assign channel = active_q ? channel_q : part_q.channel;
  assign line = line_q;
  assign slot = slot_q;
  assign has_id = open_q;
  assign epoch = epoch_q;

  // Queue and part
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
    end else if (pop) begin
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
          channel: channel_q,
          epoch: epoch_q,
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
          channel: channel_q,
          epoch: part_epoch,
          open: part_open,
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
