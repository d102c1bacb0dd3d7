// Reference model of the risk gate, written from its interface section
package tb_risk_model_pkg;

  import tbt_pkg::*;

  typedef struct {
    tbt_order_entry_t [2*NUM_LANES-1:0] push;
    tbt_risk_result_t [NUM_LANES-1:0]   result;
    tbt_event_t [NUM_LANES-1:0]         fail_event;
  } gate_out_t;

  localparam int unsigned EVENT_QUEUE_DEPTH = 4;

  // Side and quantity of each pushed leg, kept apart from its entry because the
  // entry's signed quantity cannot hold a buy of 2^31 or more
  typedef struct packed {
    tbt_order_side_e  side;
    logic [QTY_W-1:0] qty;
  } push_size_t;

  class risk_model;

    // Configuration as the host wrote it
    int  global_depth;
    int  global_period;
    int  pair_tick_period;
    int  pair_depth[NUM_PAIRS];
    int  pair_period[NUM_PAIRS];
    bit  pair_row_bad[NUM_PAIRS];
    bit  global_bad;
    bit  inject_pair_table;
    bit  inject_global;
    bit  kill;
    bit  lapse;
    bit  heartbeat_enable;
    longint heartbeat_window;
    longint heartbeat_count;
    // Parity faults that the testbench knows have settled
    bit  pair_fault[NUM_PAIRS];
    bit  slot_fault;

    // Buckets, stepped once a cycle
    int  global_level;
    int  global_count;
    int  pair_level[NUM_PAIRS];
    int  pair_count[NUM_PAIRS];
    int  pair_tick_count;

    // Actions in cycle 21 and what they sampled then
    tbt_lane_action_t [NUM_LANES-1:0] stage_a;
    bit [NUM_LANES-1:0]               stage_a_active;
    bit [NUM_LANES-1:0]               stage_a_inhibit;
    int                               stage_a_pair_free[NUM_LANES];
    int                               stage_a_global_free;
    int                               stage_a_queue_free;
    longint                           stage_a_unseen[NUM_LANES][2];
    // Pushes shown on risk_ord_push, by cycle, with the verdicts since applied
    tbt_order_entry_t [2*NUM_LANES-1:0] pushes[longint];
    push_size_t [2*NUM_LANES-1:0]       push_sizes[longint];

    // Positions: per instrument, and the slots of each instrument
    longint         position[int];
    tbt_pair_slot_t slots[int][NUM_LANES];

    // Event queues: four fail events for each lane and four codes for the rest
    tbt_event_t    lane_events[NUM_LANES][$];
    tbt_evt_code_e code_events[$];
    // Raised in the cycle being stepped; a table made bad raises EVT_PARITY two cycles later
    bit            kill_raised;
    bit            lapse_raised;
    bit            parity_rise;
    bit [1:0]      parity_due;
    // Codes raised in the cycle before, in the order the code queue takes them
    tbt_evt_code_e raised[$];
    // Events refused in the cycle before, shown on evt_drop now
    int            drops_due;
    longint        raised_total;
    longint        dropped_total;

    function new();
      global_depth = 0;
      global_period = 0;
      global_level = 0;
      global_count = 0;
      pair_tick_period = 0;
      pair_tick_count = 0;
      global_bad = 0;
      inject_pair_table = 0;
      inject_global = 0;
      kill = 0;
      lapse = 0;
      heartbeat_enable = 0;
      heartbeat_window = 0;
      heartbeat_count = 0;
      slot_fault = 0;
      foreach (pair_level[p]) begin
        pair_level[p] = 0;
        pair_count[p] = 0;
        pair_depth[p] = 0;
        pair_period[p] = 0;
        pair_row_bad[p] = 0;
        pair_fault[p] = 0;
      end
      stage_a = '0;
      stage_a_active = '0;
      stage_a_inhibit = '0;
      kill_raised = 0;
      lapse_raised = 0;
      parity_rise = 0;
      parity_due = '0;
      drops_due = 0;
      raised_total = 0;
      dropped_total = 0;
    endfunction

    // Every pushed leg kept for the checks loses good ids and drops on a bad one
    function void apply_verdict(tbt_verdict_t verdict);
      foreach (pushes[cy]) begin
        for (int slot = 0; slot < 2 * NUM_LANES; slot++) begin
          if ((pushes[cy][slot].dep & verdict.bad) != '0) pushes[cy][slot].valid = 1'b0;
          pushes[cy][slot].dep &= ~verdict.good;
        end
      end
    endfunction

    function automatic longint signed_qty(tbt_leg_order_t leg);
      return (leg.side == ORDER_BUY) ? longint'(leg.qty) : -longint'(leg.qty);
    endfunction

    // Legs shown in one cycle
    function automatic int push_count(longint cycle, int pair = -1);
      int count;
      count = 0;
      if (pushes.exists(cycle)) begin
        for (int slot = 0; slot < 2 * NUM_LANES; slot++) begin
          if (pushes[cycle][slot].valid && (pair < 0 || pushes[cycle][slot].pair == pair)) count++;
        end
      end
      return count;
    endfunction

    // Quantity of the legs shown in one cycle on the leg's side of its instrument
    function automatic longint same_side(longint cycle, tbt_leg_order_t leg);
      longint sum;
      sum = 0;
      if (pushes.exists(cycle)) begin
        for (int slot = 0; slot < 2 * NUM_LANES; slot++) begin
          if (pushes[cycle][slot].valid && pushes[cycle][slot].instrument == leg.instrument
              && push_sizes[cycle][slot].side == leg.side) begin
            sum += longint'(push_sizes[cycle][slot].qty);
          end
        end
      end
      return sum;
    endfunction

    // A host write taken in this cycle, applied after the step
    function void host_write(logic [15:0] addr, logic [31:0] wdata);
      if (addr >= 16'h0800 && addr < 16'h0C00) begin
        int pair;
        pair = (addr - 16'h0800) / 4;
        pair_period[pair] = wdata[15:0];
        pair_depth[pair] = wdata[23:16];
        pair_count[pair] = 0;
        parity_rise |= inject_pair_table && !pair_row_bad[pair];
        pair_row_bad[pair] = inject_pair_table;
        inject_pair_table = 0;
      end
      case (addr)
        16'h0000: begin
          kill_raised = wdata[0] && !kill;
          kill = wdata[0];
          heartbeat_enable = wdata[1];
        end
        16'h000C: begin
          heartbeat_count = 0;
          lapse = 0;
          lapse_raised = 0;
        end
        16'h0010: heartbeat_window = wdata;
        16'h0014: begin
          inject_pair_table = wdata[3];
          inject_global = wdata[4];
        end
        16'h0020, 16'h0024: begin
          if (addr == 16'h0020) global_depth = wdata[15:0];
          else global_period = wdata;
          parity_rise |= inject_global && !global_bad;
          global_bad = inject_global;
          inject_global = 0;
        end
        16'h0030: pair_tick_period = wdata;
        default: ;
      endcase
    endfunction

    // One clock cycle. Inputs are what the gate sees in cycle c; the return value is
    // what it shows in cycle c+1.
    function gate_out_t step(longint c, tbt_lane_action_t [NUM_LANES-1:0] actions, tbt_verdict_t verdict,
                             tbt_order_entry_t [ORDER_QUEUE_DEPTH-1:0] queue, int free_slots,
                             tbt_order_done_t done, tbt_chan_status_t [NUM_CHANNELS-1:0] status);
      gate_out_t                    out;
      push_size_t [2*NUM_LANES-1:0] sizes;
      int                           used_legs;
      int                           ahead_legs;
      bit                           global_tick;
      bit                           pair_tick;
      bit                           charge;

      out = '{default: '0};
      sizes = '0;
      used_legs = 0;
      apply_verdict(verdict);
      // Legs pushed by the actions just ahead, shown now and not dropped
      ahead_legs = push_count(c);

      // Actions of cycle c-1, resolved in lane order
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        tbt_lane_action_t act;
        tbt_risk_reason_t reason;
        bit               live;
        int               legs;
        act = stage_a[lane];
        live = stage_a_active[lane] && (act.dep & verdict.bad) == '0;
        act.dep &= ~verdict.good;
        if (!live) continue;
        reason = '0;
        legs = 0;
        for (int leg = 0; leg < 2; leg++) begin
          if (act.leg[leg].valid) begin
            longint unseen;
            legs++;
            // Same-side legs shown in cycles 19 to 22 of the action, and passing lower lanes
            unseen = stage_a_unseen[lane][leg] + same_side(c, act.leg[leg]);
            for (int lower = 0; lower < lane; lower++) begin
              if (out.result[lower].valid && out.result[lower].pass) begin
                for (int other = 0; other < 2; other++) begin
                  if (stage_a[lower].leg[other].valid
                      && stage_a[lower].leg[other].instrument == act.leg[leg].instrument
                      && stage_a[lower].leg[other].side == act.leg[leg].side) begin
                    unseen += longint'(stage_a[lower].leg[other].qty);
                  end
                end
              end
            end
            if (longint'(act.leg[leg].qty) + unseen > longint'($signed(act.leg[leg].headroom))) begin
              reason.position = 1;
            end
            reason |= act.leg[leg].precheck_fail;
          end
        end
        reason.pair_tokens = stage_a_pair_free[lane] - push_count(c, act.pair) < legs;
        reason.global_tokens = stage_a_global_free - ahead_legs - used_legs < legs;
        reason.queue_full = stage_a_queue_free - ahead_legs - used_legs < legs;
        reason.kill = kill;
        reason.heartbeat = lapse;
        reason.inhibit = reason.inhibit || stage_a_inhibit[lane];

        out.result[lane].valid = 1;
        out.result[lane].row = act.pair[PAIR_W-1:LANE_W];
        out.result[lane].dep = act.dep;
        out.result[lane].pass = reason == '0;
        out.result[lane].reason = reason;
        if (reason != '0) out.fail_event[lane] = fail_event(act, reason);
        if (reason == '0) begin
          used_legs += legs;
          for (int leg = 0; leg < 2; leg++) begin
            if (act.leg[leg].valid) begin
              tbt_order_entry_t entry;
              entry = '0;
              entry.valid = 1;
              entry.verify = status[act.channel].verify_mode;
              entry.early = act.early;
              entry.replay = act.replay;
              entry.last_leg = leg == 1 || !act.leg[1].valid;
              entry.dep = act.dep;
              entry.epoch = act.epoch;
              entry.channel = act.channel;
              entry.instrument = act.leg[leg].instrument;
              entry.qty = QTY_W'(signed_qty(act.leg[leg]));
              entry.price = act.leg[leg].price;
              entry.pair = act.pair;
              entry.session = act.leg[leg].session;
              entry.stamp = act.stamp;
              out.push[2*lane+leg] = entry;
              sizes[2*lane+leg] = '{side: act.leg[leg].side, qty: act.leg[leg].qty};
            end
          end
        end
      end
      pushes[c+1] = out.push;
      push_sizes[c+1] = sizes;
      if (pushes.exists(c - 8)) begin
        pushes.delete(c - 8);
        push_sizes.delete(c - 8);
      end

      // Actions of cycle c enter: buckets, queue, faults and the pushes of cycles 19 to 21
      // are sampled now
      begin
        int queued;
        queued = 0;
        foreach (queue[entry]) queued += queue[entry].valid;
        stage_a_global_free = global_level - queued - push_count(c);
        stage_a_queue_free = free_slots - push_count(c);
      end
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        int pair;
        int queued;
        stage_a[lane] = actions[lane];
        stage_a[lane].dep = actions[lane].dep & ~verdict.good;
        stage_a_active[lane] = actions[lane].valid && actions[lane].action != ACT_NONE
            && !actions[lane].shadow && (actions[lane].dep & verdict.bad) == '0;
        pair = actions[lane].pair;
        queued = push_count(c, pair);
        foreach (queue[entry]) queued += queue[entry].valid && queue[entry].pair == pair;
        stage_a_pair_free[lane] = pair_level[pair] - queued;
        stage_a_inhibit[lane] = pair_fault[pair] || pair_row_bad[pair] || global_bad || slot_fault;
        for (int leg = 0; leg < 2; leg++) begin
          stage_a_unseen[lane][leg] = 0;
          for (longint age = c - 2; age <= c; age++) begin
            stage_a_unseen[lane][leg] += same_side(age, actions[lane].leg[leg]);
          end
        end
      end

      // Heartbeat: lapsed once more than the window has passed without a write
      if (!heartbeat_enable) begin
        heartbeat_count = 0;
        lapse = 0;
      end else begin
        if (heartbeat_count >= heartbeat_window) begin
          lapse_raised = !lapse;
          lapse = 1;
        end
        heartbeat_count++;
      end

      // Buckets at the end of the cycle
      charge = done.valid && !done.aborted;
      global_tick = global_period != 0 && global_count >= global_period - 1;
      pair_tick = pair_tick_period != 0 && pair_tick_count >= pair_tick_period - 1;
      global_count = global_tick ? 0 : global_count + 1;
      pair_tick_count = pair_tick ? 0 : pair_tick_count + 1;
      if (charge && global_level > 0) global_level--;
      global_level += global_tick;
      if (global_level > global_depth) global_level = global_depth;
      foreach (pair_level[p]) begin
        bit refill;
        refill = pair_tick && pair_period[p] != 0 && pair_count[p] >= pair_period[p] - 1;
        if (refill) pair_count[p] = 0;
        else if (pair_tick) pair_count[p]++;
        if (charge && done.pair == p && pair_level[p] > 0) pair_level[p]--;
        pair_level[p] += refill;
        if (pair_level[p] > pair_depth[p]) pair_level[p] = pair_depth[p];
      end
      return out;
    endfunction

    // EVT_RISK_FAIL as the interface section lays it out
    function automatic tbt_event_t fail_event(tbt_lane_action_t act, tbt_risk_reason_t reason);
      tbt_event_t event_record;
      event_record = '0;
      event_record.code = EVT_RISK_FAIL;
      event_record.unit = UNIT_RISK;
      event_record.flags[1:0] = act.action;
      event_record.id = 16'(act.pair);
      event_record.aux[31:16] = act.stamp;
      event_record.aux[9:8] = act.channel;
      event_record.aux[7:4] = act.dep;
      event_record.aux[1:0] = act.epoch;
      event_record.data0 = 64'(reason);
      event_record.data1[31:0] = act.leg[0].qty;
      event_record.data1[63:32] = act.leg[1].qty;
      return event_record;
    endfunction

    function automatic bit event_valid();
      foreach (lane_events[lane]) begin
        if (lane_events[lane].size() != 0) return 1;
      end
      return code_events.size() != 0;
    endfunction

    // The event on evt: the lowest lane's first, the codes last
    function automatic tbt_event_t event_shown();
      tbt_event_t event_record;
      foreach (lane_events[lane]) begin
        if (lane_events[lane].size() != 0) return lane_events[lane][0];
      end
      event_record = '0;
      event_record.unit = UNIT_RISK;
      if (code_events.size() != 0) event_record.code = code_events[0];
      return event_record;
    endfunction

    // One cycle of the queues, with the results shown and evt_ready of that cycle. An event
    // enters when its queue had room at the start of the cycle, so the pop of the cycle makes
    // room only for the next one.
    function void step_events(bit ready, gate_out_t shown);
      int taken;
      taken = -1;
      if (ready) begin
        foreach (lane_events[lane]) begin
          if (taken < 0 && lane_events[lane].size() != 0) taken = lane;
        end
        if (taken < 0 && code_events.size() != 0) taken = NUM_LANES;
      end
      drops_due = 0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (shown.result[lane].valid && !shown.result[lane].pass) begin
          raised_total++;
          if (lane_events[lane].size() < EVENT_QUEUE_DEPTH) lane_events[lane].push_back(shown.fail_event[lane]);
          else drops_due++;
        end
      end
      foreach (raised[i]) begin
        if (code_events.size() < EVENT_QUEUE_DEPTH) code_events.push_back(raised[i]);
        else drops_due++;
      end
      if (taken == NUM_LANES) void'(code_events.pop_front());
      else if (taken >= 0) void'(lane_events[taken].pop_front());
      dropped_total += drops_due;
    endfunction

    // After the step and the host write of a cycle: the codes raised in it
    function void close_events();
      raised = {};
      if (parity_due[1]) raised.push_back(EVT_PARITY);
      if (lapse_raised) raised.push_back(EVT_HEARTBEAT_LAPSE);
      if (kill_raised) raised.push_back(EVT_KILL);
      raised_total += raised.size();
      parity_due = {parity_due[0], parity_rise};
      kill_raised = 0;
      lapse_raised = 0;
      parity_rise = 0;
    endfunction

    // Position of a lane row's leg
    function automatic longint mirror(int lane, int row, tbt_leg_e leg);
      foreach (slots[i]) begin
        if (slots[i][lane].valid && slots[i][lane].row == row && slots[i][lane].leg == leg) begin
          return position.exists(i) ? position[i] : 0;
        end
      end
      return 0;
    endfunction

  endclass

endpackage
