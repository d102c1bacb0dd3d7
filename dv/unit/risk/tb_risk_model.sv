// Reference model of the risk gate, written from its interface section
package tb_risk_model_pkg;

  import tbt_pkg::*;

  typedef struct {
    tbt_order_entry_t [2*NUM_LANES-1:0] push;
    tbt_risk_result_t [NUM_LANES-1:0]   result;
  } gate_out_t;

  class risk_model;

    // Configuration as the testbench set it
    int  global_depth;
    int  global_period;
    int  pair_depth;
    int  pair_period;
    bit  kill;
    bit  lapse;
    bit  parity_fault;

    // Buckets, stepped once a cycle
    int  global_level;
    int  global_count;
    int  pair_level[NUM_PAIRS];
    int  pair_count;

    // Gate pipeline
    tbt_lane_action_t [NUM_LANES-1:0] stage_a;
    bit [NUM_LANES-1:0]               stage_a_active;
    bit [NUM_LANES-1:0]               stage_a_pair_ok;
    gate_out_t                        out_now;
    // Pushes shown on risk_ord_push, by cycle
    tbt_order_entry_t [2*NUM_LANES-1:0] pushes[longint];

    // Positions: per instrument, and the slots of each instrument
    longint         position[int];
    tbt_pair_slot_t slots[int][NUM_LANES];

    function new();
      global_level = 0;
      global_count = 0;
      pair_count = 0;
      foreach (pair_level[p]) pair_level[p] = 0;
      out_now = '{default: '0};
      stage_a = '0;
      stage_a_active = '0;
      stage_a_pair_ok = '0;
    endfunction

    function automatic longint signed_qty(tbt_leg_order_t leg);
      return (leg.side == ORDER_BUY) ? longint'(leg.qty) : -longint'(leg.qty);
    endfunction

    function automatic longint push_sum(longint cycle, logic [INST_W-1:0] instrument);
      longint sum;
      sum = 0;
      if (pushes.exists(cycle)) begin
        for (int slot = 0; slot < 2 * NUM_LANES; slot++) begin
          if (pushes[cycle][slot].valid && pushes[cycle][slot].instrument == instrument) begin
            sum += longint'(pushes[cycle][slot].qty);
          end
        end
      end
      return sum;
    endfunction

    // One clock cycle. Inputs are what the gate sees in cycle c; the return value is
    // what it shows in cycle c+1.
    function gate_out_t step(longint c, tbt_lane_action_t [NUM_LANES-1:0] actions, tbt_verdict_t verdict,
                             int free_slots, tbt_chan_status_t [NUM_CHANNELS-1:0] status);
      gate_out_t out;
      int        used_slots;
      int        used_tokens;
      int        visible_pushes;
      bit [NUM_LANES-1:0] taken;
      bit        global_tick;
      bit        pair_tick;

      out = '{default: '0};
      used_slots = 0;
      used_tokens = 0;
      taken = '0;

      // Message of cycle c-1, resolved in lane order
      visible_pushes = 0;
      if (pushes.exists(c)) begin
        for (int slot = 0; slot < 2 * NUM_LANES; slot++) visible_pushes += pushes[c][slot].valid;
      end
      free_slots -= visible_pushes;
      if (free_slots < 0) free_slots = 0;

      for (int lane = 0; lane < NUM_LANES; lane++) begin
        tbt_lane_action_t act;
        tbt_risk_reason_t reason;
        bit               live;
        int               legs;
        act = stage_a[lane];
        live = stage_a_active[lane] && !(verdict.valid && !verdict.good && verdict.epoch == act.epoch);
        if (!live) continue;
        reason = '0;
        legs = 0;
        for (int leg = 0; leg < 2; leg++) begin
          if (act.leg[leg].valid) begin
            longint unseen;
            longint need;
            legs++;
            // Pushes in cycles 18 to 21 of the message, and passing lower lanes
            unseen = 0;
            for (longint age = c - 3; age <= c; age++) begin
              unseen += push_sum(age, act.leg[leg].instrument);
            end
            for (int lower = 0; lower < lane; lower++) begin
              if (out.result[lower].valid && out.result[lower].pass) begin
                for (int other = 0; other < 2; other++) begin
                  if (stage_a[lower].leg[other].valid
                      && stage_a[lower].leg[other].instrument == act.leg[leg].instrument) begin
                    unseen += signed_qty(stage_a[lower].leg[other]);
                  end
                end
              end
            end
            need = (act.leg[leg].side == ORDER_BUY) ? unseen : -unseen;
            need += longint'(act.leg[leg].qty);
            if (need > longint'($signed(act.leg[leg].headroom))) reason.position = 1;
            reason |= act.leg[leg].precheck_fail;
          end
        end
        reason.pair_tokens = !stage_a_pair_ok[lane];
        reason.global_tokens = global_level <= used_tokens;
        reason.queue_full = free_slots < used_slots + legs;
        reason.kill = kill;
        reason.heartbeat = lapse;
        reason.inhibit = reason.inhibit || parity_fault;

        out.result[lane].valid = 1;
        out.result[lane].row = act.pair[PAIR_W-1:LANE_W];
        out.result[lane].pass = reason == '0;
        out.result[lane].reason = reason;
        if (reason == '0) begin
          taken[lane] = 1;
          used_slots += legs;
          used_tokens++;
          for (int leg = 0; leg < 2; leg++) begin
            if (act.leg[leg].valid) begin
              tbt_order_entry_t entry;
              entry = '0;
              entry.valid = 1;
              entry.verify = status[act.channel].verify_mode;
              entry.instrument = act.leg[leg].instrument;
              entry.qty = QTY_W'(signed_qty(act.leg[leg]));
              entry.price = act.leg[leg].price;
              entry.pair = act.pair;
              entry.session = act.leg[leg].session;
              entry.epoch = act.epoch;
              entry.stamp = act.stamp;
              out.push[2*lane+leg] = entry;
            end
          end
        end
      end
      pushes[c+1] = out.push;
      if (pushes.exists(c - 8)) pushes.delete(c - 8);

      // Message of cycle c enters; pair buckets are read now
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        stage_a[lane] = actions[lane];
        stage_a_active[lane] = actions[lane].valid && actions[lane].action != ACT_NONE
            && !actions[lane].shadow
            && !(verdict.valid && !verdict.good && verdict.epoch == actions[lane].epoch);
        stage_a_pair_ok[lane] = pair_level[actions[lane].pair] != 0;
      end

      // Buckets at the end of the cycle
      global_tick = global_period != 0 && global_count >= global_period - 1;
      pair_tick = pair_period != 0 && pair_count >= pair_period - 1;
      global_count = global_tick ? 0 : global_count + 1;
      pair_count = pair_tick ? 0 : pair_count + 1;
      global_level = global_level - $countones(taken) + global_tick;
      if (global_level > global_depth) global_level = global_depth;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (taken[lane]) pair_level[stage_a_pair(lane, out)]--;
      end
      foreach (pair_level[p]) begin
        pair_level[p] += pair_tick;
        if (pair_level[p] > pair_depth) pair_level[p] = pair_depth;
      end
      return out;
    endfunction

    // Pair of the lane that passed in this step
    function automatic int stage_a_pair(int lane, gate_out_t out);
      return out.push[2*lane].valid ? out.push[2*lane].pair : out.push[2*lane+1].pair;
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
