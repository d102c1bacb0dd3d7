// Events and error counts of the risk gate. Each lane has its own queue of
// four fail events. The kill, lapse and parity events carry only their code, so
// they share a queue of four codes that takes all of them raised in one cycle,
// parity first, and we rebuild the event at the output. The queues are drained
// lowest lane first and the code queue last.
module tbt_risk_evt
  import tbt_pkg::*;
#(
    parameter int unsigned NUM_LANES = tbt_pkg::NUM_LANES
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  tbt_lane_action_t [NUM_LANES-1:0] b_action,
    input  logic             [NUM_LANES-1:0] b_live,
    input  tbt_emask_t       [NUM_LANES-1:0] b_dep,
    input  logic             [NUM_LANES-1:0] b_pass,
    input  tbt_risk_reason_t [NUM_LANES-1:0] b_reason,
    input  logic             [NUM_LANES-1:0] failed,
    input  tbt_risk_result_t [NUM_LANES-1:0] risk_lane_result,
    input  logic                             parity_error,
    input  logic                             kill_event,
    input  logic                             lapse_event,
    output tbt_event_t                       evt,
    output logic                             evt_valid,
    input  logic                             evt_ready,
    output tbt_unit_drop_t                   evt_drop,
    output tbt_risk_stat_t                   risk_time_stat
);

  // Code queue, in the order the codes of one cycle are taken
  localparam int unsigned NUM_CODES = 3;
  localparam int unsigned CODE_PARITY = 0;
  localparam int unsigned CODE_LAPSE = 1;
  localparam int unsigned CODE_KILL = 2;
  localparam int unsigned CODE_DEPTH = 4;
  localparam int unsigned CODE_PTR_W = $clog2(CODE_DEPTH);
  localparam int unsigned CODE_COUNT_W = $clog2(CODE_DEPTH + 1);
  localparam int unsigned CODE_W = $clog2(NUM_CODES);

  if (NUM_LANES + NUM_CODES > (1 << UNIT_DROP_W) - 1) begin : g_drop_check
    $error("tbt_risk_evt: NUM_LANES + 3 events dropped in one cycle must fit in evt_drop");
  end

  // Raised events, registered
  logic       [NUM_LANES-1:0] queue_push;
  tbt_event_t [NUM_LANES-1:0] queue_data;
  logic       [NUM_CODES-1:0] code_raised;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_push  <= '0;
      code_raised <= '0;
    end else begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        queue_push[lane] <= b_live[lane] && !b_pass[lane];
      end
      code_raised[CODE_PARITY] <= parity_error;
      code_raised[CODE_LAPSE]  <= lapse_event;
      code_raised[CODE_KILL]   <= kill_event;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      queue_data[lane].code <= EVT_RISK_FAIL;
      queue_data[lane].unit <= UNIT_RISK;
      queue_data[lane].flags <= {2'b00, b_action[lane].action};
      queue_data[lane].id <= 16'(b_action[lane].pair);
      queue_data[lane].aux <= {
        b_action[lane].stamp, 6'd0, b_action[lane].channel, b_dep[lane], 2'd0, b_action[lane].epoch
      };
      queue_data[lane].data0 <= 64'(b_reason[lane]);
      queue_data[lane].data1 <= {b_action[lane].leg[1].qty, b_action[lane].leg[0].qty};
    end
  end

  // Lane queues
  logic       [NUM_LANES-1:0] queue_push_ready;
  logic       [NUM_LANES-1:0] queue_pop_valid;
  logic       [NUM_LANES-1:0] queue_pop_ready;
  tbt_event_t [NUM_LANES-1:0] queue_pop_data;

  for (genvar queue = 0; queue < NUM_LANES; queue++) begin : g_queue
    logic [2:0] count;

    tbt_fifo #(
        .DEPTH(4),
        .WIDTH($bits(tbt_event_t))
    ) u_fifo (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(queue_push[queue]),
        .push_ready(queue_push_ready[queue]),
        .push_data (queue_data[queue]),
        .pop_valid (queue_pop_valid[queue]),
        .pop_ready (queue_pop_ready[queue]),
        .pop_data  (queue_pop_data[queue]),
        .count     (count)
    );
  end

  // Code queue. Room is counted at the start of the cycle, and a pop in the
  // same cycle frees its entry only for the next one, as in the lane queues.
  logic       [      CODE_W-1:0]                 code_slots     [CODE_DEPTH];
  logic       [  CODE_PTR_W-1:0]                 code_write_ptr;
  logic       [  CODE_PTR_W-1:0]                 code_read_ptr;
  logic       [CODE_COUNT_W-1:0]                 code_count;
  logic       [CODE_COUNT_W-1:0]                 code_room;
  logic       [   NUM_CODES-1:0][CODE_PTR_W-1:0] code_ahead;
  logic       [   NUM_CODES-1:0]                 code_push;
  logic       [CODE_COUNT_W-1:0]                 code_pushes;
  logic                                          code_valid;
  logic                                          code_pop;
  tbt_event_t                                    code_evt;

  assign code_room = CODE_COUNT_W'(CODE_DEPTH) - code_count;

  // Each raised code goes in behind those raised ahead of it in its cycle
  always_comb begin
    for (int code = 0; code < NUM_CODES; code++) begin
      code_ahead[code] = CODE_PTR_W'($countones(code_raised & NUM_CODES'((1 << code) - 1)));
      code_push[code]  = code_raised[code] && CODE_COUNT_W'(code_ahead[code]) < code_room;
    end
  end

  assign code_pushes = CODE_COUNT_W'($countones(code_push));
  assign code_valid  = code_count != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_write_ptr <= '0;
      code_read_ptr  <= '0;
      code_count     <= '0;
    end else begin
      code_write_ptr <= code_write_ptr + CODE_PTR_W'(code_pushes);
      code_read_ptr  <= code_read_ptr + CODE_PTR_W'(code_pop);
      code_count     <= code_count + code_pushes - CODE_COUNT_W'(code_pop);
    end
  end

  always_ff @(posedge clk) begin
    for (int code = 0; code < NUM_CODES; code++) begin
      if (code_push[code]) begin
        code_slots[CODE_PTR_W'(code_write_ptr+code_ahead[code])] <= CODE_W'(code);
      end
    end
  end

  always_comb begin
    code_evt      = '0;
    code_evt.unit = UNIT_RISK;
    case (code_slots[code_read_ptr])
      CODE_W'(CODE_PARITY): code_evt.code = EVT_PARITY;
      CODE_W'(CODE_LAPSE): code_evt.code = EVT_HEARTBEAT_LAPSE;
      default: code_evt.code = EVT_KILL;
    endcase
  end

  // Lowest lane first, codes last
  always_comb begin
    logic found;
    found           = 1'b0;
    evt_valid       = 1'b0;
    evt             = code_evt;
    queue_pop_ready = '0;
    code_pop        = 1'b0;
    for (int queue = 0; queue < NUM_LANES; queue++) begin
      if (!found && queue_pop_valid[queue]) begin
        found                  = 1'b1;
        evt_valid              = 1'b1;
        evt                    = queue_pop_data[queue];
        queue_pop_ready[queue] = evt_ready;
      end
    end
    if (!found && code_valid) begin
      evt_valid = 1'b1;
      code_pop  = evt_ready;
    end
  end

  // Events refused in this cycle, counted in the next
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_drop <= '0;
    end else begin
      evt_drop <= UNIT_DROP_W'($countones(queue_push & ~queue_push_ready)) +
          UNIT_DROP_W'($countones(code_raised & ~code_push));
    end
  end

  // Lanes failing with each reason bit, one cycle after their results. The
  // count is taken from the registered results to keep it off the pass chain.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      risk_time_stat <= '0;
    end else begin
      risk_time_stat.parity <= parity_error;
      for (int bit_index = 0; bit_index < NUM_RISK_REASONS; bit_index++) begin
        logic [LANE_W:0] count;
        count = '0;
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          count += (LANE_W + 1)'(failed[lane] && risk_lane_result[lane].reason[bit_index]);
        end
        risk_time_stat.fails[bit_index] <= count;
      end
    end
  end

endmodule
