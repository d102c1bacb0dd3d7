// Mirror merge of the lane's second cycle. Each leg of the row has its own committed pointer and
// speculative flag, so the view of a leg is its speculative slot while its flag is set. The
// message's own leg replaces that leg in the view, and only that leg's slots are written back, for
// an open or a closed write. A refresh record writes the book's view as an open message would while
// its epoch is open, and the committed top into the committed slot in every case, so a bad verdict
// leaves the new instrument's committed prices behind. The collar centres are taken here as well.
module tbt_pair_lane_merge
  import tbt_pkg::*;
  import tbt_pair_lane_pkg::*;
(
    input  tbt_leg_e                           row_leg_s1,
    input  tbt_lane_leg_t                      row_identity_s1,
    input  tbt_lane_committed_t                row_top_s1,
    input  tbt_lane_committed_t                row_committed_s1,
    input  logic                [HPRICE_W-1:0] row_mid_s1,
    input  logic                [HPRICE_W-1:0] row_committed_mid_s1,
    input  logic                               row_refresh_s1,
    input  logic                               row_refresh_top_s1,
    input  logic                               row_write_open_s1,
    input  tbt_lane_mirror_t                   row_word_s1,
    input  logic                [         1:0] row_committed_now_s1,
    input  logic                [         1:0] row_flag_now_s1,
    input  logic                               host_merge_inject,
    output tbt_lane_leg_t       [         1:0] merge_legs_s1,
    output logic                [         1:0] merge_parity_error_s1,
    output tbt_lane_committed_t [         1:0] merge_committed_top_s1,
    output tbt_lane_mirror_t                   merge_write_data_s1
);

  tbt_lane_leg_t own_leg;
  tbt_lane_leg_t own_committed_leg;
  tbt_lane_leg_t committed_entry;

  // The message's leg, and for a refresh the committed top of the same leg
  always_comb begin
    own_leg     = row_identity_s1;
    own_leg.bid = row_top_s1.bid;
    own_leg.ask = row_top_s1.ask;
    own_leg.mid = row_mid_s1;
    if (row_refresh_s1 && !row_refresh_top_s1) begin
      own_leg.bid = row_committed_s1.bid;
      own_leg.ask = row_committed_s1.ask;
      own_leg.mid = row_committed_mid_s1;
    end
    own_leg.parity = parity_of(512'(own_leg)) ^ host_merge_inject;

    own_committed_leg = row_identity_s1;
    own_committed_leg.bid = row_committed_s1.bid;
    own_committed_leg.ask = row_committed_s1.ask;
    own_committed_leg.mid = row_committed_mid_s1;
    own_committed_leg.parity = parity_of(512'(own_committed_leg)) ^ host_merge_inject;
  end

  // A leg that fails parity is dropped from the view until its instrument updates it again. The
  // message's own leg is replaced, so its stored copy raises no error.
  always_comb begin
    for (int leg = 0; leg < 2; leg++) begin
      merge_legs_s1[leg] = row_word_s1[row_committed_now_s1[leg]^row_flag_now_s1[leg]][leg];
      merge_parity_error_s1[leg] = merge_legs_s1[leg].valid && (row_leg_s1 != tbt_leg_e'(leg))
          && parity_of(512'(merge_legs_s1[leg]));
      if (merge_parity_error_s1[leg]) begin
        merge_legs_s1[leg].valid = 1'b0;
      end
    end
    merge_legs_s1[row_leg_s1] = own_leg;
  end

  // Collar centres: the message's own leg takes the committed top it carries, the other leg the
  // committed slot of the mirror
  always_comb begin
    committed_entry = row_word_s1[row_committed_now_s1[!row_leg_s1]][!row_leg_s1];
    merge_committed_top_s1 = '0;
    merge_committed_top_s1[row_leg_s1] = row_committed_s1;
    if (committed_entry.valid && !parity_of(512'(committed_entry))) begin
      merge_committed_top_s1[!row_leg_s1] = '{bid: committed_entry.bid, ask: committed_entry.ask};
    end
  end

  // A closed write lands in the committed slot and, while its leg has an open write, in the
  // speculative slot as well, so that neither loses it at the verdict
  logic own_committed_slot;

  assign own_committed_slot = row_committed_now_s1[row_leg_s1];

  always_comb begin
    merge_write_data_s1 = row_word_s1;
    if (row_write_open_s1) begin
      merge_write_data_s1[!own_committed_slot][row_leg_s1] = own_leg;
      if (row_refresh_s1) begin
        merge_write_data_s1[own_committed_slot][row_leg_s1] = own_committed_leg;
      end
    end else begin
      merge_write_data_s1[own_committed_slot][row_leg_s1] = own_leg;
      if (row_flag_now_s1[row_leg_s1]) begin
        merge_write_data_s1[!own_committed_slot][row_leg_s1] = own_leg;
      end
    end
  end

endmodule
