// Assertions of the order builder, bound into tbt_order_tx
module tbt_order_tx_chk
  import tbt_pkg::*;
#(
    parameter int unsigned NUM_LANES_P    = tbt_pkg::NUM_LANES,
    parameter int unsigned NUM_SESSIONS_P = tbt_pkg::NUM_SESSIONS
) (
    input logic                                           clk,
    input logic                                           rst_n,
    input tbt_host_req_t                                  host_req,
    input tbt_host_rsp_t                                  host_rsp,
    input tbt_event_t                                     evt,
    input logic                                           evt_valid,
    input logic                                           evt_ready,
    input tbt_order_entry_t [    2*NUM_LANES_P-1:0]       risk_ord_push,
    input logic                                           risk_ord_kill,
    input tbt_verdict_t                                   arb_all_verdict,
    input logic                                           s_axis_host_tready,
    input logic             [                 63:0]       ord_txd,
    input logic             [                  7:0]       ord_txc,
    input tbt_order_entry_t [ORDER_QUEUE_DEPTH-1:0]       ord_all_queue,
    input tbt_order_done_t                                ord_risk_done,
    input logic             [        QUEUE_IDX_W:0]       ord_risk_free,
    input logic                                           build_busy,
    input logic                                           build_live,
    input logic                                           build_start_order,
    input logic                                           build_start_host,
    input logic                                           build_abort,
    input logic                                           events_room,
    input logic                                           mac_in_frame,
    input logic             [   NUM_SESSIONS_P-1:0][31:0] snd_nxt,
    input logic                                           snd_commit,
    input logic                                           snd_host_write
);

  localparam int unsigned FRAME_BOUND = 600;

  logic [QUEUE_IDX_W:0] pushes;
  logic bad_verdict;
  logic idle_push;
  logic calm;
  logic start_word;
  tbt_order_entry_t head;
  logic [QUEUE_IDX_W:0] started;
  logic [QUEUE_IDX_W:0] started_expect_q;

  always_comb begin
    pushes = '0;
    for (int p = 0; p < 2 * NUM_LANES_P; p++) begin
      pushes = pushes + (QUEUE_IDX_W + 1)'(risk_ord_push[p].valid);
    end
  end

  assign bad_verdict = arb_all_verdict.valid && !arb_all_verdict.good;
  assign start_word = (ord_txc == 8'h01) && (ord_txd[7:0] == XGMII_START);
  assign calm = !risk_ord_kill && !bad_verdict && !build_abort;
  assign idle_push = risk_ord_push[0].valid && !risk_ord_push[0].verify
      && (ord_risk_free == (QUEUE_IDX_W + 1)'(ORDER_QUEUE_DEPTH)) && !build_busy && !build_live
      && !build_start_host && events_room && calm;

  // Budget: start word 4 cycles after a push that finds the port idle (no host frame starting)
  order_budget :
  assert property (@(posedge clk) disable iff (!rst_n) idle_push ##1 calm [* 3] |=> start_word);

  // Risk never pushes more than the free slots
  push_within_free :
  assert property (@(posedge clk) disable iff (!rst_n) pushes <= ord_risk_free);

  // Queue shape: slot 0 started, and slot 1 only behind a head whose ord_risk_done is shown;
  // valid entries packed from slot 0 one cycle after the last bad verdict or kill
  function automatic logic queue_packed(input tbt_order_entry_t [ORDER_QUEUE_DEPTH-1:0] queue);
    logic packed_so_far;
    packed_so_far = 1'b1;
    for (int i = 1; i < ORDER_QUEUE_DEPTH; i++) begin
      packed_so_far &= !queue[i].valid || queue[i-1].valid;
    end
    return packed_so_far;
  endfunction

  always_comb begin
    if (rst_n) begin
      for (int i = 2; i < ORDER_QUEUE_DEPTH; i++) begin
        started_oldest : assert (!ord_all_queue[i].started);
      end
      started_behind_done :
      assert (!ord_all_queue[1].started || (ord_risk_done.valid && ord_all_queue[0].started));
      free_in_range : assert (ord_risk_free <= (QUEUE_IDX_W + 1)'(ORDER_QUEUE_DEPTH));
    end
  end

  packed_after_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      !bad_verdict && !risk_ord_kill ##1 !bad_verdict && !risk_ord_kill |-> queue_packed(
      ord_all_queue
  ));

  // A bad verdict leaves no waiting entry of its epoch
  function automatic logic waiting_in_epoch(input tbt_order_entry_t [ORDER_QUEUE_DEPTH-1:0] queue,
                                            input logic [EPOCH_W-1:0] epoch);
    logic found;
    found = 1'b0;
    for (int i = 0; i < ORDER_QUEUE_DEPTH; i++) begin
      found |= queue[i].valid && !queue[i].started && queue[i].epoch == epoch;
    end
    return found;
  endfunction

  bad_verdict_clears :
  assert property (@(posedge clk) disable iff (!rst_n) bad_verdict |=> !waiting_in_epoch(
      ord_all_queue, $past(arb_all_verdict.epoch)
  ));

  // Kill starts nothing and leaves at most the order on the wire
  kill_starts_nothing :
  assert property (@(posedge clk) disable iff (!rst_n) risk_ord_kill |-> !build_start_order);

  kill_clears_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
      risk_ord_kill |=> !ord_all_queue[1].valid && (!ord_all_queue[0].valid || ord_all_queue[0].started));

  // A completion is always the started head
  done_is_head :
  assert property (@(posedge clk) disable iff (!rst_n) ord_risk_done.valid |-> $past(
      ord_all_queue[0].valid && ord_all_queue[0].started
  ));

  // Position rule of the risk gate: an order is listed up to and including the cycle that
  // shows its ord_risk_done and is gone from the next, so a lane counts it exactly once
  always_comb begin
    started = '0;
    for (int i = 0; i < ORDER_QUEUE_DEPTH; i++) begin
      started += (QUEUE_IDX_W + 1)'(ord_all_queue[i].valid && ord_all_queue[i].started);
    end
  end

  assign head = ord_all_queue[0];

  done_entry_listed :
  assert property (@(posedge clk) disable iff (!rst_n)
      ord_risk_done.valid |-> head.valid && head.started
      && (head.instrument == ord_risk_done.instrument) && (head.qty == ord_risk_done.qty)
      && (head.pair == ord_risk_done.pair) && (head.session == ord_risk_done.session)
      && (head.epoch == ord_risk_done.epoch));

  // Started entries change only by a start and by the head leaving in the cycle after its done
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_expect_q <= '0;
    end else begin
      started_expect_q <= started + (QUEUE_IDX_W + 1)'(build_start_order)
          - (QUEUE_IDX_W + 1)'(ord_risk_done.valid);
    end
  end

  done_entry_gone_next :
  assert property (@(posedge clk) disable iff (!rst_n) started == started_expect_q);

  // Every frame ends, with its FCS or an abort
  frame_ends :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      mac_in_frame
  ) |-> ##[1:FRAME_BOUND] !mac_in_frame);

  // snd_nxt moves only when a frame's FCS has left or the host writes it
  snd_nxt_only_at_commit :
  assert property (@(posedge clk) disable iff (!rst_n) !snd_commit && !snd_host_write |=> $stable(
      snd_nxt
  ));

  // Start control only in lane 0
  start_in_lane_0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      ord_txc[0] && ord_txd[7:0] == XGMII_START |-> ord_txc == 8'h01);

  // Handshakes
  event_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_valid && !evt_ready |=> evt_valid && $stable(
      evt
  ));

  host_answer_when_asked :
  assert property (@(posedge clk) disable iff (!rst_n) host_rsp.ready |-> host_req.valid);

  host_answer_once :
  assert property (@(posedge clk) disable iff (!rst_n) host_rsp.ready |=> !host_rsp.ready);

  no_host_beat_in_reset :
  assert property (@(posedge clk) !rst_n && $past(!rst_n) |-> !s_axis_host_tready);

