// Time of day, cycle stamps, the tick-to-trade histogram and the error counters.
// The nanosecond counter advances by a host-trimmed increment with 32 fraction bits. The fraction
// carry is added one cycle late, so the integer adder stays a plain 64-bit add. The histogram has
// one bin per cycle from a programmable base, with underflow into the first bin and overflow into
// the last. The error counters sit in their own module and are read through a snapshot.
module tbt_time_stats
  import tbt_pkg::*;
#(
    parameter int unsigned HIST_BINS   = 32,
    parameter int unsigned ERR_COUNT_W = 32,
    parameter int unsigned EVT_DROP_W  = EVT_DROP_SUM_W
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  tbt_host_req_t                    host_req,
    output tbt_host_rsp_t                    host_rsp,
    input  logic                             ord_time_sample_valid,
    input  logic            [   STAMP_W-1:0] ord_time_sample_cycles,
    input  tbt_rx_verdict_t                  mac_time_verdict_a,
    input  tbt_rx_verdict_t                  mac_time_verdict_b,
    input  tbt_arb_stat_t                    arb_time_stat,
    input  tbt_book_stat_t                   book_time_stat,
    input  logic            [ NUM_LANES-1:0] lane_time_parity,
    input  tbt_risk_stat_t                   risk_time_stat,
    input  tbt_order_stat_t                  ord_time_stat,
    input  logic            [EVT_DROP_W-1:0] ctrl_time_evt_drop,
    output logic            [    TIME_W-1:0] time_all_tod,
    output logic            [   STAMP_W-1:0] time_all_cycle
);

  localparam int unsigned BIN_W = $clog2(HIST_BINS);
  localparam logic [7:0] INCR_NS_RESET = 8'd2;
  localparam logic [31:0] INCR_FRAC_RESET = 32'h8F5C_28F6;
  localparam logic [STAMP_W-1:0] HIST_BASE_RESET = STAMP_W'(20);

  // Register offsets
  localparam logic [15:0] REG_TOD_LO = 16'h0000;
  localparam logic [15:0] REG_TOD_HI = 16'h0004;
  localparam logic [15:0] REG_TOD_SET_LO = 16'h0008;
  localparam logic [15:0] REG_TOD_SET_HI = 16'h000C;
  localparam logic [15:0] REG_INCR_NS = 16'h0010;
  localparam logic [15:0] REG_INCR_FRAC = 16'h0014;
  localparam logic [15:0] REG_CYCLE = 16'h0018;
  localparam logic [15:0] REG_HIST_CTRL = 16'h0020;
  localparam logic [15:0] REG_HIST_BASE = 16'h0024;
  localparam logic [15:0] REG_HIST_COUNT = 16'h0028;
  localparam logic [15:0] REG_HIST_MIN = 16'h002C;
  localparam logic [15:0] REG_HIST_MAX = 16'h0030;
  localparam logic [15:0] REG_HIST_BIN0 = 16'h0100;
  localparam logic [15:0] REG_ERR_CTRL = 16'h0040;
  localparam logic [15:0] REG_ERR0 = 16'h0200;

  localparam int unsigned NUM_ERR_COUNTERS = 19 + NUM_RISK_REASONS;
  localparam int unsigned ERR_INDEX_W = $clog2(NUM_ERR_COUNTERS);

  // Time of day
  logic [TIME_W-1:0] tod_ns_q;
  logic [31:0] tod_frac_q;
  logic tod_carry_q;
  logic [7:0] incr_ns_q;
  logic [31:0] incr_frac_q;
  logic [TIME_W-1:0] tod_set_q;
  logic tod_set_load;
  logic [32:0] frac_sum;

  assign frac_sum = {1'b0, tod_frac_q} + {1'b0, incr_frac_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tod_ns_q <= '0;
      tod_frac_q <= '0;
      tod_carry_q <= 1'b0;
    end else if (tod_set_load) begin
      tod_ns_q <= {host_req.wdata, tod_set_q[31:0]};
      tod_frac_q <= '0;
      tod_carry_q <= 1'b0;
    end else begin
      tod_ns_q <= tod_ns_q + TIME_W'(incr_ns_q) + TIME_W'(tod_carry_q);
      tod_frac_q <= frac_sum[31:0];
      tod_carry_q <= frac_sum[32];
    end
  end

  assign time_all_tod = tod_ns_q;

  // Cycle counter for latency stamps
  logic [STAMP_W-1:0] cycle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q <= '0;
    end else begin
      cycle_q <= cycle_q + STAMP_W'(1);
    end
  end

  assign time_all_cycle = cycle_q;

  // Histogram sample stage
  logic sample_valid_s1;
  logic [STAMP_W-1:0] sample_cycles_s1;
  logic [BIN_W-1:0] sample_bin_s1;
  logic [STAMP_W-1:0] hist_base_q;
  logic [STAMP_W-1:0] sample_rel;
  logic [BIN_W-1:0] sample_bin;

  always_comb begin
    sample_rel = ord_time_sample_cycles - hist_base_q;
    if (ord_time_sample_cycles < hist_base_q) begin
      sample_bin = '0;
    end else if (sample_rel >= STAMP_W'(HIST_BINS - 1)) begin
      sample_bin = BIN_W'(HIST_BINS - 1);
    end else begin
      sample_bin = sample_rel[BIN_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_valid_s1 <= 1'b0;
    end else begin
      sample_valid_s1 <= ord_time_sample_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (ord_time_sample_valid) begin
      sample_cycles_s1 <= ord_time_sample_cycles;
      sample_bin_s1 <= sample_bin;
    end
  end

  // Histogram bins and summary
  logic [31:0] hist_bin_q[HIST_BINS];
  logic [31:0] hist_count_q;
  logic [STAMP_W-1:0] hist_min_q;
  logic [STAMP_W-1:0] hist_max_q;
  logic hist_enable_q;
  logic hist_clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < HIST_BINS; i++) begin
        hist_bin_q[i] <= '0;
      end
    end else if (hist_clear) begin
      for (int i = 0; i < HIST_BINS; i++) begin
        hist_bin_q[i] <= '0;
      end
    end else if (sample_valid_s1 && hist_enable_q) begin
      if (hist_bin_q[sample_bin_s1] != '1) begin
        hist_bin_q[sample_bin_s1] <= hist_bin_q[sample_bin_s1] + 32'd1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_count_q <= '0;
      hist_min_q   <= '1;
      hist_max_q   <= '0;
    end else if (hist_clear) begin
      hist_count_q <= '0;
      hist_min_q   <= '1;
      hist_max_q   <= '0;
    end else if (sample_valid_s1 && hist_enable_q) begin
      if (hist_count_q != '1) begin
        hist_count_q <= hist_count_q + 32'd1;
      end
      if (sample_cycles_s1 < hist_min_q) begin
        hist_min_q <= sample_cycles_s1;
      end
      if (sample_cycles_s1 > hist_max_q) begin
        hist_max_q <= sample_cycles_s1;
      end
    end
  end

  // Host access
  logic host_write;
  logic host_read;
  logic host_done_q;
  logic [31:0] host_rdata_q;
  logic host_error_q;
  logic [31:0] tod_hi_snap_q;
  logic [31:0] read_data;
  logic read_error;
  logic [15:0] bin_offset;
  logic [15:0] err_offset;
  logic err_snapshot;
  logic err_clear;
  logic [NUM_ERR_COUNTERS-1:0][ERR_COUNT_W-1:0] err_host_snapshot;
  logic [2**ERR_INDEX_W-1:0][ERR_COUNT_W-1:0] err_read_table;

  assign host_write = host_req.valid && host_req.write && !host_done_q;
  assign host_read = host_req.valid && !host_req.write && !host_done_q;
  assign tod_set_load = host_write && (host_req.addr == REG_TOD_SET_HI);
  assign hist_clear = host_write && (host_req.addr == REG_HIST_CTRL) && host_req.wdata[1];
  assign bin_offset = host_req.addr - REG_HIST_BIN0;
  assign err_offset = host_req.addr - REG_ERR0;
  assign err_snapshot = host_write && (host_req.addr == REG_ERR_CTRL) && host_req.wdata[0];
  // Padded to a power of two, so the read index never passes the end
  assign err_read_table = $bits(err_read_table)'(err_host_snapshot);
  assign err_clear = host_write && (host_req.addr == REG_ERR_CTRL) && host_req.wdata[1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      incr_ns_q <= INCR_NS_RESET;
      incr_frac_q <= INCR_FRAC_RESET;
      tod_set_q <= '0;
      hist_base_q <= HIST_BASE_RESET;
      hist_enable_q <= 1'b1;
    end else if (host_write) begin
      case (host_req.addr)
        REG_TOD_SET_LO: tod_set_q[31:0] <= host_req.wdata;
        REG_TOD_SET_HI: tod_set_q[63:32] <= host_req.wdata;
        REG_INCR_NS: incr_ns_q <= host_req.wdata[7:0];
        REG_INCR_FRAC: incr_frac_q <= host_req.wdata;
        REG_HIST_CTRL: hist_enable_q <= host_req.wdata[0];
        REG_HIST_BASE: hist_base_q <= host_req.wdata[STAMP_W-1:0];
        default: ;
      endcase
    end
  end

  // A read of TOD_LO takes the high half in the same cycle for TOD_HI
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tod_hi_snap_q <= '0;
    end else if (host_read && (host_req.addr == REG_TOD_LO)) begin
      tod_hi_snap_q <= tod_ns_q[63:32];
    end
  end

  always_comb begin
    read_data  = '0;
    read_error = 1'b0;
    case (host_req.addr)
      REG_TOD_LO: read_data = tod_ns_q[31:0];
      REG_TOD_HI: read_data = tod_hi_snap_q;
      REG_TOD_SET_LO: read_data = tod_set_q[31:0];
      REG_TOD_SET_HI: read_data = tod_set_q[63:32];
      REG_INCR_NS: read_data = {24'd0, incr_ns_q};
      REG_INCR_FRAC: read_data = incr_frac_q;
      REG_CYCLE: read_data = 32'(cycle_q);
      REG_HIST_CTRL: read_data = {31'd0, hist_enable_q};
      REG_HIST_BASE: read_data = 32'(hist_base_q);
      REG_HIST_COUNT: read_data = hist_count_q;
      REG_HIST_MIN: read_data = 32'(hist_min_q);
      REG_HIST_MAX: read_data = 32'(hist_max_q);
      REG_ERR_CTRL: read_data = '0;
      default: begin
        if ((host_req.addr >= REG_HIST_BIN0) && (bin_offset < 16'(4 * HIST_BINS))) begin
          read_data = hist_bin_q[bin_offset[BIN_W+1:2]];
        end else if ((host_req.addr >= REG_ERR0) && (err_offset < 16'(4 * NUM_ERR_COUNTERS))) begin
          read_data = 32'(err_read_table[err_offset[ERR_INDEX_W+1:2]]);
        end else begin
          read_error = 1'b1;
        end
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_done_q  <= 1'b0;
      host_rdata_q <= '0;
      host_error_q <= 1'b0;
    end else begin
      host_done_q <= host_req.valid && !host_done_q;
      if (host_req.valid && !host_done_q) begin
        host_rdata_q <= host_req.write ? 32'd0 : read_data;
        host_error_q <= read_error;
      end
    end
  end

  // Error counters
  tbt_time_stats_err #(
      .COUNT_W         (ERR_COUNT_W),
      .EVT_DROP_W      (EVT_DROP_W),
      .NUM_ERR_COUNTERS(NUM_ERR_COUNTERS)
  ) u_err (
      .clk               (clk),
      .rst_n             (rst_n),
      .mac_time_verdict_a(mac_time_verdict_a),
      .mac_time_verdict_b(mac_time_verdict_b),
      .arb_time_stat     (arb_time_stat),
      .book_time_stat    (book_time_stat),
      .lane_time_parity  (lane_time_parity),
      .risk_time_stat    (risk_time_stat),
      .ord_time_stat     (ord_time_stat),
      .ctrl_time_evt_drop(ctrl_time_evt_drop),
      .host_err_snapshot (err_snapshot),
      .host_err_clear    (err_clear),
      .err_host_snapshot (err_host_snapshot)
  );

  assign host_rsp.ready = host_done_q;
  assign host_rsp.rdata = host_rdata_q;
  assign host_rsp.error = host_error_q;

endmodule
