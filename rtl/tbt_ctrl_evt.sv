// Event queue: merges every unit's events into one queue drained on m_axis_evt.
// One source is taken a cycle in round-robin order. A record is the event plus the time of day at
// entry, stored as one 256-bit RAM word and sent as four 64-bit beats. An event that finds the
// queue full is dropped and counted, and we add to that count each unit's own drops of the cycle.
module tbt_ctrl_evt
  import tbt_pkg::*;
#(
    parameter int unsigned NUM_SOURCES = NUM_EVT_SOURCES,
    parameter int unsigned DEPTH = 64,
    parameter int unsigned OVERFLOW_W = 32
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  tbt_event_t     [   NUM_SOURCES-1:0] unit_ctrl_evt,
    input  logic           [   NUM_SOURCES-1:0] unit_ctrl_evt_valid,
    output logic           [   NUM_SOURCES-1:0] ctrl_unit_evt_ready,
    input  tbt_unit_drop_t [   NUM_SOURCES-1:0] unit_ctrl_evt_drop,
    input  logic           [        TIME_W-1:0] time_all_tod,
    input  logic                                port_enable,
    input  logic                                overflow_clear,
    output logic           [              63:0] m_axis_evt_tdata,
    output logic                                m_axis_evt_tvalid,
    input  logic                                m_axis_evt_tready,
    output logic                                m_axis_evt_tlast,
    output logic           [              31:0] evt_overflow_count,
    output logic           [   $clog2(DEPTH):0] evt_level,
    output logic                                evt_overflow_pulse,
    output logic           [EVT_DROP_SUM_W-1:0] ctrl_time_evt_drop,
    output logic                                evt_taken_valid,
    output tbt_event_t                          evt_taken
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned SRC_W = $clog2(NUM_SOURCES);
  localparam int unsigned RECORD_W = $bits(tbt_event_t) + TIME_W;

  // Round-robin pick: the first requester above the last grant, else the first at all
  logic [SRC_W-1:0] rr_last_q;
  logic [NUM_SOURCES-1:0] request;
  logic [NUM_SOURCES-1:0] request_above;
  logic [NUM_SOURCES-1:0] grant;
  logic [SRC_W-1:0] grant_index;
  logic grant_valid;

  assign request = port_enable ? unit_ctrl_evt_valid : '0;

  always_comb begin
    for (int i = 0; i < NUM_SOURCES; i++) begin
      request_above[i] = request[i] && (SRC_W'(i) > rr_last_q);
    end
  end

  always_comb begin
    grant = '0;
    grant_index = '0;
    if (request_above != '0) begin
      for (int i = NUM_SOURCES - 1; i >= 0; i--) begin
        if (request_above[i]) begin
          grant = '0;
          grant[i] = 1'b1;
          grant_index = SRC_W'(i);
        end
      end
    end else begin
      for (int i = NUM_SOURCES - 1; i >= 0; i--) begin
        if (request[i]) begin
          grant = '0;
          grant[i] = 1'b1;
          grant_index = SRC_W'(i);
        end
      end
    end
  end

  assign grant_valid = (request != '0);
  assign ctrl_unit_evt_ready = grant;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_last_q <= SRC_W'(NUM_SOURCES - 1);
    end else if (grant_valid) begin
      rr_last_q <= grant_index;
    end
  end

  // Granted event
  tbt_event_t grant_event;

  always_comb begin
    grant_event = '0;
    for (int i = 0; i < NUM_SOURCES; i++) begin
      if (grant[i]) begin
        grant_event = unit_ctrl_evt[i];
      end
    end
  end

  assign evt_taken = grant_event;

  // Queue pointers
  logic [PTR_W-1:0] wr_ptr_q;
  logic [PTR_W-1:0] rd_ptr_q;
  logic [PTR_W:0] level_q;
  logic queue_full;
  logic queue_write;
  logic queue_pop;

  assign queue_full = (level_q == (PTR_W + 1)'(DEPTH));
  assign queue_write = grant_valid && !queue_full;
  assign evt_taken_valid = queue_write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      level_q  <= '0;
    end else begin
      if (queue_write) begin
        wr_ptr_q <= wr_ptr_q + PTR_W'(1);
      end
      if (queue_pop) begin
        rd_ptr_q <= rd_ptr_q + PTR_W'(1);
      end
      if (queue_write && !queue_pop) begin
        level_q <= level_q + (PTR_W + 1)'(1);
      end else if (!queue_write && queue_pop) begin
        level_q <= level_q - (PTR_W + 1)'(1);
      end
    end
  end

  assign evt_level = level_q;

  // Overflow count, every dropped event once
  logic [EVT_DROP_SUM_W-1:0] drops_now;
  logic overflow_now;
  logic [OVERFLOW_W-1:0] overflow_q;
  logic [OVERFLOW_W-1:0] overflow_base;
  logic [OVERFLOW_W:0] overflow_sum;

  always_comb begin
    drops_now = EVT_DROP_SUM_W'(grant_valid && queue_full);
    for (int i = 0; i < NUM_SOURCES; i++) begin
      drops_now = drops_now + EVT_DROP_SUM_W'(unit_ctrl_evt_drop[i]);
    end
  end

  assign overflow_now = (drops_now != '0);
  assign evt_overflow_pulse = overflow_now;

  // Clear keeps this cycle's drops
  assign overflow_base = overflow_clear ? '0 : overflow_q;
  assign overflow_sum = {1'b0, overflow_base} + (OVERFLOW_W + 1)'(drops_now);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overflow_q <= '0;
    end else if (overflow_clear || overflow_now) begin
      overflow_q <= overflow_sum[OVERFLOW_W] ? '1 : overflow_sum[OVERFLOW_W-1:0];
    end
  end

  assign evt_overflow_count = 32'(overflow_q);

  // Drops of each cycle for the error counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_time_evt_drop <= '0;
    end else begin
      ctrl_time_evt_drop <= drops_now;
    end
  end

  // Record store
  logic [RECORD_W-1:0] ram_rdata;
  logic ram_read;

  tbt_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(RECORD_W)
  ) u_evt_ram (
      .clk  (clk),
      .we   (queue_write),
      .waddr(wr_ptr_q),
      .wdata({grant_event, time_all_tod}),
      .re   (ram_read),
      .raddr(rd_ptr_q),
      .rdata(ram_rdata)
  );

  // Beat serializer
  typedef enum logic [1:0] {
    OUT_IDLE = 2'd0,
    OUT_READ = 2'd1,
    OUT_SEND = 2'd2
  } out_state_e;

  out_state_e out_state_q;
  logic [1:0] beat_q;
  logic [RECORD_W-1:0] record_q;
  tbt_event_t record_event;
  logic [TIME_W-1:0] record_time;

  assign ram_read  = (out_state_q == OUT_IDLE) && (level_q != '0);
  assign queue_pop = (out_state_q == OUT_SEND) && m_axis_evt_tready && (beat_q == 2'd3);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_state_q <= OUT_IDLE;
      beat_q <= '0;
    end else begin
      case (out_state_q)
        OUT_IDLE: begin
          if (ram_read) begin
            out_state_q <= OUT_READ;
          end
        end
        OUT_READ: begin
          out_state_q <= OUT_SEND;
          beat_q <= '0;
        end
        OUT_SEND: begin
          if (m_axis_evt_tready) begin
            beat_q <= beat_q + 2'd1;
            if (beat_q == 2'd3) begin
              out_state_q <= OUT_IDLE;
            end
          end
        end
        default: out_state_q <= OUT_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (out_state_q == OUT_READ) begin
      record_q <= ram_rdata;
    end
  end

  assign record_event = record_q[RECORD_W-1:TIME_W];
  assign record_time  = record_q[TIME_W-1:0];

  always_comb begin
    case (beat_q)
      2'd0: begin
        m_axis_evt_tdata = {
          record_event.code,
          record_event.unit,
          record_event.flags,
          record_event.id,
          record_event.aux
        };
      end
      2'd1: m_axis_evt_tdata = record_event.data0;
      2'd2: m_axis_evt_tdata = record_event.data1;
      default: m_axis_evt_tdata = record_time;
    endcase
  end

  assign m_axis_evt_tvalid = (out_state_q == OUT_SEND);
  assign m_axis_evt_tlast  = (beat_q == 2'd3);

endmodule
