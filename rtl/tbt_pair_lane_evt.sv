// Event queue of one lane, four deep. It takes the decision's event and a pending timeout in one
// cycle, the decision's first. A drop that cannot be signalled in its own cycle is owed and
// signalled in the next cycle.
module tbt_pair_lane_evt
  import tbt_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  logic       fsm_evt_valid,
    input  tbt_event_t fsm_evt,
    input  logic       fsm_timeout_evt_valid,
    input  tbt_event_t fsm_timeout_evt,
    output tbt_event_t evt,
    output logic       evt_valid,
    input  logic       evt_ready,
    output logic       evt_drop
);

  localparam int unsigned EVT_DEPTH = 4;
  localparam int unsigned EVT_PTR_W = $clog2(EVT_DEPTH);
  localparam int unsigned OWED_W = 9;

  tbt_event_t                 evt_queue    [EVT_DEPTH];
  logic       [EVT_PTR_W-1:0] evt_head;
  logic       [EVT_PTR_W-1:0] evt_tail;
  logic       [  EVT_PTR_W:0] evt_count;
  logic       [  EVT_PTR_W:0] evt_space;
  logic                       evt_push;
  logic                       timeout_push;
  logic                       evt_pop;
  logic       [   OWED_W-1:0] drops_owed;
  logic       [   OWED_W-1:0] drops_due;

  assign evt_pop = evt_valid && evt_ready;
  assign evt_space = (EVT_PTR_W + 1)'(EVT_DEPTH) - evt_count + (EVT_PTR_W + 1)'(evt_pop);
  assign evt_push = fsm_evt_valid && (evt_space != '0);
  assign timeout_push = fsm_timeout_evt_valid && (evt_space > (EVT_PTR_W + 1)'(evt_push));
  assign evt_valid = evt_count != '0;
  assign evt = evt_queue[evt_head];
  assign drops_due = drops_owed + OWED_W'(fsm_evt_valid && !evt_push)
      + OWED_W'(fsm_timeout_evt_valid && !timeout_push);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_head   <= '0;
      evt_tail   <= '0;
      evt_count  <= '0;
      evt_drop   <= 1'b0;
      drops_owed <= '0;
    end else begin
      evt_drop <= drops_due != '0;
      if (drops_due != '0) begin
        drops_owed <= drops_due - 1'b1;
      end
      evt_tail <= evt_tail + EVT_PTR_W'(evt_push) + EVT_PTR_W'(timeout_push);
      if (evt_pop) begin
        evt_head <= evt_head + 1'b1;
      end
      evt_count <= evt_count + (EVT_PTR_W + 1)'(evt_push) + (EVT_PTR_W + 1)'(timeout_push)
          - (EVT_PTR_W + 1)'(evt_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (evt_push) begin
      evt_queue[evt_tail] <= fsm_evt;
    end
    if (timeout_push) begin
      evt_queue[evt_tail+EVT_PTR_W'(evt_push)] <= fsm_timeout_evt;
    end
  end

endmodule