endmodule

bind tbt_order_tx tbt_order_tx_chk #(
    .NUM_LANES_P   (NUM_LANES_P),
    .NUM_SESSIONS_P(NUM_SESSIONS_P)
) u_tbt_order_tx_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .host_req          (host_req),
    .host_rsp          (host_rsp),
    .evt               (evt),
    .evt_valid         (evt_valid),
    .evt_ready         (evt_ready),
    .risk_ord_push     (risk_ord_push),
    .risk_ord_kill     (risk_ord_kill),
    .arb_all_verdict   (arb_all_verdict),
    .s_axis_host_tready(s_axis_host_tready),
    .ord_txd           (ord_txd),
    .ord_txc           (ord_txc),
    .ord_all_queue     (ord_all_queue),
    .ord_risk_done     (ord_risk_done),
    .ord_risk_free     (ord_risk_free),
    .build_busy        (u_build.busy_q),
    .build_live        (u_build.live_q),
    .build_start_order (u_build.start_order),
    .build_start_host  (u_build.start_host),
    .build_abort       (u_build.abort_now),
    .events_room       (u_events.events_build_room),
    .mac_in_frame      (u_mac.in_frame_q),
    .snd_nxt           (u_host.snd_nxt_q),
    .snd_commit        (u_build.build_host_snd_commit),
    .snd_host_write    (u_host.write_snd_nxt)
);
