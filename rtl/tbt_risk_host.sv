// Host window of the risk gate with the token buckets, kill switch, heartbeat
// watchdog and the position tables behind it
module tbt_risk_host
  import tbt_pkg::*;
#(
    parameter  int unsigned NUM_INSTRUMENTS = tbt_pkg::NUM_INSTRUMENTS,
    parameter  int unsigned NUM_LANES       = tbt_pkg::NUM_LANES,
    localparam int unsigned PAIR_LEVEL_W    = 8,
    localparam int unsigned GLOBAL_LEVEL_W  = 16
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  tbt_host_req_t                                    host_req,
    output tbt_host_rsp_t                                    host_rsp,
    input  logic            [     NUM_LANES-1:0]             taken,
    input  logic            [     NUM_LANES-1:0][PAIR_W-1:0] taken_pair,
    input  logic            [     NUM_LANES-1:0]             failed,
    output logic                                             pos_parity_error,
    input  tbt_order_done_t                                  ord_risk_done,
    input  tbt_pos_read_t   [     NUM_LANES-1:0]             lane_risk_pos_rd,
    output tbt_pos_pair_t   [     NUM_LANES-1:0]             risk_lane_pos,
    output logic                                             kill_switch,
    output logic                                             heartbeat_lapse,
    output logic                                             parity_fault,
    output logic            [GLOBAL_LEVEL_W-1:0]             global_level,
    output logic            [  PAIR_LEVEL_W-1:0]             pair_level      [NUM_PAIRS],
    output logic                                             kill_event,
    output logic                                             lapse_event
);

  localparam int unsigned ADDR_W = (NUM_INSTRUMENTS > 1) ? $clog2(NUM_INSTRUMENTS) : 1;

  // Register offsets
  localparam logic [HOST_ADDR_W-1:0] CONTROL = 16'h0000;
  localparam logic [HOST_ADDR_W-1:0] STATUS = 16'h0004;
  localparam logic [HOST_ADDR_W-1:0] PARITY_FAULT = 16'h0008;
  localparam logic [HOST_ADDR_W-1:0] HEARTBEAT = 16'h000C;
  localparam logic [HOST_ADDR_W-1:0] HEARTBEAT_WINDOW = 16'h0010;
  localparam logic [HOST_ADDR_W-1:0] GLOBAL_DEPTH = 16'h0020;
  localparam logic [HOST_ADDR_W-1:0] GLOBAL_PERIOD = 16'h0024;
  localparam logic [HOST_ADDR_W-1:0] GLOBAL_LEVEL = 16'h0028;
  localparam logic [HOST_ADDR_W-1:0] PAIR_DEPTH = 16'h0030;
  localparam logic [HOST_ADDR_W-1:0] PAIR_PERIOD = 16'h0034;
  localparam logic [HOST_ADDR_W-1:0] ADJUST_QTY = 16'h0040;
  localparam logic [HOST_ADDR_W-1:0] ADJUST_COMMIT = 16'h0044;
  localparam logic [HOST_ADDR_W-1:0] POS_READ = 16'h0048;
  localparam logic [HOST_ADDR_W-1:0] POS_DATA = 16'h004C;
  localparam logic [HOST_ADDR_W-1:0] SLOT_DATA = 16'h0050;
  localparam logic [HOST_ADDR_W-1:0] SLOT_STAGE = 16'h0054;
  localparam logic [HOST_ADDR_W-1:0] SLOT_COMMIT = 16'h0058;
  localparam logic [HOST_ADDR_W-1:0] PASS_COUNT = 16'h0060;
  localparam logic [HOST_ADDR_W-1:0] FAIL_COUNT = 16'h0064;
  localparam logic [HOST_ADDR_W-1:0] PAIR_LEVEL_BASE = 16'h0400;

  // Operation kinds of the position stage
  localparam logic [1:0] OP_ADD = 2'd0;
  localparam logic [1:0] OP_REMAP = 2'd1;
  localparam logic [1:0] OP_READ = 2'd2;

  typedef enum logic [1:0] {
    HOST_IDLE,
    HOST_OP,
    HOST_OP_WAIT,
    HOST_ANSWER
  } host_state_e;

  host_state_e                      state;
  logic                             answer_error;
  logic        [              31:0] answer_data;
  logic                             heartbeat_enable;
  logic        [              31:0] heartbeat_window;
  logic        [              31:0] heartbeat_count;
  logic        [GLOBAL_LEVEL_W-1:0] global_depth;
  logic        [              31:0] global_period;
  logic        [              31:0] global_count;
  logic        [  PAIR_LEVEL_W-1:0] pair_depth;
  logic        [              31:0] pair_period;
  logic        [              31:0] pair_count;
  logic signed [         POS_W-1:0] adjust_qty;
  logic        [              31:0] slot_stage;
  logic        [         POS_W-1:0] pos_data;
  logic        [              31:0] slot_data;
  logic        [              31:0] pass_count;
  logic        [              31:0] fail_count;
  logic        [               1:0] op_kind;
  logic        [        ADDR_W-1:0] op_instrument;

  logic                             host_write;
  assign host_write = (state == HOST_IDLE) && host_req.valid && host_req.write;

  // ---------------------------------------------------------------------------
  // Position tables

  logic                           op_ready;
  logic                           op_done;
  logic                           op_error;
  logic signed    [    POS_W-1:0] op_pos;
  tbt_pair_slot_t [NUM_LANES-1:0] op_slots_read;
  tbt_pair_slot_t [NUM_LANES-1:0] op_slots;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      op_slots[lane] = slot_stage[8*lane+:8];
    end
  end

  tbt_risk_pos #(
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS),
      .NUM_LANES      (NUM_LANES)
  ) u_pos (
      .clk               (clk),
      .rst_n             (rst_n),
      .ord_risk_done     (ord_risk_done),
      .lane_risk_pos_rd  (lane_risk_pos_rd),
      .risk_lane_pos     (risk_lane_pos),
      .host_op_valid     (state == HOST_OP),
      .host_op_kind      (op_kind),
      .host_op_instrument(op_instrument),
      .host_op_qty       (adjust_qty),
      .host_op_slots     (op_slots),
      .host_op_ready     (op_ready),
      .host_op_done      (op_done),
      .host_op_error     (op_error),
      .host_op_pos       (op_pos),
      .host_op_slots_read(op_slots_read),
      .parity_error      (pos_parity_error)
  );

  // ---------------------------------------------------------------------------
  // Register reads

  logic              read_hit;
  logic [      31:0] read_data;
  logic [PAIR_W-1:0] read_pair;

  assign read_pair = host_req.addr[PAIR_W+1:2];

  always_comb begin
    read_hit  = 1'b1;
    read_data = '0;
    if (host_req.addr >= PAIR_LEVEL_BASE && host_req.addr < PAIR_LEVEL_BASE + 16'(4 * NUM_PAIRS)) begin
      read_data = 32'(pair_level[read_pair]);
    end else begin
      case (host_req.addr)
        CONTROL: read_data = {30'd0, heartbeat_enable, kill_switch};
        STATUS: read_data = {29'd0, parity_fault, heartbeat_lapse, kill_switch || heartbeat_lapse};
        PARITY_FAULT: read_data = {31'd0, parity_fault};
        HEARTBEAT_WINDOW: read_data = heartbeat_window;
        GLOBAL_DEPTH: read_data = 32'(global_depth);
        GLOBAL_PERIOD: read_data = global_period;
        GLOBAL_LEVEL: read_data = 32'(global_level);
        PAIR_DEPTH: read_data = 32'(pair_depth);
        PAIR_PERIOD: read_data = pair_period;
        ADJUST_QTY: read_data = adjust_qty;
        POS_DATA: read_data = pos_data;
        SLOT_DATA: read_data = slot_data;
        SLOT_STAGE: read_data = slot_stage;
        PASS_COUNT: read_data = pass_count;
        FAIL_COUNT: read_data = fail_count;
        default: read_hit = 1'b0;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Request handling

  logic target_in_range;
  assign target_in_range = {1'b0, host_req.wdata[INST_W-1:0]} < (INST_W + 1)'(NUM_INSTRUMENTS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state         <= HOST_IDLE;
      answer_error  <= 1'b0;
      answer_data   <= '0;
      op_kind       <= OP_READ;
      op_instrument <= '0;
    end else begin
      case (state)
        HOST_IDLE: begin
          if (host_req.valid) begin
            answer_error  <= 1'b0;
            answer_data   <= '0;
            op_instrument <= ADDR_W'(host_req.wdata[INST_W-1:0]);
            state         <= HOST_ANSWER;
            if (host_req.write) begin
              case (host_req.addr)
                CONTROL, PARITY_FAULT, HEARTBEAT, HEARTBEAT_WINDOW, GLOBAL_DEPTH, GLOBAL_PERIOD,
                PAIR_DEPTH, PAIR_PERIOD, ADJUST_QTY, SLOT_STAGE:
                ;
                ADJUST_COMMIT, POS_READ, SLOT_COMMIT: begin
                  if (target_in_range) begin
                    state <= HOST_OP;
                  end else begin
                    answer_error <= 1'b1;
                  end
                  case (host_req.addr)
                    ADJUST_COMMIT: op_kind <= OP_ADD;
                    SLOT_COMMIT: op_kind <= OP_REMAP;
                    default: op_kind <= OP_READ;
                  endcase
                end
                default: answer_error <= 1'b1;
              endcase
            end else begin
              answer_data  <= read_data;
              answer_error <= !read_hit;
            end
          end
        end
        HOST_OP: begin
          if (op_ready) begin
            state <= HOST_OP_WAIT;
          end
        end
        HOST_OP_WAIT: begin
          if (op_done) begin
            answer_error <= op_error;
            state        <= HOST_ANSWER;
          end
        end
        default: begin
          state <= HOST_IDLE;
        end
      endcase
    end
  end

  assign host_rsp.ready = state == HOST_ANSWER;
  assign host_rsp.error = answer_error;
  assign host_rsp.rdata = answer_data;

  // Read-back of the last position operation
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pos_data  <= '0;
      slot_data <= '0;
    end else if (state == HOST_OP_WAIT && op_done) begin
      pos_data <= op_pos;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        slot_data[8*lane+:8] <= op_slots_read[lane];
      end
    end
  end

  // Configuration registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kill_switch      <= 1'b0;
      heartbeat_enable <= 1'b0;
      heartbeat_window <= '0;
      global_depth     <= '0;
      global_period    <= '0;
      pair_depth       <= '0;
      pair_period      <= '0;
      adjust_qty       <= '0;
      slot_stage       <= '0;
    end else if (host_write) begin
      case (host_req.addr)
        CONTROL: begin
          kill_switch      <= host_req.wdata[0];
          heartbeat_enable <= host_req.wdata[1];
        end
        HEARTBEAT_WINDOW: heartbeat_window <= host_req.wdata;
        GLOBAL_DEPTH: global_depth <= host_req.wdata[GLOBAL_LEVEL_W-1:0];
        GLOBAL_PERIOD: global_period <= host_req.wdata;
        PAIR_DEPTH: pair_depth <= host_req.wdata[PAIR_LEVEL_W-1:0];
        PAIR_PERIOD: pair_period <= host_req.wdata;
        ADJUST_QTY: adjust_qty <= host_req.wdata;
        SLOT_STAGE: slot_stage <= host_req.wdata;
        default: ;
      endcase
    end
  end

  assign kill_event = host_write && host_req.addr == CONTROL && host_req.wdata[0] && !kill_switch;

  // Heartbeat watchdog
  logic heartbeat_write;
  assign heartbeat_write = host_write && host_req.addr == HEARTBEAT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      heartbeat_count <= '0;
      heartbeat_lapse <= 1'b0;
    end else if (heartbeat_write || !heartbeat_enable) begin
      heartbeat_count <= '0;
      heartbeat_lapse <= 1'b0;
    end else begin
      if (heartbeat_count != '1) begin
        heartbeat_count <= heartbeat_count + 1'b1;
      end
      if (heartbeat_count >= heartbeat_window) begin
        heartbeat_lapse <= 1'b1;
      end
    end
  end

  assign lapse_event = heartbeat_enable && !heartbeat_write && !heartbeat_lapse
      && heartbeat_count >= heartbeat_window;

  // Parity fault, cleared by writing one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_fault <= 1'b0;
    end else if (pos_parity_error) begin
      parity_fault <= 1'b1;
    end else if (host_write && host_req.addr == PARITY_FAULT && host_req.wdata[0]) begin
      parity_fault <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Token buckets: one token a period, up to the depth

  logic global_tick;
  logic pair_tick;

  assign global_tick = (global_period != '0) && (global_count >= global_period - 1'b1);
  assign pair_tick   = (pair_period != '0) && (pair_count >= pair_period - 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      global_count <= '0;
      pair_count   <= '0;
    end else begin
      global_count <= global_tick ? '0 : global_count + 1'b1;
      pair_count   <= pair_tick ? '0 : pair_count + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      global_level <= '0;
    end else begin
      logic [GLOBAL_LEVEL_W:0] level;
      level = {1'b0, global_level};
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        level -= (GLOBAL_LEVEL_W + 1)'(taken[lane]);
      end
      if (global_tick) begin
        level += 1'b1;
      end
      if (level > {1'b0, global_depth}) begin
        level = {1'b0, global_depth};
      end
      global_level <= level[GLOBAL_LEVEL_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int pair = 0; pair < NUM_PAIRS; pair++) begin
        pair_level[pair] <= '0;
      end
    end else begin
      for (int pair = 0; pair < NUM_PAIRS; pair++) begin
        logic [PAIR_LEVEL_W:0] level;
        level = {1'b0, pair_level[pair]};
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          if (taken[lane] && taken_pair[lane] == PAIR_W'(pair)) begin
            level -= 1'b1;
          end
        end
        if (pair_tick) begin
          level += 1'b1;
        end
        if (level > {1'b0, pair_depth}) begin
          level = {1'b0, pair_depth};
        end
        pair_level[pair] <= level[PAIR_LEVEL_W-1:0];
      end
    end
  end

  // Counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_count <= '0;
      fail_count <= '0;
    end else begin
      pass_count <= pass_count + 32'($countones(taken));
      fail_count <= fail_count + 32'($countones(failed));
    end
  end

endmodule
