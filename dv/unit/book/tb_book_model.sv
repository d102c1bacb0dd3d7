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

  class book_model;

    model_inst_t inst[int];
    tbt_top_t    view[int];
    tbt_top_t    committed[int];
    bit          flagged[int];
    bit          parity_inhibit[int];
    bit          book_corrupt[int];
    // 1 = band or limits fail parity, 2 = channel, session or slots fail
    int          inst_corrupt[int];
    // 1 = closed good, 0 = closed bad
    bit          epoch_status[int];
    // Epoch of the last write to a speculative slot
    logic [EPOCH_W-1:0] spec_epoch;

    expected_msg_t msgs[$];
    expected_evt_t evts[$];

    function automatic bit crossed(tbt_top_t top);
      return top.bid_price != 0 && top.ask_price != 0 && top.bid_price >= top.ask_price;
    endfunction

    function void commit(int instrument, model_inst_t entry);
      inst[instrument] = entry;
      inst_corrupt.delete(instrument);
    endfunction

    function void clear_row(int instrument);
      view.delete(instrument);
      committed.delete(instrument);
      flagged.delete(instrument);
      parity_inhibit.delete(instrument);
      book_corrupt.delete(instrument);
    endfunction

    function tbt_top_t get_view(int instrument);
      return view.exists(instrument) ? view[instrument] : '0;
    endfunction

    function tbt_top_t get_committed(int instrument);
      return committed.exists(instrument) ? committed[instrument] : '0;
    endfunction

    function void verdict(tbt_verdict_t v);
      if (!v.valid) return;
      epoch_status[v.epoch] = v.good;
      foreach (flagged[i]) begin
        if (flagged[i]) begin
          if (v.good) committed[i] = view[i];
          else view[i] = committed[i];
          flagged[i] = 0;
        end
      end
    endfunction

    // A token read in cycle t takes effect in cycle t+1, after that cycle's verdict
    function void token(tbt_msg_token_t tok, longint cycle);
      int       i;
      tbt_top_t base;
      tbt_top_t next;
      bit       bid_priced;
      bit       ask_priced;
      bit       band_fail;
      bit       closed;
      bit       book_parity;
      expected_msg_t m;
      expected_evt_t e;

      if (!tok.valid) return;
      i = tok.instrument;
      if (epoch_status.exists(tok.epoch) && !epoch_status[tok.epoch]) return;
      if (!inst.exists(i)) return;
      if (inst_corrupt.exists(i) && inst_corrupt[i] == 2) begin
        e = '{code: EVT_PARITY, id: 16'(i), flags: 4'b0100, data0: 0, data1: 0};
        evts.push_back(e);
        return;
      end

      book_parity = book_corrupt.exists(i) && view.exists(i);
      if (book_parity) begin
        view[i] = '0;
        committed[i] = '0;
      end
      base = get_view(i);

      // Band or limits lost: no merge and no write, but the lanes are told
      if (inst_corrupt.exists(i)) begin
        e = '{code: EVT_PARITY, id: 16'(i), flags: book_parity ? 4'b0011 : 4'b0010, data0: 0,
              data1: 0};
        evts.push_back(e);
        if (book_parity) parity_inhibit[i] = 1;
        m.cycle = cycle + 1;
        m.msg = '0;
        m.msg.valid = 1;
        m.msg.size_only = tok.kind == TOK_SIZE_ONLY;
        m.msg.epoch = tok.epoch;
        m.msg.channel = inst[i].channel;
        m.msg.replay = tok.replay;
        m.msg.stamp = tok.stamp;
        m.msg.instrument = tok.instrument;
        m.msg.session = inst[i].session;
        m.msg.inhibit = 1;
        m.slots = inst[i].slot;
        m.msg.top = base;
        m.msg.committed = get_committed(i);
        msgs.push_back(m);
        return;
      end

      bid_priced = tok.kind == TOK_TWO_SIDED || (tok.kind == TOK_ONE_SIDED && tok.side == SIDE_BID);
      ask_priced = tok.kind == TOK_TWO_SIDED || (tok.kind == TOK_ONE_SIDED && tok.side == SIDE_ASK);
      next = base;
      if (bid_priced) next.bid_price = tok.bid_price;
      if (ask_priced) next.ask_price = tok.ask_price;
      if (tok.bid_size_valid) next.bid_size = tok.bid_size;
      if (tok.ask_size_valid) next.ask_size = tok.ask_size;
      band_fail = (bid_priced && (tok.bid_price < inst[i].band_low || tok.bid_price > inst[i].band_high))
          || (ask_priced && (tok.ask_price < inst[i].band_low || tok.ask_price > inst[i].band_high));

      if (book_parity) begin
        e = '{code: EVT_PARITY, id: 16'(i), flags: 4'b0001, data0: 0, data1: 0};
        evts.push_back(e);
      end else if (band_fail) begin
        e = '{code: EVT_BAND, id: 16'(i), flags: 4'b0000,
              data0: {tok.bid_price, tok.ask_price}, data1: {inst[i].band_low, inst[i].band_high}};
        evts.push_back(e);
      end else if (crossed(next) && !crossed(base)) begin
        e = '{code: EVT_CROSSED, id: 16'(i), flags: 4'b0000,
              data0: {next.bid_price, next.ask_price}, data1: {next.bid_size, next.ask_size}};
        evts.push_back(e);
      end
      if (book_parity) parity_inhibit[i] = 1;
      if (band_fail) return;
      // The write stores good parity again
      book_corrupt.delete(i);

      closed = epoch_status.exists(tok.epoch) && epoch_status[tok.epoch];
      m.cycle = cycle + 1;
      m.msg = '0;
      m.msg.valid = 1;
      m.msg.size_only = tok.kind == TOK_SIZE_ONLY;
      m.msg.epoch = tok.epoch;
      m.msg.channel = inst[i].channel;
      m.msg.replay = tok.replay;
      m.msg.stamp = tok.stamp;
      m.msg.instrument = tok.instrument;
      m.msg.session = inst[i].session;
      m.msg.inhibit = crossed(next) || parity_inhibit.exists(i);
      m.slots = inst[i].slot;
      m.msg.top = next;
      m.msg.committed = closed ? next : get_committed(i);
      msgs.push_back(m);

      if (!committed.exists(i)) committed[i] = '0;
      view[i] = next;
      if (closed) begin
        committed[i] = next;
        flagged[i] = 0;
      end else begin
        flagged[i] = 1;
        spec_epoch = tok.epoch;
      end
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
      if (book_corrupt.exists(i) && view.exists(i)) begin
        view[i] = '0;
        committed[i] = '0;
        flagged[i] = 0;
        parity_inhibit[i] = 1;
        e = '{code: EVT_PARITY, id: 16'(i), flags: 4'b0001, data0: 0, data1: 0};
        evts.push_back(e);
      end
      r = '0;
      r.valid = 1;
      r.epoch = spec_epoch;
      r.channel = entry.channel;
      r.session = entry.session;
      r.instrument = INST_W'(i);
      r.inhibit = crossed(get_view(i)) || parity_inhibit.exists(i);
      r.refresh = 1;
      r.speculative = flagged.exists(i) && flagged[i];
      r.top = get_view(i);
      r.committed = get_committed(i);
      return r;
    endfunction

  endclass

endpackage
