// Reference model of the book, written from its interface section
package tb_book_model_pkg;

  import tbt_pkg::*;

  typedef struct packed {
    logic [CHANNEL_W-1:0]         channel;
    logic [SESSION_W-1:0]         session;
    tbt_pair_slot_t [3:0]         slot;
    logic [PRICE_W-1:0]           band_low;
    logic [PRICE_W-1:0]           band_high;
    tbt_limits_t                  limits;
  } model_inst_t;

  typedef struct {
    tbt_book_lane_t       msg;
    tbt_pair_slot_t [3:0] slots;
    longint               cycle;
  } expected_msg_t;

  typedef struct {
    tbt_evt_code_e code;
    logic [15:0]   id;
    logic [3:0]    flags;
    logic [63:0]   data0;
    logic [63:0]   data1;
  } expected_evt_t;

  // One row of an array: the newest view, the committed copy, and the open
  // epoch that wrote the view while flagged
  typedef struct packed {
    logic               flagged;
    logic [EPOCH_W-1:0] epoch;
    logic [63:0]        view;
    logic [63:0]        committed;
  } model_row_t;

  // A row write decided in the cycle after the read, applied one cycle later
  typedef struct {
    bit                 valid;
    int                 addr;
    bit                 open;
    logic [EPOCH_W-1:0] open_epoch;
    model_row_t         row;
  } model_write_t;

  // Counts of book_time_stat: parity, crossed, band, foreign
  typedef int model_counts_t[4];

  class book_array;
    model_row_t   rows[int];
    bit           corrupt[int];
    model_write_t pending;

    function model_row_t get(int i);
      return rows.exists(i) ? rows[i] : '0;
    endfunction

    function automatic model_row_t apply(model_row_t row, tbt_verdict_t v);
      if (row.flagged && v.good[row.epoch]) begin
        row.committed = row.view;
        row.flagged = 0;
      end else if (row.flagged && v.bad[row.epoch]) begin
        row.view = row.committed;
        row.flagged = 0;
      end
      return row;
    endfunction

    // The verdict reaches every row, then the write decided in this cycle
    function void step(tbt_verdict_t v);
      foreach (rows[i]) rows[i] = apply(rows[i], v);
      if (pending.valid && !(pending.open && v.bad[pending.open_epoch])) begin
        rows[pending.addr] = apply(pending.row, v);
        corrupt.delete(pending.addr);
      end
      pending.valid = 0;
    endfunction

    // A read that finds bad parity sees an empty row
    function bit parity_hit(int i);
      return corrupt.exists(i) && rows.exists(i);
    endfunction

    function void clear(int i);
      rows.delete(i);
      corrupt.delete(i);
    endfunction

    function automatic logic [63:0] merge(logic [63:0] old, logic [63:0] mask, logic [63:0] data);
      return (old & ~mask) | (data & mask);
    endfunction

    // Merge of one token into base, written in the next cycle
    function model_row_t write(int i, model_row_t base, bit open, logic [EPOCH_W-1:0] epoch,
                               logic [63:0] mask, logic [63:0] data);
      model_row_t next;
      next = base;
      next.view = merge(base.view, mask, data);
      if (open) begin
        next.flagged = 1;
        next.epoch = epoch;
      end else begin
        next.committed = merge(base.committed, mask, data);
      end
      pending = '{valid: 1, addr: i, open: open, open_epoch: epoch, row: next};
      return next;
    endfunction
  endclass

  class book_model;

    model_inst_t inst[int];
    // Faults of an entry: bit 0 band or limits, bit 1 the first copy of
    // channel, session and slots, bit 2 the second copy, bit 3 the size
    // path's band copy
    int          inst_corrupt[int];
    bit          parity_inhibit[int];
    book_array   prices;
    book_array   sizes;
    tbt_verdict_t last_verdict;

    expected_msg_t msgs[$];
    expected_evt_t evts[$];
    expected_evt_t size_evts[$];
    model_counts_t counts;
    // Events raised on the price path (0) and the size path (1)
    int            raised[2];

    function new();
      prices = new();
      sizes = new();
      last_verdict = '0;
      counts = '{0, 0, 0, 0};
      raised = '{0, 0};
    endfunction

    // Both copies of the route part fail, so nothing names the pairs
    function automatic bit route_lost(int i);
      return inst_corrupt.exists(i) && (inst_corrupt[i] & 6) == 6;
    endfunction

    function automatic bit route_fault(int i);
      return inst_corrupt.exists(i) && (inst_corrupt[i] & 6) != 0 && !route_lost(i);
    endfunction

    function automatic bit limit_fault(int i);
      return inst_corrupt.exists(i) && inst_corrupt[i][0];
    endfunction

    function automatic bit band_copy_fault(int i);
      return inst_corrupt.exists(i) && inst_corrupt[i][3];
    endfunction

    function automatic bit crossed(logic [63:0] quote);
      return quote[63:32] != 0 && quote[31:0] != 0 && quote[63:32] >= quote[31:0];
    endfunction

    function void commit(int instrument, model_inst_t entry);
      inst[instrument] = entry;
      inst_corrupt.delete(instrument);
    endfunction

    function void clear_row(int instrument);
      prices.clear(instrument);
      sizes.clear(instrument);
      parity_inhibit.delete(instrument);
    endfunction

    function tbt_top_t get_view(int i);
      model_row_t p;
      model_row_t s;
      p = prices.parity_hit(i) ? '0 : prices.get(i);
      s = sizes.parity_hit(i) ? '0 : sizes.get(i);
      return {p.view, s.view};
    endfunction

    function tbt_top_t get_committed(int i);
      model_row_t p;
      model_row_t s;
      p = prices.parity_hit(i) ? '0 : prices.get(i);
      s = sizes.parity_hit(i) ? '0 : sizes.get(i);
      return {p.committed, s.committed};
    endfunction

    // Start of a cycle: its verdict, then the writes decided in it
    function void step(tbt_verdict_t v);
      prices.step(v);
      sizes.step(v);
    endfunction

    function void finish_cycle(tbt_verdict_t v);
      last_verdict = v;
    endfunction

    function void event_push(expected_evt_t e, bit size_path);
      if (e.code == EVT_PARITY) counts[0]++;
      if (e.code == EVT_CROSSED) counts[1]++;
      if (e.code == EVT_BAND) counts[2]++;
      if (e.code == EVT_CHANNEL_MISMATCH) counts[3]++;
      raised[size_path]++;
      if (size_path) size_evts.push_back(e);
      else evts.push_back(e);
    endfunction

    // A token read in cycle t-1 is merged in cycle t, after that cycle's
    // verdict and the write decided in it; v is the verdict of cycle t
    function void token(tbt_msg_token_t tok, tbt_verdict_t v, longint cycle);
      int            i;
      bit            open;
      bit            book_parity;
      bit            bid_priced;
      bit            ask_priced;
      bit            band_fail;
      model_row_t    base;
      model_row_t    next;
      logic [63:0]   mask;
      expected_msg_t m;
      expected_evt_t e;

      if (!tok.valid) return;
      if (tok.open && (last_verdict.bad[tok.epoch] || v.bad[tok.epoch])) return;
      open = tok.open && !last_verdict.good[tok.epoch] && !v.good[tok.epoch];
      i = tok.instrument;
      if (!inst.exists(i)) return;
      if (route_lost(i)) begin
        e = '{code: EVT_PARITY, id: 16'(i), flags: 4'b0100, data0: 0, data1: 0};
        event_push(e, 0);
        return;
      end
      if (inst[i].channel != tok.channel) begin
        e = '{code: EVT_CHANNEL_MISMATCH, id: 16'(i), flags: 4'b0000,
              data0: {30'd0, tok.channel, 30'd0, inst[i].channel},
              data1: {tok.bid_price, tok.ask_price}};
        event_push(e, 0);
        return;
      end

      book_parity = prices.parity_hit(i);
      base = book_parity ? '0 : prices.get(i);

      m.cycle = cycle + 1;
      m.msg = '0;
      m.msg.valid = 1;
      m.msg.early = tok.early;
      m.msg.epoch = tok.epoch;
      m.msg.open = open;
      m.msg.channel = inst[i].channel;
      m.msg.replay = tok.replay;
      m.msg.stamp = tok.stamp;
      m.msg.instrument = tok.instrument;
      m.msg.session = inst[i].session;
      m.slots = inst[i].slot;

      // Band or limits lost: no merge and no write, but the lanes are told
      if (limit_fault(i)) begin
        e = '{code: EVT_PARITY, id: 16'(i), flags: {1'b0, route_fault(i), 1'b1, book_parity},
              data0: 0, data1: 0};
        event_push(e, 0);
        if (book_parity) parity_inhibit[i] = 1;
        m.msg.inhibit = 1;
        m.msg.top = base.view;
        m.msg.committed = base.committed;
        msgs.push_back(m);
        return;
      end

      bid_priced = tok.kind == TOK_TWO_SIDED || (tok.kind == TOK_ONE_SIDED && tok.side == SIDE_BID);
      ask_priced = tok.kind == TOK_TWO_SIDED || (tok.kind == TOK_ONE_SIDED && tok.side == SIDE_ASK);
      mask = {{32{bid_priced}}, {32{ask_priced}}};
      band_fail = (bid_priced && (tok.bid_price < inst[i].band_low || tok.bid_price > inst[i].band_high))
          || (ask_priced && (tok.ask_price < inst[i].band_low || tok.ask_price > inst[i].band_high));
      next = base;
      next.view = prices.merge(base.view, mask, {tok.bid_price, tok.ask_price});

      if (book_parity || route_fault(i)) begin
        e = '{code: EVT_PARITY, id: 16'(i), flags: {1'b0, route_fault(i), 1'b0, book_parity},
              data0: 0, data1: 0};
        event_push(e, 0);
        if (book_parity) parity_inhibit[i] = 1;
      end else if (band_fail) begin
        e = '{code: EVT_BAND, id: 16'(i), flags: 4'b0000,
              data0: {tok.bid_price, tok.ask_price}, data1: {inst[i].band_low, inst[i].band_high}};
        event_push(e, 0);
      end else if (crossed(next.view) && !crossed(base.view)) begin
        e = '{code: EVT_CROSSED, id: 16'(i), flags: 4'b0000, data0: next.view, data1: base.view};
        event_push(e, 0);
      end
      if (band_fail) return;

      next = prices.write(i, base, open, tok.epoch, mask, {tok.bid_price, tok.ask_price});
      m.msg.inhibit = crossed(next.view) || parity_inhibit.exists(i) || route_fault(i);
      m.msg.top = next.view;
      m.msg.committed = next.committed;
      msgs.push_back(m);
    endfunction

    // A size token goes the same way through the size rows, with no message.
    // Its prices are checked against the band on the sides it carries.
    function void size(tbt_size_token_t tok, tbt_verdict_t v);
      int            i;
      bit            open;
      bit            band_fail;
      model_row_t    base;
      model_row_t    next;
      expected_evt_t e;

      if (!tok.valid) return;
      if (tok.open && (last_verdict.bad[tok.epoch] || v.bad[tok.epoch])) return;
      open = tok.open && !last_verdict.good[tok.epoch] && !v.good[tok.epoch];
      i = tok.instrument;
      if (!inst.exists(i)) return;
      if (inst[i].channel != tok.channel) begin
        e = '{code: EVT_CHANNEL_MISMATCH, id: 16'(i), flags: 4'b1000,
              data0: {30'd0, tok.channel, 30'd0, inst[i].channel},
              data1: {tok.bid_size, tok.ask_size}};
        event_push(e, 1);
        return;
      end
      if (band_copy_fault(i)) begin
        e = '{code: EVT_PARITY, id: 16'(i), flags: 4'b1010, data0: 0, data1: 0};
        event_push(e, 1);
        return;
      end
      base = sizes.get(i);
      if (sizes.parity_hit(i)) begin
        base = '0;
        e = '{code: EVT_PARITY, id: 16'(i), flags: 4'b1000, data0: 0, data1: 0};
        event_push(e, 1);
      end
      band_fail = (tok.bid_valid && (tok.bid_price < inst[i].band_low
                                     || tok.bid_price > inst[i].band_high))
          || (tok.ask_valid && (tok.ask_price < inst[i].band_low
                                || tok.ask_price > inst[i].band_high));
      if (band_fail) return;
      next = sizes.write(i, base, open, tok.epoch, {{32{tok.bid_valid}}, {32{tok.ask_valid}}},
                         {tok.bid_size, tok.ask_size});
    endfunction

    // A slot moves when its valid bit changes, or a valid slot changes row or leg
    function automatic bit slot_moved(tbt_pair_slot_t old_slot, tbt_pair_slot_t new_slot);
      return old_slot.valid != new_slot.valid
          || (old_slot.valid && (old_slot.row != new_slot.row || old_slot.leg != new_slot.leg));
    endfunction

    // Refresh of a remapped instrument, read like a token in the same cycle.
    // The slot is left for the caller. A parity error found here leaves the
    // row stored as it is, so the next read finds it again.
    function tbt_book_lane_t refresh(int i, model_inst_t entry);
      tbt_book_lane_t r;
      expected_evt_t  e;
      model_row_t     row;
      row = prices.get(i);
      if (prices.parity_hit(i)) begin
        row = '0;
        parity_inhibit[i] = 1;
        e = '{code: EVT_PARITY, id: 16'(i), flags: 4'b0001, data0: 0, data1: 0};
        event_push(e, 0);
      end
      r = '0;
      r.valid = 1;
      r.epoch = row.epoch;
      r.open = row.flagged;
      r.channel = entry.channel;
      r.session = entry.session;
      r.instrument = INST_W'(i);
      r.inhibit = crossed(row.view) || parity_inhibit.exists(i);
      r.refresh = 1;
      r.speculative = row.flagged;
      r.top = row.view;
      r.committed = row.committed;
      return r;
    endfunction

  endclass

endpackage
