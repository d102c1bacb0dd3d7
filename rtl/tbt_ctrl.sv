// Control unit: AXI4-Lite slave, register windows, event queue and interrupt.
// One access is in flight at a time, apart from a few writes to the risk window, which are taken
// beside an access held by another unit so that a kill or heartbeat never waits on traffic.
// Bits [19:16] of the address select a unit's window and the request is held on that unit's
// host port until it answers, so a unit can let its datapath go first. Pair registers of the
// lane window go to lane (pair mod 4); writes to the lanes' common registers go to all four
// lanes and reads of them come from lane 0.
module tbt_ctrl
  import tbt_pkg::*;
#(
    parameter int unsigned NUM_LANES_P = NUM_LANES,
    parameter int unsigned NUM_INSTRUMENTS_P = NUM_INSTRUMENTS,
    parameter int unsigned NUM_PAIRS_P = NUM_PAIRS,
    parameter int unsigned NUM_SESSIONS_P = NUM_SESSIONS,
    parameter int unsigned NUM_CHANNELS_P = NUM_CHANNELS,
    parameter int unsigned NUM_TEMPLATES_P = NUM_TEMPLATES,
    parameter int unsigned EVT_DEPTH = 64,
    parameter int unsigned EVT_OVERFLOW_W = 32,
    parameter int unsigned SIDE_DEPTH = 4
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    // AXI4-Lite
    input  logic                                 s_axil_awvalid,
    output logic                                 s_axil_awready,
    input  logic           [    AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic           [                2:0] s_axil_awprot,
    input  logic                                 s_axil_wvalid,
    output logic                                 s_axil_wready,
    input  logic           [               31:0] s_axil_wdata,
    input  logic           [                3:0] s_axil_wstrb,
    output logic                                 s_axil_bvalid,
    input  logic                                 s_axil_bready,
    output logic           [                1:0] s_axil_bresp,
    input  logic                                 s_axil_arvalid,
    output logic                                 s_axil_arready,
    input  logic           [    AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic           [                2:0] s_axil_arprot,
    output logic                                 s_axil_rvalid,
    input  logic                                 s_axil_rready,
    output logic           [               31:0] s_axil_rdata,
    output logic           [                1:0] s_axil_rresp,
    // Unit windows, indexed by tbt_window_e; the lane window uses the lane ports
    output tbt_host_req_t  [               15:0] ctrl_unit_req,
    input  tbt_host_rsp_t  [               15:0] unit_ctrl_rsp,
    output tbt_host_req_t  [    NUM_LANES_P-1:0] ctrl_lane_req,
    input  tbt_host_rsp_t  [    NUM_LANES_P-1:0] lane_ctrl_rsp,
    // Events
    input  tbt_event_t     [NUM_EVT_SOURCES-1:0] unit_ctrl_evt,
    input  logic           [NUM_EVT_SOURCES-1:0] unit_ctrl_evt_valid,
    output logic           [NUM_EVT_SOURCES-1:0] ctrl_unit_evt_ready,
    input  tbt_unit_drop_t [NUM_EVT_SOURCES-1:0] unit_ctrl_evt_drop,
    input  logic           [         TIME_W-1:0] time_all_tod,
    output logic           [ EVT_DROP_SUM_W-1:0] ctrl_time_evt_drop,
    output logic           [               63:0] m_axis_evt_tdata,
    output logic                                 m_axis_evt_tvalid,
    input  logic                                 m_axis_evt_tready,
    output logic                                 m_axis_evt_tlast,
    output logic                                 irq
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [15:0] LANE_COMMON_BASE = 16'h4000;
  localparam logic [31:0] BLOCK_ID = 32'h5442_5432;
  localparam logic [31:0] BLOCK_VERSION = 32'h0001_0000;

  // Own registers
  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [15:0] REG_VERSION = 16'h0004;
  localparam logic [15:0] REG_SIZES0 = 16'h0008;
  localparam logic [15:0] REG_SIZES1 = 16'h000C;
  localparam logic [15:0] REG_SCRATCH = 16'h0010;
  localparam logic [15:0] REG_IRQ_STATUS = 16'h0020;
  localparam logic [15:0] REG_IRQ_ENABLE = 16'h0024;
  localparam logic [15:0] REG_EVT_OVERFLOW = 16'h0028;
  localparam logic [15:0] REG_EVT_LEVEL = 16'h002C;
  localparam logic [15:0] REG_EVT_CTRL = 16'h0030;

  // Interrupt causes
  localparam int unsigned IRQ_EVENT = 0;
  localparam int unsigned IRQ_OVERFLOW = 1;
  localparam int unsigned IRQ_PARITY = 2;
  localparam int unsigned IRQ_FEED = 3;
  localparam int unsigned IRQ_STOP = 4;
  localparam int unsigned IRQ_UNVERIFIED = 5;
  localparam int unsigned IRQ_TIMEOUT = 6;
  localparam int unsigned IRQ_W = 7;

  // Ports open one cycle after reset ends
  logic port_enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_enable_q <= 1'b0;
    end else begin
      port_enable_q <= 1'b1;
    end
  end

  // Access state
  typedef enum logic [2:0] {
    ACC_IDLE = 3'd0,
    ACC_UNIT = 3'd1,
    ACC_LANES = 3'd2,
    ACC_WRITE_RESP = 3'd3,
    ACC_READ_RESP = 3'd4
  } acc_state_e;

  acc_state_e acc_state_q;
  logic acc_write_q;
  logic [AXIL_ADDR_W-1:0] acc_addr_q;
  logic [31:0] acc_wdata_q;
  logic [31:0] acc_rdata_q;
  logic acc_error_q;
  logic prefer_read_q;
  logic [NUM_LANES_P-1:0] lane_wait_q;
  logic start_write;
  logic start_read;
  logic [AXIL_ADDR_W-1:0] start_addr;
  logic [3:0] start_window;
  logic [15:0] start_offset;
  logic start_partial;
  logic side_idle;

  assign start_write = port_enable_q && (acc_state_q == ACC_IDLE) && side_idle && s_axil_awvalid
      && s_axil_wvalid && (!s_axil_arvalid || !prefer_read_q);
  assign start_read = port_enable_q && (acc_state_q == ACC_IDLE) && side_idle && s_axil_arvalid
      && !start_write;
  assign start_addr = start_write ? s_axil_awaddr : s_axil_araddr;
  assign start_window = start_addr[19:16];
  assign start_offset = {start_addr[15:2], 2'b00};
  assign start_partial = start_write && (s_axil_wstrb != 4'hF);

  // Risk window writes beside the access in flight. They are taken whenever the access in flight
  // is not on the risk window itself, up to SIDE_DEPTH writes that wait for their responses. Each
  // goes to the risk gate as soon as the gate answers the one before, and the responses leave in
  // order after that of the held access, because write responses keep their order.
  logic [SIDE_DEPTH-1:0] side_valid_q;
  logic [SIDE_DEPTH-1:0] side_done_q;
  logic [SIDE_DEPTH-1:0] side_error_q;
  logic [SIDE_DEPTH-1:0] side_valid_d;
  logic [SIDE_DEPTH-1:0] side_done_d;
  logic [SIDE_DEPTH-1:0] side_error_d;
  logic [SIDE_DEPTH-1:0] port_valid_q;
  logic [SIDE_DEPTH-1:0][15:0] port_offset_q;
  logic [SIDE_DEPTH-1:0][31:0] port_wdata_q;
  logic [SIDE_DEPTH-1:0] port_valid_d;
  logic [SIDE_DEPTH-1:0][15:0] port_offset_d;
  logic [SIDE_DEPTH-1:0][31:0] port_wdata_d;
  logic start_side;
  logic side_partial;
  logic main_on_risk;
  logic main_write_open;
  logic port_answer;
  logic side_bvalid;
  logic side_taken;
  logic side_marked;
  logic side_placed;
  logic port_placed;

  assign side_idle = !side_valid_q[0];
  assign main_on_risk = (acc_state_q == ACC_UNIT) && (acc_addr_q[19:16] == WIN_RISK);
  assign main_write_open = acc_write_q && ((acc_state_q == ACC_UNIT)
      || (acc_state_q == ACC_LANES) || (acc_state_q == ACC_WRITE_RESP));
  assign start_side = port_enable_q && ((acc_state_q != ACC_IDLE) || !side_idle)
      && !side_valid_q[SIDE_DEPTH-1] && !main_on_risk && s_axil_awvalid && s_axil_wvalid
      && (s_axil_awaddr[19:16] == WIN_RISK);
  assign side_partial = s_axil_wstrb != 4'hF;
  assign port_answer = port_valid_q[0] && unit_ctrl_rsp[WIN_RISK].ready;
  assign side_bvalid = side_done_q[0] && !main_write_open;
  assign side_taken = side_bvalid && s_axil_bready;

  // Responses, oldest first
  always_comb begin
    side_valid_d = side_valid_q;
    side_done_d  = side_done_q;
    side_error_d = side_error_q;
    side_marked  = 1'b0;
    side_placed  = 1'b0;

    for (int i = 0; i < SIDE_DEPTH; i++) begin
      if (port_answer && !side_marked && side_valid_q[i] && !side_done_q[i]) begin
        side_done_d[i] = 1'b1;
        side_error_d[i] = unit_ctrl_rsp[WIN_RISK].error;
        side_marked = 1'b1;
      end
    end

    if (side_taken) begin
      side_valid_d = side_valid_d >> 1;
      side_done_d  = side_done_d >> 1;
      side_error_d = side_error_d >> 1;
    end

    // A partial write skips the risk gate and is answered at once
    for (int i = 0; i < SIDE_DEPTH; i++) begin
      if (start_side && !side_placed && !side_valid_d[i]) begin
        side_valid_d[i] = 1'b1;
        side_done_d[i] = side_partial;
        side_error_d[i] = side_partial;
        side_placed = 1'b1;
      end
    end
  end

  // Writes waiting for the risk gate, the one on its port first
  always_comb begin
    port_valid_d  = port_valid_q;
    port_offset_d = port_offset_q;
    port_wdata_d  = port_wdata_q;
    port_placed   = 1'b0;

    if (port_answer) begin
      port_valid_d  = port_valid_q >> 1;
      port_offset_d = port_offset_q >> 16;
      port_wdata_d  = port_wdata_q >> 32;
    end

    for (int i = 0; i < SIDE_DEPTH; i++) begin
      if (start_side && !side_partial && !port_placed && !port_valid_d[i]) begin
        port_valid_d[i] = 1'b1;
        port_offset_d[i] = {s_axil_awaddr[15:2], 2'b00};
        port_wdata_d[i] = s_axil_wdata;
        port_placed = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_valid_q  <= '0;
      side_done_q   <= '0;
      side_error_q  <= '0;
      port_valid_q  <= '0;
      port_offset_q <= '0;
      port_wdata_q  <= '0;
    end else begin
      side_valid_q  <= side_valid_d;
      side_done_q   <= side_done_d;
      side_error_q  <= side_error_d;
      port_valid_q  <= port_valid_d;
      port_offset_q <= port_offset_d;
      port_wdata_q  <= port_wdata_d;
    end
  end

  assign s_axil_awready = start_write || start_side;
  assign s_axil_wready  = start_write || start_side;
  assign s_axil_arready = start_read;

  // Window decode
  logic start_local;
  logic start_lane;
  logic start_unit;
  logic start_lane_common;
  logic [LANE_W-1:0] start_lane_index;

  assign start_local = (start_window == WIN_CTRL);
  assign start_lane = (start_window == WIN_LANE);
  assign start_unit = !start_local && !start_lane && (start_window <= WIN_TIME);
  assign start_lane_common = (start_offset >= LANE_COMMON_BASE);
  assign start_lane_index = start_offset[6+:LANE_W];

  // Own register file
  logic [31:0] scratch_q;
  logic [IRQ_W-1:0] irq_status_q;
  logic [IRQ_W-1:0] irq_enable_q;
  logic [31:0] evt_overflow_count;
  logic [$clog2(EVT_DEPTH):0] evt_level;
  logic evt_overflow_pulse;
  logic evt_taken_valid;
  tbt_event_t evt_taken;
  logic local_write;
  logic [31:0] local_rdata;
  logic local_error;
  logic overflow_clear;
  logic [IRQ_W-1:0] irq_set;

  assign local_write = start_write && start_local && !start_partial;
  assign overflow_clear = local_write && (start_offset == REG_EVT_CTRL) && s_axil_wdata[0];

  always_comb begin
    local_error = 1'b0;
    local_rdata = '0;
    case (start_offset)
      REG_ID: local_rdata = BLOCK_ID;
      REG_VERSION: local_rdata = BLOCK_VERSION;
      REG_SIZES0: begin
        local_rdata = {
          8'(NUM_TEMPLATES_P), 8'(NUM_CHANNELS_P), 8'(NUM_SESSIONS_P), 8'(NUM_LANES_P)
        };
      end
      REG_SIZES1: local_rdata = {16'(NUM_PAIRS_P), 16'(NUM_INSTRUMENTS_P)};
      REG_SCRATCH: local_rdata = scratch_q;
      REG_IRQ_STATUS: local_rdata = 32'(irq_status_q);
      REG_IRQ_ENABLE: local_rdata = 32'(irq_enable_q);
      REG_EVT_OVERFLOW: local_rdata = evt_overflow_count;
      REG_EVT_LEVEL: local_rdata = 32'(evt_level);
      REG_EVT_CTRL: local_rdata = '0;
      default: local_error = 1'b1;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scratch_q <= '0;
      irq_enable_q <= '0;
    end else if (local_write) begin
      case (start_offset)
        REG_SCRATCH: scratch_q <= s_axil_wdata;
        REG_IRQ_ENABLE: irq_enable_q <= s_axil_wdata[IRQ_W-1:0];
        default: ;
      endcase
    end
  end

  // Interrupt causes from the events as they enter the queue
  always_comb begin
    irq_set = '0;
    irq_set[IRQ_OVERFLOW] = evt_overflow_pulse;
    if (evt_taken_valid) begin
      case (evt_taken.code)
        EVT_PARITY: irq_set[IRQ_PARITY] = 1'b1;
        EVT_GAP, EVT_STALE: irq_set[IRQ_FEED] = 1'b1;
        EVT_KILL, EVT_HEARTBEAT_LAPSE: irq_set[IRQ_STOP] = 1'b1;
        EVT_UNVERIFIED_SEND: irq_set[IRQ_UNVERIFIED] = 1'b1;
        EVT_PENDING_TIMEOUT: irq_set[IRQ_TIMEOUT] = 1'b1;
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
    end else begin
      for (int i = 1; i < IRQ_W; i++) begin
        if (irq_set[i]) begin
          irq_status_q[i] <= 1'b1;
        end else if (local_write && (start_offset == REG_IRQ_STATUS) && s_axil_wdata[i]) begin
          irq_status_q[i] <= 1'b0;
        end
      end
      irq_status_q[IRQ_EVENT] <= (evt_level != '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq <= 1'b0;
    end else begin
      irq <= |(irq_status_q & irq_enable_q);
    end
  end

  // Access sequencing
  logic [15:0] unit_ready;
  logic [NUM_LANES_P-1:0] lane_ready;
  logic [15:0] unit_error;
  logic [NUM_LANES_P-1:0] lane_error;
  logic [3:0] acc_window;
  logic acc_unit_done;
  logic acc_lanes_done;

  assign acc_window = acc_addr_q[19:16];

  always_comb begin
    for (int w = 0; w < 16; w++) begin
      unit_ready[w] = unit_ctrl_rsp[w].ready;
      unit_error[w] = unit_ctrl_rsp[w].error;
    end
    for (int l = 0; l < NUM_LANES_P; l++) begin
      lane_ready[l] = lane_ctrl_rsp[l].ready;
      lane_error[l] = lane_ctrl_rsp[l].error;
    end
  end

  assign acc_unit_done  = (acc_state_q == ACC_UNIT) && unit_ready[acc_window];
  assign acc_lanes_done = (acc_state_q == ACC_LANES) && ((lane_wait_q & ~lane_ready) == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_state_q <= ACC_IDLE;
      acc_write_q <= 1'b0;
      acc_addr_q <= '0;
      acc_wdata_q <= '0;
      acc_rdata_q <= '0;
      acc_error_q <= 1'b0;
      prefer_read_q <= 1'b0;
      lane_wait_q <= '0;
    end else begin
      case (acc_state_q)
        ACC_IDLE: begin
          if (start_write || start_read) begin
            acc_write_q <= start_write;
            acc_addr_q <= start_addr;
            acc_wdata_q <= s_axil_wdata;
            acc_rdata_q <= '0;
            acc_error_q <= 1'b0;
            prefer_read_q <= start_write;
            if (start_partial || (!start_local && !start_lane && !start_unit)) begin
              acc_error_q <= 1'b1;
              acc_state_q <= start_write ? ACC_WRITE_RESP : ACC_READ_RESP;
            end else if (start_local) begin
              acc_rdata_q <= local_rdata;
              acc_error_q <= local_error;
              acc_state_q <= start_write ? ACC_WRITE_RESP : ACC_READ_RESP;
            end else if (start_lane) begin
              acc_state_q <= ACC_LANES;
              if (start_lane_common && start_write) begin
                lane_wait_q <= '1;
              end else if (start_lane_common) begin
                lane_wait_q <= NUM_LANES_P'(1);
              end else begin
                lane_wait_q <= NUM_LANES_P'(1) << start_lane_index;
              end
            end else begin
              acc_state_q <= ACC_UNIT;
            end
          end
        end
        ACC_UNIT: begin
          if (acc_unit_done) begin
            acc_rdata_q <= unit_ctrl_rsp[acc_window].rdata;
            acc_error_q <= unit_error[acc_window];
            acc_state_q <= acc_write_q ? ACC_WRITE_RESP : ACC_READ_RESP;
          end
        end
        ACC_LANES: begin
          for (int l = 0; l < NUM_LANES_P; l++) begin
            if (lane_wait_q[l] && lane_ready[l]) begin
              lane_wait_q[l] <= 1'b0;
              if (lane_error[l]) begin
                acc_error_q <= 1'b1;
              end
              if (!acc_write_q) begin
                acc_rdata_q <= lane_ctrl_rsp[l].rdata;
              end
            end
          end
          if (acc_lanes_done) begin
            acc_state_q <= acc_write_q ? ACC_WRITE_RESP : ACC_READ_RESP;
          end
        end
        ACC_WRITE_RESP: begin
          if (s_axil_bready) begin
            acc_state_q <= ACC_IDLE;
          end
        end
        ACC_READ_RESP: begin
          if (s_axil_rready) begin
            acc_state_q <= ACC_IDLE;
          end
        end
        default: acc_state_q <= ACC_IDLE;
      endcase
    end
  end

  assign s_axil_bvalid = (acc_state_q == ACC_WRITE_RESP) || side_bvalid;
  assign s_axil_bresp  = (side_bvalid ? side_error_q[0] : acc_error_q) ? RESP_SLVERR : RESP_OKAY;
  assign s_axil_rvalid = (acc_state_q == ACC_READ_RESP);
  assign s_axil_rresp  = acc_error_q ? RESP_SLVERR : RESP_OKAY;
  assign s_axil_rdata  = acc_rdata_q;

  // Requests to the units, held until each answers
  always_comb begin
    for (int w = 0; w < 16; w++) begin
      ctrl_unit_req[w].valid = (acc_state_q == ACC_UNIT) && (acc_window == 4'(w));
      ctrl_unit_req[w].write = acc_write_q;
      ctrl_unit_req[w].addr  = {acc_addr_q[15:2], 2'b00};
      ctrl_unit_req[w].wdata = acc_wdata_q;
    end
    if (port_valid_q[0]) begin
      ctrl_unit_req[WIN_RISK] = '{
          valid: 1'b1,
          write: 1'b1,
          addr: port_offset_q[0],
          wdata: port_wdata_q[0]
      };
    end
    for (int l = 0; l < NUM_LANES_P; l++) begin
      ctrl_lane_req[l].valid = (acc_state_q == ACC_LANES) && lane_wait_q[l];
      ctrl_lane_req[l].write = acc_write_q;
      ctrl_lane_req[l].addr  = {acc_addr_q[15:2], 2'b00};
      ctrl_lane_req[l].wdata = acc_wdata_q;
    end
  end

  // Event queue
  tbt_ctrl_evt #(
      .NUM_SOURCES(NUM_EVT_SOURCES),
      .DEPTH      (EVT_DEPTH),
      .OVERFLOW_W (EVT_OVERFLOW_W)
  ) u_evt (
      .clk                (clk),
      .rst_n              (rst_n),
      .unit_ctrl_evt      (unit_ctrl_evt),
      .unit_ctrl_evt_valid(unit_ctrl_evt_valid),
      .ctrl_unit_evt_ready(ctrl_unit_evt_ready),
      .unit_ctrl_evt_drop (unit_ctrl_evt_drop),
      .time_all_tod       (time_all_tod),
      .port_enable        (port_enable_q),
      .overflow_clear     (overflow_clear),
      .m_axis_evt_tdata   (m_axis_evt_tdata),
      .m_axis_evt_tvalid  (m_axis_evt_tvalid),
      .m_axis_evt_tready  (m_axis_evt_tready),
      .m_axis_evt_tlast   (m_axis_evt_tlast),
      .evt_overflow_count (evt_overflow_count),
      .evt_level          (evt_level),
      .evt_overflow_pulse (evt_overflow_pulse),
      .ctrl_time_evt_drop (ctrl_time_evt_drop),
      .evt_taken_valid    (evt_taken_valid),
      .evt_taken          (evt_taken)
  );

  logic unused_ok;
  assign unused_ok = ^{s_axil_awprot, s_axil_arprot, acc_addr_q[1:0], evt_taken};

endmodule
