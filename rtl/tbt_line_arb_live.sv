// Live context of one feed line.
// A frame started here passes word by word, one cycle after the receive MAC shows it, from its sof
// to its eof. The arbiter decides the start and hands in the epoch id. Once the id is given back
// the rest of the frame still runs through with open clear, and with keep zero if it is blanked.
// A blanked frame no longer carries its channel, so the channel's next frame may start elsewhere.
module tbt_line_arb_live
  import tbt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input tbt_rx_beat_t               beat,
    input logic                       start,
    input logic         [EPOCH_W-1:0] start_epoch,
    input logic                       release_id,
    input logic                       blank,

    output tbt_mrg_part_t                 part,
    output logic                          hold_next,
    output logic                          in_frame,
    output logic                          blanked,
    output logic                          has_id,
    output logic          [  EPOCH_W-1:0] epoch,
    output logic          [CHANNEL_W-1:0] frame_channel
);

  logic in_frame_q;
  logic has_id_q;
  logic blank_q;
  logic [EPOCH_W-1:0] epoch_q;
  logic [CHANNEL_W-1:0] channel_q;
  tbt_mrg_part_t part_q;

  logic load;
  logic has_id_d;
  logic blank_d;
  logic [EPOCH_W-1:0] epoch_d;
  logic [CHANNEL_W-1:0] channel_d;

  assign load = beat.valid && (start || (in_frame_q && !beat.sof));
  // A blanked part carries no byte, so it leaves its room to the buffer context
  assign hold_next = load && !blank_d;

  always_comb begin
    has_id_d  = has_id_q && !release_id;
    blank_d   = blank_q || blank;
    epoch_d   = epoch_q;
    channel_d = channel_q;
    if (start) begin
      has_id_d  = 1'b1;
      blank_d   = blank;
      epoch_d   = start_epoch;
      channel_d = beat.channel;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame_q <= 1'b0;
      has_id_q <= 1'b0;
      blank_q <= 1'b0;
      epoch_q <= '0;
      channel_q <= '0;
      part_q <= '0;
    end else begin
      in_frame_q <= load ? !beat.eof : (in_frame_q && !(beat.valid && beat.sof));
      has_id_q <= has_id_d;
      blank_q <= blank_d;
      epoch_q <= epoch_d;
      channel_q <= channel_d;
      part_q <= '0;
      if (load) begin
        part_q.valid <= 1'b1;
        part_q.data <= {{(MRG_DATA_W - XGMII_DATA_W) {1'b0}}, beat.data};
        part_q.keep <= blank_d ? '0 : {{(MRG_BYTES - XGMII_DATA_W / 8) {1'b0}}, beat.keep};
        part_q.offset <= beat.offset;
        part_q.sof <= beat.sof;
        part_q.eof <= beat.eof;
        part_q.channel <= channel_d;
        part_q.epoch <= epoch_d;
        part_q.open <= has_id_d;
        part_q.replay <= 1'b0;
      end
    end
  end

  assign part = part_q;
  assign in_frame = in_frame_q;
  assign blanked = blank_q;
  assign has_id = has_id_q;
  assign epoch = epoch_q;
  assign frame_channel = channel_q;

endmodule
