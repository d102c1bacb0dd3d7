// Host window, counters and event queue of the line arbiter
module tbt_line_arb_regs
  import tbt_pkg::*;
  import tbt_line_arb_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS  = tbt_pkg::NUM_CHANNELS,
    parameter int unsigned NUM_EVT_KINDS = 4 + NUM_CHANNELS,
    parameter int unsigned PAGE_COUNT_W  = 7
) (
    input logic clk,
    input logic rst_n,

    input  tbt_host_req_t host_req,
    output tbt_host_rsp_t host_rsp,

    output tbt_event_t     evt,
    output logic           evt_valid,
    input  logic           evt_ready,
    output tbt_unit_drop_t evt_drop,

    output logic [NUM_CHANNELS-1:0] cfg_verify,
    output logic [            31:0] cfg_gap_window     [NUM_CHANNELS],
    output logic [            31:0] cfg_silence_window [NUM_CHANNELS],
    output logic [NUM_CHANNELS-1:0] host_expected_write,
    output logic [       SEQ_W-1:0] host_expected_value,
    output logic [NUM_CHANNELS-1:0] host_stale_clear,

    input logic [       SEQ_W-1:0] status_expected[NUM_CHANNELS],
    input logic [NUM_CHANNELS-1:0] status_stale,
    input logic [NUM_CHANNELS-1:0] stale_next,
    input logic [NUM_CHANNELS-1:0] status_gap,
    input logic [NUM_CHANNELS-1:0] status_busy,
    input logic [PAGE_COUNT_W-1:0] free_pages_a,
    input logic [PAGE_COUNT_W-1:0] free_pages_b,

    input logic [             1:0] count_duplicate     [NUM_CHANNELS],
    input logic [NUM_CHANNELS-1:0] count_gap,
    input logic [NUM_CHANNELS-1:0] count_replay,
    input logic [             1:0] count_bad,
    input logic [             1:0] count_overflow,
    input logic [             1:0] count_line_duplicate,

    // Events of this cycle and their contents
    input logic           [NUM_EVT_KINDS-1:0]                event_valid,
    input logic           [    NUM_LINES-1:0]                bad_landed,
    input logic           [    NUM_LINES-1:0][CHANNEL_W-1:0] bad_channel,
    input logic           [    NUM_LINES-1:0][    SEQ_W-1:0] bad_seq,
    input tbt_rx_reason_t [    NUM_LINES-1:0]                bad_reason,
    input logic                                              replay_line,
    input logic           [    CHANNEL_W-1:0]                replay_chan,
    input logic           [      EPOCH_W-1:0]                replay_epoch,
    input logic           [        SEQ_W-1:0]                replay_seq,
    input logic           [    CHANNEL_W-1:0]                move_channel,
    input logic           [        SEQ_W-1:0]                move_from,
    input logic           [        SEQ_W-1:0]                move_to,
    input logic                                              move_early,

    output tbt_arb_stat_t arb_time_stat
);

  // Drop count width
  if (NUM_EVT_KINDS > (1 << UNIT_DROP_W) - 1) begin : g_drop_width_check
    $error("tbt_line_arb_regs: NUM_EVT_KINDS exceeds the largest count of tbt_unit_drop_t");
  end

  // Frames name channels below NUM_CHANNELS, so an index reads only the low bits of a channel
  localparam int unsigned CHAN_INDEX_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [CHAN_INDEX_W-1:0] channel_index(input logic [CHANNEL_W-1:0] channel);
    return CHAN_INDEX_W'(channel);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  localparam logic [31:0] GAP_WINDOW_RESET = 32'h0000_0700;
  localparam logic [15:0] CHAN_BASE = 16'h0100;
  localparam logic [15:0] CHAN_STRIDE = 16'h0020;

  // Configuration
  logic [NUM_CHANNELS-1:0] verify_q;
  logic [31:0] gap_window_q[NUM_CHANNELS];
  logic [31:0] silence_window_q[NUM_CHANNELS];

  // Counters
  logic [31:0] bad_count_q[2];
  logic [31:0] overflow_count_q[2];
  logic [31:0] duplicate_count_q[NUM_CHANNELS];
  logic [31:0] gap_count_q[NUM_CHANNELS];
  logic [31:0] replay_count_q[NUM_CHANNELS];

  tbt_host_rsp_t rsp_q;

  // Address decode
  logic accept;
  logic is_chan;
  logic [CHAN_INDEX_W-1:0] chan_index;
  logic [4:0] chan_reg;
  logic [15:0] chan_offset;
  logic [31:0] read_value;
  logic address_ok;
  logic read_only;

  always_comb begin
    accept = host_req.valid && !rsp_q.ready;
    chan_offset = host_req.addr - CHAN_BASE;
    chan_index = CHAN_INDEX_W'(chan_offset >> 5);
    chan_reg = chan_offset[4:0];
    is_chan = (host_req.addr >= CHAN_BASE) && (chan_offset < 16'(NUM_CHANNELS * CHAN_STRIDE));
    read_value = '0;
    address_ok = 1'b1;
    read_only = 1'b1;
    if (host_req.addr[1:0] != 2'b00) begin
      address_ok = 1'b0;
    end else if (is_chan) begin
      case (chan_reg)
        5'h00: begin
          read_value = {31'd0, verify_q[chan_index]};
          read_only  = 1'b0;
        end
        5'h04: begin
          read_value = status_expected[chan_index];
          read_only  = 1'b0;
        end
        5'h08: begin
          read_value = gap_window_q[chan_index];
          read_only  = 1'b0;
        end
        5'h0C: begin
          read_value = silence_window_q[chan_index];
          read_only  = 1'b0;
        end
        5'h10: begin
          read_value = {
            29'd0, status_busy[chan_index], status_gap[chan_index], status_stale[chan_index]
          };
          read_only = 1'b0;
        end
        5'h14:   read_value = duplicate_count_q[chan_index];
        5'h18:   read_value = gap_count_q[chan_index];
        5'h1C:   read_value = replay_count_q[chan_index];
        default: address_ok = 1'b0;
      endcase
    end else begin
      case (host_req.addr)
        16'h0000: read_value = bad_count_q[0];
        16'h0004: read_value = bad_count_q[1];
        16'h0008: read_value = overflow_count_q[0];
        16'h000C: read_value = overflow_count_q[1];
        16'h0010: read_value = {16'(free_pages_b), 16'(free_pages_a)};
        default:  address_ok = 1'b0;
      endcase
    end
  end

  // Write strobes
  logic write_ok;
  assign write_ok = accept && host_req.write && address_ok && !read_only && is_chan;

  // Strobes are registered, so the arbiter sees a write in the cycle its answer leaves
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_expected_write <= '0;
      host_stale_clear <= '0;
      host_expected_value <= '0;
    end else begin
      host_expected_write <= '0;
      host_stale_clear <= '0;
      if (write_ok && (chan_reg == 5'h04)) host_expected_write[chan_index] <= 1'b1;
      if (write_ok && (chan_reg == 5'h10) && host_req.wdata[0]) begin
        host_stale_clear[chan_index] <= 1'b1;
      end
      if (write_ok) host_expected_value <= host_req.wdata;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_q <= '0;
      verify_q <= '0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        gap_window_q[c] <= GAP_WINDOW_RESET;
        silence_window_q[c] <= '0;
      end
    end else begin
      rsp_q.ready <= accept;
      if (accept) begin
        rsp_q.error <= !address_ok || (host_req.write && read_only);
        rsp_q.rdata <= host_req.write ? '0 : read_value;
      end
      if (write_ok && (chan_reg == 5'h00)) verify_q[chan_index] <= host_req.wdata[0];
      if (write_ok && (chan_reg == 5'h08)) gap_window_q[chan_index] <= host_req.wdata;
      if (write_ok && (chan_reg == 5'h0C)) silence_window_q[chan_index] <= host_req.wdata;
    end
  end

  assign host_rsp = rsp_q;
  assign cfg_verify = verify_q;
  assign cfg_gap_window = gap_window_q;
  assign cfg_silence_window = silence_window_q;

  // Counts are registered before they are added, to keep the counters off the arbiter's paths
  logic [1:0] duplicate_step_q[NUM_CHANNELS];
  logic [NUM_CHANNELS-1:0] gap_step_q;
  logic [NUM_CHANNELS-1:0] replay_step_q;
  logic [1:0] bad_step_q;
  logic [1:0] overflow_step_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CHANNELS; c++) duplicate_step_q[c] <= '0;
      gap_step_q <= '0;
      replay_step_q <= '0;
      bad_step_q <= '0;
      overflow_step_q <= '0;
    end else begin
      duplicate_step_q <= count_duplicate;
      gap_step_q <= count_gap;
      replay_step_q <= count_replay;
      bad_step_q <= count_bad;
      overflow_step_q <= count_overflow;
    end
  end

  // Counters wrap
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int l = 0; l < 2; l++) begin
        bad_count_q[l] <= '0;
        overflow_count_q[l] <= '0;
      end
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        duplicate_count_q[c] <= '0;
        gap_count_q[c] <= '0;
        replay_count_q[c] <= '0;
      end
    end else begin
      for (int l = 0; l < 2; l++) begin
        if (bad_step_q[l]) bad_count_q[l] <= bad_count_q[l] + 1'b1;
        if (overflow_step_q[l]) overflow_count_q[l] <= overflow_count_q[l] + 1'b1;
      end
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (duplicate_step_q[c] != '0) begin
          duplicate_count_q[c] <= duplicate_count_q[c] + 32'(duplicate_step_q[c]);
        end
        if (gap_step_q[c]) gap_count_q[c] <= gap_count_q[c] + 1'b1;
        if (replay_step_q[c]) replay_count_q[c] <= replay_count_q[c] + 1'b1;
      end
    end
  end

  // Events: staged once, then one holding register per source, lowest source first into the
  // output register
  // Event records
  tbt_event_t event_record[NUM_EVT_KINDS];

  always_comb begin
    for (int k = 0; k < NUM_EVT_KINDS; k++) event_record[k] = '0;
    for (int l = 0; l < NUM_LINES; l++) begin
      event_record[EVT_BAD_A+l] = '{
          code: EVT_FRAME_BAD,
          unit: UNIT_ARB,
          flags: {2'b00, bad_landed[l], 1'(l)},
          id: 16'(bad_channel[l]),
          aux: {24'd0, bad_reason[l]},
          data0: 64'(bad_seq[l]),
          data1: '0
      };
    end
    event_record[EVT_REPLAY_SRC] = '{
        code: EVT_REPLAY,
        unit: UNIT_ARB,
        flags: {3'b000, replay_line},
        id: 16'(replay_chan),
        aux: 32'(replay_epoch),
        data0: 64'(replay_seq),
        data1: '0
    };
    event_record[EVT_GAP_SRC] = '{
        code: EVT_GAP,
        unit: UNIT_ARB,
        flags: {3'b000, move_early},
        id: 16'(move_channel),
        aux: '0,
        data0: 64'(move_from),
        data1: 64'(move_to)
    };
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      event_record[EVT_STALE_SRC+c] = '{
          code: EVT_STALE,
          unit: UNIT_ARB,
          flags: '0,
          id: 16'(c),
          aux: '0,
          data0: 64'(status_expected[c]),
          data1: 64'(silence_window_q[c])
      };
    end
  end

  logic [NUM_EVT_KINDS-1:0] stage_valid_q;
  tbt_event_t stage_q[NUM_EVT_KINDS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= event_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < NUM_EVT_KINDS; k++) begin
      if (event_valid[k]) stage_q[k] <= event_record[k];
    end
  end

  logic [NUM_EVT_KINDS-1:0] pending_q;
  tbt_event_t held_q[NUM_EVT_KINDS];
  tbt_event_t out_q;
  logic out_valid_q;
  logic out_free;
  logic move_found;
  logic [$clog2(NUM_EVT_KINDS)-1:0] move_index;
  logic [NUM_EVT_KINDS-1:0] drop;
  tbt_unit_drop_t drop_count;

  always_comb begin
    out_free   = !out_valid_q || evt_ready;
    move_found = 1'b0;
    move_index = '0;
    for (int k = NUM_EVT_KINDS - 1; k >= 0; k--) begin
      if (pending_q[k]) begin
        move_found = 1'b1;
        move_index = $clog2(NUM_EVT_KINDS)'(k);
      end
    end
    for (int k = 0; k < NUM_EVT_KINDS; k++) begin
      drop[k] = stage_valid_q[k] && pending_q[k] &&
          !(out_free && move_found && (move_index == $clog2(NUM_EVT_KINDS)'(k)));
    end
    drop_count = '0;
    for (int k = 0; k < NUM_EVT_KINDS; k++) drop_count = drop_count + UNIT_DROP_W'(drop[k]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
      out_valid_q <= 1'b0;
      evt_drop <= '0;
    end else begin
      evt_drop <= drop_count;
      if (out_free) out_valid_q <= move_found;
      for (int k = 0; k < NUM_EVT_KINDS; k++) begin
        if (stage_valid_q[k] && !drop[k]) begin
          pending_q[k] <= 1'b1;
        end else if (out_free && move_found && (move_index == $clog2(NUM_EVT_KINDS)'(k))) begin
          pending_q[k] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_free && move_found) out_q <= held_q[move_index];
    for (int k = 0; k < NUM_EVT_KINDS; k++) begin
      if (stage_valid_q[k] && !drop[k]) held_q[k] <= stage_q[k];
    end
  end

  assign evt = out_q;
  assign evt_valid = out_valid_q;

  // Error pulses for time and statistics. Several channels can turn stale in one cycle, so the
  // markings queue up and leave one a cycle.
  localparam int unsigned STALE_PENDING_W = $clog2(2 * NUM_CHANNELS + 1);

  logic [STALE_PENDING_W-1:0] stale_new;
  logic [STALE_PENDING_W-1:0] stale_pending_q;
  logic [STALE_PENDING_W-1:0] stale_total;

  always_comb begin
    stale_new = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      stale_new = stale_new + STALE_PENDING_W'(stale_next[c] && !status_stale[c]);
    end
  end

  assign stale_total = stale_pending_q + stale_new;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_pending_q <= '0;
      arb_time_stat   <= '0;
    end else begin
      stale_pending_q <= (stale_total != '0) ? stale_total - 1'b1 : '0;
      arb_time_stat <= '{
          duplicate: count_line_duplicate,
          gap: |count_gap,
          stale: stale_total != '0
      };
    end
  end

endmodule
