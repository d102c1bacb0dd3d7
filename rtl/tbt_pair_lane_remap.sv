// Leg remap marks of one lane. A remap marks its row and leg, and the pair makes no decision
// while either leg is marked. The refresh that follows clears the mark in its cycle 20, so every
// message ahead of it decides while the mark is set. A refresh that a later remap of its leg
// overtakes clears nothing, since it may carry the instrument that the leg has just left.
// While a leg is marked we also collect the open frames that the pair's versions and the leg's
// mirror writer depend on, and the pair stays held until all of them have had their verdicts, so
// that a frame of the leg's old channel never meets one of its new channel in a decision.
module tbt_pair_lane_remap
  import tbt_pkg::*;
  import tbt_pair_lane_pkg::*;
#(
    parameter int unsigned NUM_ROWS = NUM_PAIRS / NUM_LANES
) (
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  tbt_remap_t                                         book_lane_remap,
    input  tbt_lane_refresh_t                                  lane_remap_refresh,
    input  logic              [   ROW_W-1:0]                   ctx_row_s11,
    input  tbt_verdict_t                                       arb_all_verdict,
    input  tbt_emask_t        [NUM_ROWS-1:0]                   fsm_remap_mask,
    input  logic              [NUM_ROWS-1:0][1:0]              mirror_flag,
    input  logic              [NUM_ROWS-1:0][1:0][EPOCH_W-1:0] mirror_writer,
    input  logic              [   ROW_W-1:0]                   host_remap_row,
    output logic                                               remap_fsm_marked_s12,
    output logic              [         2:0]                   remap_host_status
);

  localparam int unsigned REFRESH_STAGES = LAT_LANE - 1;

  function automatic logic remap_hits(input tbt_remap_t remap, input logic [ROW_W-1:0] row,
                                      input tbt_leg_e leg);
    return remap.valid && (remap.row == row) && (remap.leg == leg);
  endfunction

  // Refreshes in flight from cycle 9 to 20, each dropped by a remap of its own leg
  tbt_lane_refresh_t refresh_pipe[1:REFRESH_STAGES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 1; k <= REFRESH_STAGES; k++) begin
        refresh_pipe[k] <= '0;
      end
    end else begin
      refresh_pipe[1] <= lane_remap_refresh;
      refresh_pipe[1].valid <= lane_remap_refresh.valid && !remap_hits(
          book_lane_remap, lane_remap_refresh.row, lane_remap_refresh.leg
      );
      for (int k = 2; k <= REFRESH_STAGES; k++) begin
        refresh_pipe[k] <= refresh_pipe[k-1];
        refresh_pipe[k].valid <= refresh_pipe[k-1].valid && !remap_hits(
            book_lane_remap, refresh_pipe[k-1].row, refresh_pipe[k-1].leg
        );
      end
    end
  end

  // Marks, where a remap and a clear of one leg in one cycle leave it marked
  logic [NUM_ROWS-1:0][1:0] remap_mark;
  logic [NUM_ROWS-1:0][1:0] remap_mark_next;

  always_comb begin
    for (int r = 0; r < NUM_ROWS; r++) begin
      for (int leg = 0; leg < 2; leg++) begin
        remap_mark_next[r][leg] = remap_mark[r][leg];
        if (refresh_pipe[REFRESH_STAGES].valid
            && (refresh_pipe[REFRESH_STAGES].row == ROW_W'(r))
            && (refresh_pipe[REFRESH_STAGES].leg == tbt_leg_e'(leg))) begin
          remap_mark_next[r][leg] = 1'b0;
        end
        if (book_lane_remap.valid && (book_lane_remap.row == ROW_W'(r))
            && (book_lane_remap.leg == tbt_leg_e'(leg))) begin
          remap_mark_next[r][leg] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remap_mark <= '0;
    end else begin
      remap_mark <= remap_mark_next;
    end
  end

  // A marked leg whose refresh has written the mirror holds the new instrument's writer from then
  // on, which the wait below leaves out
  logic [NUM_ROWS-1:0][1:0] refreshed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refreshed <= '0;
    end else begin
      for (int r = 0; r < NUM_ROWS; r++) begin
        for (int leg = 0; leg < 2; leg++) begin
          if (remap_hits(book_lane_remap, ROW_W'(r), tbt_leg_e'(leg))) begin
            refreshed[r][leg] <= 1'b0;
          end else if (refresh_pipe[1].valid && (refresh_pipe[1].row == ROW_W'(r))
                       && (refresh_pipe[1].leg == tbt_leg_e'(leg))) begin
            refreshed[r][leg] <= 1'b1;
          end
        end
      end
    end
  end

  // Open frames of a marked row, each dropped at its verdict
  tbt_emask_t [NUM_ROWS-1:0] remap_wait;
  tbt_emask_t [NUM_ROWS-1:0] remap_wait_next;

  always_comb begin
    for (int r = 0; r < NUM_ROWS; r++) begin
      tbt_emask_t found;
      found = '0;
      if (remap_mark[r] != '0) begin
        found = fsm_remap_mask[r];
        for (int leg = 0; leg < 2; leg++) begin
          if (remap_mark[r][leg] && !refreshed[r][leg] && mirror_flag[r][leg]) begin
            found[mirror_writer[r][leg]] = 1'b1;
          end
        end
      end
      remap_wait_next[r] = (remap_wait[r] | found) & ~(arb_all_verdict.good | arb_all_verdict.bad);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remap_wait <= '0;
    end else begin
      remap_wait <= remap_wait_next;
    end
  end

  // The next decision's row, looked up one cycle early
  logic marked_next_s11;

  always_comb begin
    marked_next_s11 = 1'b0;
    for (int r = 0; r < NUM_ROWS; r++) begin
      if (ctx_row_s11 == ROW_W'(r)) begin
        marked_next_s11 = (remap_mark_next[r] != '0) || (remap_wait_next[r] != '0);
      end
    end
  end

  // Host status: still waiting, then the marks of leg B and leg A
  always_comb begin
    remap_host_status = '0;
    for (int r = 0; r < NUM_ROWS; r++) begin
      if (host_remap_row == ROW_W'(r)) begin
        remap_host_status = {remap_wait[r] != '0, remap_mark[r][1], remap_mark[r][0]};
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remap_fsm_marked_s12 <= 1'b0;
    end else begin
      remap_fsm_marked_s12 <= marked_next_s11;
    end
  end

endmodule
