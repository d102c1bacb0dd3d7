// Events and error counts of the risk gate: one fail queue per lane and one
// queue for the kill, lapse and parity events, drained lowest queue first.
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
    output logic                             evt_drop,
    output tbt_risk_stat_t                   risk_time_stat
);

  localparam int unsigned NUM_QUEUES = NUM_LANES + 1;

  logic       [NUM_QUEUES-1:0] queue_push;
  tbt_event_t [NUM_QUEUES-1:0] queue_data;
  logic       [NUM_QUEUES-1:0] queue_push_ready;
  logic       [NUM_QUEUES-1:0] queue_pop_valid;
  logic       [NUM_QUEUES-1:0] queue_pop_ready;
  tbt_event_t [NUM_QUEUES-1:0] queue_pop_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_push <= '0;
    end else begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        queue_push[lane] <= b_live[lane] && !b_pass[lane];
      end
      queue_push[NUM_LANES] <= kill_event || lapse_event || parity_error;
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
    queue_data[NUM_LANES].unit  <= UNIT_RISK;
    queue_data[NUM_LANES].flags <= '0;
    queue_data[NUM_LANES].id    <= '0;
    queue_data[NUM_LANES].aux   <= '0;
    queue_data[NUM_LANES].data0 <= '0;
    queue_data[NUM_LANES].data1 <= '0;
    if (parity_error) begin
      queue_data[NUM_LANES].code <= EVT_PARITY;
    end else if (lapse_event) begin
      queue_data[NUM_LANES].code <= EVT_HEARTBEAT_LAPSE;
    end else begin
      queue_data[NUM_LANES].code <= EVT_KILL;
    end
  end

  for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : g_queue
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

  // Lowest queue first
  always_comb begin
    logic found;
    found           = 1'b0;
    evt_valid       = 1'b0;
    evt             = queue_pop_data[0];
    queue_pop_ready = '0;
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      if (!found && queue_pop_valid[queue]) begin
        found                  = 1'b1;
        evt_valid              = 1'b1;
        evt                    = queue_pop_data[queue];
        queue_pop_ready[queue] = evt_ready;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_drop <= 1'b0;
    end else begin
      evt_drop <= |(queue_push & ~queue_push_ready);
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
