// Host window of the risk gate with the kill switch, heartbeat watchdog and
// parity faults, and the buckets and position tables behind it
module tbt_risk_host
  import tbt_pkg::*;
#(
    parameter  int unsigned NUM_INSTRUMENTS = tbt_pkg::NUM_INSTRUMENTS,
    parameter  int unsigned NUM_PAIRS       = tbt_pkg::NUM_PAIRS,
    parameter  int unsigned NUM_LANES       = tbt_pkg::NUM_LANES,
    localparam int unsigned PAIR_LEVEL_W    = 8,
    localparam int unsigned GLOBAL_LEVEL_W  = 16
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  tbt_host_req_t                        host_req,
    output tbt_host_rsp_t                        host_rsp,
    input  logic            [     NUM_LANES-1:0] passed,
    input  logic            [     NUM_LANES-1:0] failed,
    input  tbt_order_done_t                      ord_risk_done,
    input  tbt_pos_read_t   [     NUM_LANES-1:0] lane_risk_pos_rd,
    output tbt_pos_pair_t   [     NUM_LANES-1:0] risk_lane_pos,
    input  tbt_slot_upd_t                        book_risk_slot_upd,
    output logic                                 risk_book_slot_done,
    output logic                                 kill_switch,
    output logic                                 heartbeat_lapse,
    output logic                                 global_inhibit,
    output logic            [     NUM_PAIRS-1:0] pair_inhibit,
    output logic            [     NUM_PAIRS-1:0] pair_row_bad,
    output logic            [GLOBAL_LEVEL_W-1:0] global_level,
    output logic            [  PAIR_LEVEL_W-1:0] pair_level         [NUM_PAIRS],
    output logic                                 parity_error,
    output logic                                 kill_event,
    output logic                                 lapse_event
);

  localparam int unsigned ADDR_W = (NUM_INSTRUMENTS > 1) ? $clog2(NUM_INSTRUMENTS) : 1;
  localparam int unsigned PAIR_INDEX_W = (NUM_PAIRS > 1) ? $clog2(NUM_PAIRS) : 1;
  localparam int unsigned PAIR_PERIOD_W = 16;
  localparam int unsigned PAIR_ROW_W = 1 + PAIR_LEVEL_W + PAIR_PERIOD_W;

  // Register offsets
  localparam logic [HOST_ADDR_W-1:0] CONTROL = 16'h0000;
  localparam logic [HOST_ADDR_W-1:0] STATUS = 16'h0004;
  localparam logic [HOST_ADDR_W-1:0] PARITY_FAULT = 16'h0008;
  localparam logic [HOST_ADDR_W-1:0] HEARTBEAT = 16'h000C;
  localparam logic [HOST_ADDR_W-1:0] HEARTBEAT_WINDOW = 16'h0010;
  localparam logic [HOST_ADDR_W-1:0] PARITY_INJECT = 16'h0014;
  localparam logic [HOST_ADDR_W-1:0] GLOBAL_DEPTH = 16'h0020;
  localparam logic [HOST_ADDR_W-1:0] GLOBAL_PERIOD = 16'h0024;
  localparam logic [HOST_ADDR_W-1:0] GLOBAL_LEVEL = 16'h0028;
  localparam logic [HOST_ADDR_W-1:0] PAIR_TICK = 16'h0030;
  localparam logic [HOST_ADDR_W-1:0] ADJUST_QTY = 16'h0040;
  localparam logic [HOST_ADDR_W-1:0] ADJUST_COMMIT = 16'h0044;
  localparam logic [HOST_ADDR_W-1:0] POS_READ = 16'h0048;
  localparam logic [HOST_ADDR_W-1:0] POS_DATA = 16'h004C;
  localparam logic [HOST_ADDR_W-1:0] SLOT_DATA = 16'h0050;
  localparam logic [HOST_ADDR_W-1:0] POS_SET = 16'h005C;
  localparam logic [HOST_ADDR_W-1:0] PASS_COUNT = 16'h0060;
  localparam logic [HOST_ADDR_W-1:0] FAIL_COUNT = 16'h0064;
  localparam logic [HOST_ADDR_W-1:0] PAIR_LEVEL_BASE = 16'h0400;
  localparam logic [HOST_ADDR_W-1:0] PAIR_TABLE_BASE = 16'h0800;

  // PARITY_INJECT bits
  localparam int unsigned INJECT_PAIR_TABLE = 3;
  localparam int unsigned INJECT_GLOBAL = 4;
  localparam int unsigned INJECT_SLOT_COPY = 5;

  // Operation kinds of the position stage
  localparam logic [1:0] OP_ADD = 2'd0;
  localparam logic [1:0] OP_SET = 2'd1;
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
  logic                             global_parity;
  logic        [              31:0] pair_tick;
  logic signed [         POS_W-1:0] adjust_qty;
  logic        [         POS_W-1:0] pos_data;
  logic        [              31:0] slot_data;
  logic        [              31:0] pass_count;
  logic        [              31:0] fail_count;
  logic        [               1:0] op_kind;
  logic        [        ADDR_W-1:0] op_instrument;
  logic                             slot_fault;
  logic                             global_table_bad;
  logic                             inject_pair_table;
  logic                             inject_global;

  logic                             host_write;
  assign host_write = (state == HOST_IDLE) && host_req.valid && host_req.write;

  // ---------------------------------------------------------------------------
  // Position tables

  logic                           op_ready;
  logic                           op_done;
  logic                           op_error;
  logic signed    [    POS_W-1:0] op_pos;
  tbt_pair_slot_t [NUM_LANES-1:0] op_slots_read;
  logic                           inject_write;
  logic           [          3:0] pos_inject;
  logic                           pos_parity_error;
  logic                           slot_parity_error;

  assign inject_write = host_write && host_req.addr == PARITY_INJECT;

  tbt_risk_pos #(
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS),
      .NUM_PAIRS      (NUM_PAIRS),
      .NUM_LANES      (NUM_LANES)
  ) u_pos (
      .clk                (clk),
      .rst_n              (rst_n),
      .ord_risk_done      (ord_risk_done),
      .lane_risk_pos_rd   (lane_risk_pos_rd),
      .risk_lane_pos      (risk_lane_pos),
      .book_risk_slot_upd (book_risk_slot_upd),
      .risk_book_slot_done(risk_book_slot_done),
      .host_op_valid      (state == HOST_OP),
      .host_op_kind       (op_kind),
      .host_op_instrument (op_instrument),
      .host_op_qty        (adjust_qty),
      .host_op_ready      (op_ready),
      .host_op_done       (op_done),
      .host_op_error      (op_error),
      .host_op_pos        (op_pos),
      .host_op_slots_read (op_slots_read),
      .inject_write       (inject_write),
      .inject_value       ({host_req.wdata[INJECT_SLOT_COPY], host_req.wdata[2:0]}),
      .inject             (pos_inject),
      .pair_inhibit       (pair_inhibit),
      .parity_error       (pos_parity_error),
      .slot_parity_error  (slot_parity_error)
  );

  // ---------------------------------------------------------------------------
  // Token buckets

  logic                    table_write;
  logic [PAIR_INDEX_W-1:0] table_pair;
  logic [  PAIR_ROW_W-1:0] pair_row    [NUM_PAIRS];

  assign table_pair = host_req.addr[PAIR_INDEX_W+1:2];
  assign table_write = host_write && host_req.addr >= PAIR_TABLE_BASE
      && host_req.addr < PAIR_TABLE_BASE + 16'(4 * NUM_PAIRS);

  tbt_risk_bucket #(
      .NUM_PAIRS_P(NUM_PAIRS)
  ) u_bucket (
      .clk             (clk),
      .rst_n           (rst_n),
      .table_we        (table_write),
      .table_pair      (table_pair),
      .table_depth     (host_req.wdata[16+:PAIR_LEVEL_W]),
      .table_period    (host_req.wdata[PAIR_PERIOD_W-1:0]),
      .table_inject    (inject_pair_table),
      .pair_tick_period(pair_tick),
      .global_depth    (global_depth),
      .global_period   (global_period),
      .charge          (ord_risk_done.valid && !ord_risk_done.aborted),
      .charge_pair     (ord_risk_done.pair),
      .global_level    (global_level),
      .pair_level      (pair_level),
      .pair_row        (pair_row)
  );

  always_comb begin
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      pair_row_bad[pair] = ^pair_row[pair];
    end
  end

  // ---------------------------------------------------------------------------
  // Register reads

  logic                    read_hit;
  logic [            31:0] read_data;
  logic [PAIR_INDEX_W-1:0] read_pair;

  assign read_pair = host_req.addr[PAIR_INDEX_W+1:2];

  always_comb begin
    read_hit  = 1'b1;
    read_data = '0;
    if (host_req.addr >= PAIR_LEVEL_BASE && host_req.addr < PAIR_LEVEL_BASE + 16'(4 * NUM_PAIRS)) begin
      read_data = {
        14'd0, pair_row_bad[read_pair], pair_inhibit[read_pair], 8'd0, pair_level[read_pair]
      };
    end else if (host_req.addr >= PAIR_TABLE_BASE
        && host_req.addr < PAIR_TABLE_BASE + 16'(4 * NUM_PAIRS)) begin
      read_data = 32'(pair_row[read_pair][PAIR_ROW_W-2:0]);
    end else begin
      case (host_req.addr)
        CONTROL: read_data = {30'd0, heartbeat_enable, kill_switch};
        STATUS:
        read_data = {
          29'd0,
          slot_fault || global_table_bad || (|pair_inhibit) || (|pair_row_bad),
          heartbeat_lapse,
          kill_switch || heartbeat_lapse
        };
        PARITY_FAULT:
        read_data = {28'd0, |pair_row_bad, |pair_inhibit, global_table_bad, slot_fault};
        HEARTBEAT_WINDOW: read_data = heartbeat_window;
        PARITY_INJECT:
        read_data = 32'({pos_inject[3], inject_global, inject_pair_table, pos_inject[2:0]});
        GLOBAL_DEPTH: read_data = 32'(global_depth);
        GLOBAL_PERIOD: read_data = global_period;
        GLOBAL_LEVEL: read_data = 32'(global_level);
        PAIR_TICK: read_data = pair_tick;
        ADJUST_QTY: read_data = adjust_qty;
        POS_DATA: read_data = pos_data;
        SLOT_DATA: read_data = slot_data;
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
                CONTROL, PARITY_FAULT, HEARTBEAT, HEARTBEAT_WINDOW, PARITY_INJECT, GLOBAL_DEPTH,
                GLOBAL_PERIOD, PAIR_TICK, ADJUST_QTY:
                ;
                ADJUST_COMMIT, POS_READ, POS_SET: begin
                  if (target_in_range) begin
                    state <= HOST_OP;
                  end else begin
                    answer_error <= 1'b1;
                  end
                  case (host_req.addr)
                    ADJUST_COMMIT: op_kind <= OP_ADD;
                    POS_SET: op_kind <= OP_SET;
                    default: op_kind <= OP_READ;
                  endcase
                end
                default: answer_error <= !table_write;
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
      pair_tick        <= '0;
      adjust_qty       <= '0;
    end else if (host_write) begin
      case (host_req.addr)
        CONTROL: begin
          kill_switch      <= host_req.wdata[0];
          heartbeat_enable <= host_req.wdata[1];
        end
        HEARTBEAT_WINDOW: heartbeat_window <= host_req.wdata;
        GLOBAL_DEPTH: global_depth <= host_req.wdata[GLOBAL_LEVEL_W-1:0];
        GLOBAL_PERIOD: global_period <= host_req.wdata;
        PAIR_TICK: pair_tick <= host_req.wdata;
        ADJUST_QTY: adjust_qty <= host_req.wdata;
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

  // ---------------------------------------------------------------------------
  // Parity: injection, the global bucket's registers and the slot fault

  logic global_write;
  assign global_write = host_write && (host_req.addr == GLOBAL_DEPTH || host_req.addr == GLOBAL_PERIOD);

  // An inject bit is used by the next write of its table, then clears
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inject_pair_table <= 1'b0;
      inject_global     <= 1'b0;
    end else if (inject_write) begin
      inject_pair_table <= host_req.wdata[INJECT_PAIR_TABLE];
      inject_global     <= host_req.wdata[INJECT_GLOBAL];
    end else begin
      if (table_write) begin
        inject_pair_table <= 1'b0;
      end
      if (global_write) begin
        inject_global <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      global_parity <= 1'b0;
    end else if (global_write) begin
      global_parity <= inject_global ^ ^(host_req.addr == GLOBAL_DEPTH
          ? {host_req.wdata[GLOBAL_LEVEL_W-1:0], global_period}
          : {global_depth, host_req.wdata});
    end
  end

  assign global_table_bad = ^{global_parity, global_depth, global_period};

  // A slot row with both copies bad cannot name the pairs to stop, so it stops them all
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_fault <= 1'b0;
    end else if (slot_parity_error) begin
      slot_fault <= 1'b1;
    end else if (host_write && host_req.addr == PARITY_FAULT && host_req.wdata[0]) begin
      slot_fault <= 1'b0;
    end
  end

  assign global_inhibit = slot_fault || global_table_bad;

  // Table errors found in flops are reported once, when they appear
  logic                 global_table_bad_q;
  logic [NUM_PAIRS-1:0] pair_row_bad_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      global_table_bad_q <= 1'b0;
      pair_row_bad_q     <= '0;
      parity_error       <= 1'b0;
    end else begin
      global_table_bad_q <= global_table_bad;
      pair_row_bad_q <= pair_row_bad;
      parity_error       <= pos_parity_error || (global_table_bad && !global_table_bad_q)
          || (|(pair_row_bad & ~pair_row_bad_q));
    end
  end

  // Counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_count <= '0;
      fail_count <= '0;
    end else begin
      pass_count <= pass_count + 32'($countones(passed));
      fail_count <= fail_count + 32'($countones(failed));
    end
  end

endmodule
