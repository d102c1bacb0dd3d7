// Leg mirror merge of a message in cycle 9, with forwarding of the last write, and per row and
// leg the committed slot pointer, the open flag and the open writer. The verdict moves the
// pointers in every cycle, and the message's write sets its leg's flag.
module tbt_pair_lane_mirror
  import tbt_pkg::*;
  import tbt_pair_lane_pkg::*;
#(
    parameter int unsigned NUM_ROWS = NUM_PAIRS / NUM_LANES
) (
    input logic clk,
    input logic rst_n,
    input logic valid_s1,
    input tbt_lane_msg_t msg_s1,
    input logic [HPRICE_W-1:0] mid_s1,
    input logic [HPRICE_W-1:0] committed_mid_s1,
    input logic refresh_s1,
    input logic speculative_s1,
    input logic bad_s1,
    input logic open_s1,
    input logic written_s1,
    input logic [NUM_ROWS-1:0] row_hit_s1,
    input tbt_lane_mirror_t mirror_read_s1,
    input logic [1:0] committed_now_s1,
    input logic [1:0] flag_now_s1,
    input logic [1:0][EPOCH_W-1:0] writer_s1,
    input tbt_verdict_t arb_all_verdict,
    input logic host_mirror_inject,
    output logic [NUM_ROWS-1:0][1:0] mirror_committed,
    output logic [NUM_ROWS-1:0][1:0] mirror_flag,
    output logic [NUM_ROWS-1:0][1:0][EPOCH_W-1:0] mirror_writer,
    output logic squash_s1,
    output tbt_emask_t dep_s1,
    output tbt_lane_leg_t [1:0] merged_s1,
    output logic [1:0] leg_parity_error_s1,
    output tbt_lane_committed_t [1:0] committed_top_s1,
    output logic mirror_write,
    output logic [((NUM_ROWS > 1) ? $clog2(NUM_ROWS) : 1)-1:0] mirror_write_row,
    output tbt_lane_mirror_t mirror_write_data
);

  localparam int unsigned ROW_ADDR_W = (NUM_ROWS > 1) ? $clog2(NUM_ROWS) : 1;

  // Merge, cycle 9
  logic                              bad_now_s1;
  logic                              open_now_s1;
  logic                              write_open_s1;
  logic                              refresh_top_s1;
  logic             [ROW_ADDR_W-1:0] row_s1;
  logic                              forward_hit_s1;
  tbt_lane_mirror_t                  word_s1;
  logic                              mirror_valid_s2;
  logic             [ROW_ADDR_W-1:0] mirror_row_s2;
  tbt_lane_mirror_t                  mirror_word_s2;

  assign row_s1 = ROW_ADDR_W'(msg_s1.slot.row);
  assign squash_s1 = open_s1 && arb_all_verdict.bad[msg_s1.epoch];
  assign bad_now_s1 = bad_s1 || squash_s1;
  assign open_now_s1 = open_s1 && !arb_all_verdict.good[msg_s1.epoch] && !squash_s1;
  assign forward_hit_s1 = mirror_valid_s2 && (mirror_row_s2 == row_s1);

  always_comb begin
    if (forward_hit_s1) begin
      word_s1 = mirror_word_s2;
    end else if (written_s1) begin
      word_s1 = mirror_read_s1;
    end else begin
      word_s1 = '0;
    end
  end

  // The message depends on its own open epoch and on the open writer of the other leg
  always_comb begin
    dep_s1 = '0;
    if (open_now_s1) begin
      dep_s1 |= epoch_bit(msg_s1.epoch);
    end
    if (flag_now_s1[!msg_s1.slot.leg]) begin
      dep_s1 |= epoch_bit(writer_s1[!msg_s1.slot.leg]);
    end
  end

  // A refresh record writes the view only while its epoch is not bad
  assign refresh_top_s1 = speculative_s1 && !bad_now_s1;
  assign write_open_s1  = refresh_s1 ? (refresh_top_s1 && open_now_s1) : open_now_s1;

  tbt_lane_leg_t       own_leg_s1;
  tbt_lane_committed_t own_top_s1;
  tbt_lane_committed_t own_committed_s1;

  always_comb begin
    own_leg_s1            = '0;
    own_leg_s1.valid      = 1'b1;
    own_leg_s1.instrument = msg_s1.instrument;
    own_leg_s1.session    = msg_s1.session;
    own_leg_s1.channel    = msg_s1.channel;
    own_leg_s1.inhibit    = msg_s1.inhibit;
  end

  assign own_top_s1 = '{bid: msg_s1.top.bid_price, ask: msg_s1.top.ask_price};
  assign own_committed_s1 = '{bid: msg_s1.committed.bid_price, ask: msg_s1.committed.ask_price};

  tbt_pair_lane_merge u_merge (
      .row_leg_s1            (msg_s1.slot.leg),
      .row_identity_s1       (own_leg_s1),
      .row_top_s1            (own_top_s1),
      .row_committed_s1      (own_committed_s1),
      .row_mid_s1            (mid_s1),
      .row_committed_mid_s1  (committed_mid_s1),
      .row_refresh_s1        (refresh_s1),
      .row_refresh_top_s1    (refresh_top_s1),
      .row_write_open_s1     (write_open_s1),
      .row_word_s1           (word_s1),
      .row_committed_now_s1  (committed_now_s1),
      .row_flag_now_s1       (flag_now_s1),
      .host_merge_inject     (host_mirror_inject),
      .merge_legs_s1         (merged_s1),
      .merge_parity_error_s1 (leg_parity_error_s1),
      .merge_committed_top_s1(committed_top_s1),
      .merge_write_data_s1   (mirror_write_data)
  );

  assign mirror_write = valid_s1 && (!squash_s1 || refresh_s1);
  assign mirror_write_row = row_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mirror_valid_s2 <= 1'b0;
    end else begin
      mirror_valid_s2 <= mirror_write;
    end
  end

  always_ff @(posedge clk) begin
    if (mirror_write) begin
      mirror_row_s2  <= row_s1;
      mirror_word_s2 <= mirror_write_data;
    end
  end

  // Mirror slot flops, with the verdict applied before this cycle's write
  for (genvar r = 0; r < NUM_ROWS; r++) begin : g_mirror_row
    for (genvar leg = 0; leg < 2; leg++) begin : g_leg
      logic committed_next;
      logic flag_next;
      logic writer_good;
      logic writer_bad;

      assign writer_good = arb_all_verdict.good[mirror_writer[r][leg]];
      assign writer_bad  = arb_all_verdict.bad[mirror_writer[r][leg]];

      always_comb begin
        committed_next = mirror_committed[r][leg];
        flag_next      = mirror_flag[r][leg];
        if (flag_next && writer_good) begin
          committed_next = !committed_next;
        end
        if (writer_good || writer_bad) begin
          flag_next = 1'b0;
        end
        if (mirror_write && row_hit_s1[r] && write_open_s1 && (msg_s1.slot.leg == tbt_leg_e'(leg)))
        begin
          flag_next = 1'b1;
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mirror_committed[r][leg] <= 1'b0;
          mirror_flag[r][leg]      <= 1'b0;
          mirror_writer[r][leg]    <= '0;
        end else begin
          mirror_committed[r][leg] <= committed_next;
          mirror_flag[r][leg]      <= flag_next;
          if (mirror_write && row_hit_s1[r] && write_open_s1
              && (msg_s1.slot.leg == tbt_leg_e'(leg))) begin
            mirror_writer[r][leg] <= msg_s1.epoch;
          end
        end
      end
    end
  end

endmodule
