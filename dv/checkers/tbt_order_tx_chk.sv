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
    input logic             [ORDER_QUEUE_DEPTH-1:0]       queue_select,
    input logic                                           standing_record,
    input logic             [                  7:0]       standing_free,
    input logic             [           PAIR_W-1:0]       standing_pair,
    input tbt_emask_t       [      (1<<PAIR_W)-1:0]       standing_pair_dep,
    input logic             [      (1<<PAIR_W)-1:0]       standing_pair_halt,
    input logic                                           mac_in_frame,
    input logic             [   NUM_SESSIONS_P-1:0][31:0] snd_nxt,
    input logic                                           snd_commit,
    input logic                                           snd_host_write
);

  localparam int unsigned FRAME_BOUND = 600;

  logic [QUEUE_IDX_W:0] pushes;
  logic bad_verdict;
  logic idle_push;
  logic idle_push_early;
  logic calm;
  logic start_word;
  logic clearing;
  logic [QUEUE_IDX_W:0] started;
  logic [QUEUE_IDX_W:0] started_expect_q;
  logic [ORDER_QUEUE_DEPTH-1:0] ready;
  logic [ORDER_QUEUE_DEPTH-1:0] expect_select;
  logic partner_pending_q;
  tbt_order_entry_t partner_q;
  logic partner_listed;
  int unsigned partner_index;
  int unsigned chosen_index;
  logic chosen_found;

  always_comb begin
    pushes = '0;
    for (int p = 0; p < 2 * NUM_LANES_P; p++) begin
      pushes = pushes + (QUEUE_IDX_W + 1)'(risk_ord_push[p].valid);
    end
  end

  // Entries are told apart by their fields, which the unit tests keep distinct
  function automatic logic same_order(input tbt_order_entry_t a, input tbt_order_entry_t b);
    return (a.instrument == b.instrument) && (a.qty == b.qty) && (a.pair == b.pair)
        && (a.session == b.session) && (a.stamp == b.stamp) && (a.price == b.price);
  endfunction

  assign bad_verdict = arb_all_verdict.bad != '0;
  assign start_word = (ord_txc == 8'h01) && (ord_txd[7:0] == XGMII_START);
  assign calm = !risk_ord_kill && !bad_verdict && !build_abort;
  assign clearing = bad_verdict || risk_ord_kill || ord_risk_done.valid;

  // A push that finds the port idle and may start as soon as its hold is over
  always_comb begin
    logic may_start;
    may_start = ((risk_ord_push[0].dep & ~arb_all_verdict.good) == '0)
        || !risk_ord_push[0].verify;
    idle_push = risk_ord_push[0].valid && may_start
        && (ord_risk_free == (QUEUE_IDX_W + 1)'(ORDER_QUEUE_DEPTH)) && !build_busy && !build_live
        && !build_start_host && calm;
    idle_push_early = idle_push && risk_ord_push[0].early;
  end

  // Budget: start word LAT_ORDER_TX cycles after the push, one more for an early push
  order_budget :
  assert property (@(posedge clk) disable iff (!rst_n)
      idle_push && !idle_push_early ##1 calm [* 2] |=> start_word);

  order_budget_early :
  assert property (@(posedge clk) disable iff (!rst_n)
      idle_push_early ##1 calm [* 3] |=> !$past(
      start_word
  ) && start_word);

  // Risk never pushes more than the free slots
  push_within_free :
  assert property (@(posedge clk) disable iff (!rst_n) pushes <= ord_risk_free);

  // At most one started entry is listed, and valid entries are packed from slot 0 one cycle
  // after the last clearing
  function automatic logic queue_packed(input tbt_order_entry_t [ORDER_QUEUE_DEPTH-1:0] queue);
    logic packed_so_far;
    packed_so_far = 1'b1;
    for (int i = 1; i < ORDER_QUEUE_DEPTH; i++) begin
      packed_so_far &= !queue[i].valid || queue[i-1].valid;
    end
    return packed_so_far;
  endfunction

  always_comb begin
    started = '0;
    for (int i = 0; i < ORDER_QUEUE_DEPTH; i++) begin
      started += (QUEUE_IDX_W + 1)'(ord_all_queue[i].valid && ord_all_queue[i].started);
    end
  end

  one_started :
  assert property (@(posedge clk) disable iff (!rst_n) started <= 1);

  free_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      ord_risk_free <= (QUEUE_IDX_W + 1)'(ORDER_QUEUE_DEPTH));

  packed_after_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      !clearing ##1 !clearing |-> queue_packed(
      ord_all_queue
  ));

  // Verdicts: no waiting entry keeps a bad id, and no entry keeps a good one
  function automatic logic holds_ids(input tbt_order_entry_t [ORDER_QUEUE_DEPTH-1:0] queue,
                                     input tbt_emask_t ids, input logic waiting_only);
    logic found;
    found = 1'b0;
    for (int i = 0; i < ORDER_QUEUE_DEPTH; i++) begin
      found |= queue[i].valid && !(waiting_only && queue[i].started)
          && ((queue[i].dep & ids) != '0);
    end
    return found;
  endfunction

  bad_verdict_clears :
  assert property (@(posedge clk) disable iff (!rst_n) bad_verdict |=> !holds_ids(
      ord_all_queue, $past(arb_all_verdict.bad), 1'b1
  ));

  good_verdict_clears :
  assert property (@(posedge clk) disable iff (!rst_n) arb_all_verdict.good != '0 |=> !holds_ids(
      ord_all_queue, $past(arb_all_verdict.good), 1'b0
  ));

  // Rollback: two cycles after a bad verdict no entry of those ids is listed, started or not, and
  // an aborted order never moves snd_nxt
  bad_verdict_rolled_back :
  assert property (@(posedge clk) disable iff (!rst_n) bad_verdict |-> ##2 !holds_ids(
      ord_all_queue, $past(arb_all_verdict.bad, 2), 1'b0
  ));

  abort_keeps_snd_nxt :
  assert property (@(posedge clk) disable iff (!rst_n) build_abort |-> !snd_commit);

  // Kill starts nothing and leaves at most the order on the wire
  kill_starts_nothing :
  assert property (@(posedge clk) disable iff (!rst_n) risk_ord_kill |-> !build_start_order);

  function automatic logic any_waiting(input tbt_order_entry_t [ORDER_QUEUE_DEPTH-1:0] queue);
    logic found;
    found = 1'b0;
    for (int i = 0; i < ORDER_QUEUE_DEPTH; i++) begin
      found |= queue[i].valid && !queue[i].started;
    end
    return found;
  endfunction

  kill_clears_queue :
  assert property (@(posedge clk) disable iff (!rst_n) risk_ord_kill |=> !any_waiting(
      ord_all_queue
  ));

  // Start order: the partner of a started first leg if it is still listed, else the oldest
  // ready entry. Ready is formed here from the listed fields.
  always_comb begin
    for (int i = 0; i < ORDER_QUEUE_DEPTH; i++) begin
      ready[i] = ord_all_queue[i].valid && !ord_all_queue[i].started && !ord_all_queue[i].early
          && !risk_ord_kill && ((ord_all_queue[i].dep & arb_all_verdict.bad) == '0)
          && (((ord_all_queue[i].dep & ~arb_all_verdict.good) == '0)
              || !ord_all_queue[i].verify);
    end
    partner_listed = 1'b0;
    partner_index  = 0;
    for (int i = ORDER_QUEUE_DEPTH - 1; i >= 0; i--) begin
      if (partner_pending_q && ord_all_queue[i].valid && !ord_all_queue[i].started
          && same_order(ord_all_queue[i], partner_q)) begin
        partner_listed = 1'b1;
        partner_index  = i;
      end
    end
    expect_select = '0;
    if (partner_listed) begin
      expect_select[partner_index] = ready[partner_index];
    end else begin
      for (int i = ORDER_QUEUE_DEPTH - 1; i >= 0; i--) begin
        if (ready[i]) begin
          expect_select = '0;
          expect_select[i] = 1'b1;
        end
      end
    end
    chosen_found = 1'b0;
    chosen_index = 0;
    for (int i = ORDER_QUEUE_DEPTH - 1; i >= 0; i--) begin
      if (expect_select[i]) begin
        chosen_found = 1'b1;
        chosen_index = i;
      end
    end
  end

  start_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      !build_busy |-> build_start_order == (expect_select != '0));

  start_choice :
  assert property (@(posedge clk) disable iff (!rst_n)
      build_start_order |-> queue_select == expect_select);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      partner_pending_q <= 1'b0;
      partner_q <= '0;
    end else if (build_start_order && chosen_found) begin
      partner_pending_q <= !ord_all_queue[chosen_index].last_leg
          && (chosen_index + 1 < ORDER_QUEUE_DEPTH);
      partner_q <= ord_all_queue[(chosen_index+1)%ORDER_QUEUE_DEPTH];
    end else if (partner_pending_q && !partner_listed) begin
      partner_pending_q <= 1'b0;
    end
  end

  // A completion shows a started, listed entry with that entry's current dep
  function automatic logic done_listed(input tbt_order_entry_t [ORDER_QUEUE_DEPTH-1:0] queue,
                                       input tbt_order_done_t done);
    logic found;
    found = 1'b0;
    for (int i = 0; i < ORDER_QUEUE_DEPTH; i++) begin
      found |= queue[i].valid && queue[i].started && (queue[i].instrument == done.instrument)
          && (queue[i].qty == done.qty) && (queue[i].pair == done.pair)
          && (queue[i].session == done.session) && (queue[i].dep == done.dep);
    end
    return found;
  endfunction

  done_entry_listed :
  assert property (@(posedge clk) disable iff (!rst_n)
      ord_risk_done.valid |-> done_listed(
      ord_all_queue, ord_risk_done
  ));

  // Started entries change only by a start and by leaving in the cycle after their done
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

  // A standing order that finds the table full is kept by its pair
  logic [PAIR_W-1:0] standing_pair_q;
  always_ff @(posedge clk) standing_pair_q <= standing_pair;

  standing_recorded :
  assert property (@(posedge clk) disable iff (!rst_n)
      standing_record && (standing_free == '0) |=> standing_pair_halt[standing_pair_q]
      || (standing_pair_dep[standing_pair_q] != '0));

  // Every frame ends, with its FCS or an abort
  frame_ends :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      mac_in_frame
  ) |-> ##[1:FRAME_BOUND] !mac_in_frame);

  // Port frames: every frame ends in a good FCS or an abort word, and an order's frame ends
  // within 16 words of its start word
  localparam int unsigned ORDER_FRAME_WORDS = 16;

  logic [7:0] port_term;
  logic [7:0] port_error;
  logic [7:0] port_data;
  logic [31:0] port_crc_end;
  logic port_open_q;
  logic port_order_q;
  logic port_error_q;
  logic [9:0] port_words_q;
  logic [31:0] port_crc_q;
  logic order_start_q;
  logic order_start_2q;

  always_comb begin
    for (int b = 0; b < 8; b++) begin
      port_term[b]  = ord_txc[b] && (ord_txd[8*b+:8] == XGMII_TERM);
      port_error[b] = ord_txc[b] && (ord_txd[8*b+:8] == XGMII_ERROR);
    end
    port_data = ~ord_txc;
    for (int b = 7; b >= 0; b--) begin
      if (port_term[b] || port_error[b]) begin
        port_data = port_data & ((8'd1 << b) - 8'd1);
      end
    end
    port_crc_end = crc32_bytes(port_crc_q, ord_txd, port_data);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_open_q <= 1'b0;
      port_order_q <= 1'b0;
      port_error_q <= 1'b0;
      port_words_q <= '0;
      port_crc_q <= '1;
      order_start_q <= 1'b0;
      order_start_2q <= 1'b0;
    end else begin
      order_start_q  <= build_start_order;
      order_start_2q <= order_start_q;
      if (start_word && !port_open_q) begin
        port_open_q <= 1'b1;
        port_order_q <= order_start_2q;
        port_error_q <= 1'b0;
        port_words_q <= '0;
        port_crc_q <= '1;
      end else if (port_open_q) begin
        port_open_q <= port_term == '0;
        port_error_q <= port_error_q || (port_error != '0);
        port_words_q <= (port_words_q == '1) ? port_words_q : port_words_q + 10'd1;
        port_crc_q <= port_crc_end;
      end
    end
  end

  frame_fcs_or_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
      port_open_q && port_term != '0 |-> port_crc_end == CRC32_RESIDUE || port_error_q
      || port_error != '0);

  frame_word_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      port_open_q |-> ord_txc == '0 || port_term != '0 || port_error != '0);

  order_frame_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      port_open_q && port_order_q |-> port_words_q < 10'(ORDER_FRAME_WORDS));

  // No order's start word two cycles or more after risk_ord_kill is seen
  kill_no_order_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      risk_ord_kill |-> ##2 !(start_word && order_start_2q));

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
    .queue_select      (u_queue.select),
    .standing_record   (u_events.record),
    .standing_free     (8'(u_events.free_count)),
    .standing_pair     (u_events.build_events_pair),
    .standing_pair_dep (u_events.pair_dep_q),
    .standing_pair_halt(u_events.pair_halt_q),
    .mac_in_frame      (u_mac.in_frame_q),
    .snd_nxt           (u_host.snd_nxt_q),
    .snd_commit        (u_build.build_host_snd_commit),
    .snd_host_write    (u_host.write_snd_nxt)
);
