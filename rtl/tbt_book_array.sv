// One array of book rows, for the prices or for the sizes. A read in cycle 0
// is merged in cycle 1 into the newest view of its row, with the three writes
// still on their way to the RAM forwarded, and the write is decided in cycle 2
// against that cycle's verdict. Every write stores both copies with the
// committed one in slot 0, so the row flops only keep the pointer, flag and
// writer epoch that the verdicts change.
module tbt_book_array
  import tbt_pkg::*;
  import tbt_book_pkg::*;
#(
    parameter  int unsigned NUM_INSTRUMENTS = tbt_pkg::NUM_INSTRUMENTS,
    localparam int unsigned ADDR_W          = (NUM_INSTRUMENTS > 1) ? $clog2(NUM_INSTRUMENTS) : 1
) (
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  tbt_verdict_t                                       verdict,
    input  logic                                               ram_re,
    input  logic            [         ADDR_W-1:0]              ram_raddr,
    input  logic                                               read_valid,
    input  logic            [         ADDR_W-1:0]              read_addr,
    output tbt_book_word_t                                     ram_rdata,
    input  logic                                               s1_check,
    input  logic                                               s1_take,
    input  logic                                               s1_open,
    input  logic            [        EPOCH_W-1:0]              s1_epoch,
    input  logic            [    BOOK_HALF_W-1:0]              s1_mask,
    input  logic            [    BOOK_HALF_W-1:0]              s1_data,
    output tbt_book_state_t                                    s1_base,
    output logic            [  2*BOOK_HALF_W-1:0]              s1_new_top,
    output logic                                               s1_parity_error,
    output logic                                               s1_parity_inhibit,
    input  logic                                               inject_parity,
    output logic                                               ram_we,
    input  logic                                               host_clear,
    input  logic            [         ADDR_W-1:0]              host_clear_addr,
    output logic            [NUM_INSTRUMENTS-1:0]              row_valid,
    output logic            [NUM_INSTRUMENTS-1:0]              row_pointer,
    output logic            [NUM_INSTRUMENTS-1:0]              row_flag,
    output logic            [NUM_INSTRUMENTS-1:0][EPOCH_W-1:0] row_epoch,
    output logic            [NUM_INSTRUMENTS-1:0]              row_parity_inhibit,
    output logic                                               busy
);

  typedef struct packed {
    logic              valid;
    logic [ADDR_W-1:0] addr;
    tbt_book_state_t   state;
  } array_fwd_t;

  typedef struct packed {
    logic            valid;
    tbt_book_state_t state;
  } older_fwd_t;

  // RAM
  logic                        s3_we;
  logic           [ADDR_W-1:0] s3_addr;
  tbt_book_word_t              s3_wdata;
  tbt_book_word_t              ram_wdata;

  always_comb begin
    ram_wdata        = s3_wdata;
    ram_wdata.parity = s3_wdata.parity ^ inject_parity;
  end

  assign ram_we = s3_we;

  tbt_ram_1r1w #(
      .DEPTH(NUM_INSTRUMENTS),
      .WIDTH($bits(tbt_book_word_t))
  ) u_ram (
      .clk  (clk),
      .we   (s3_we),
      .waddr(s3_addr),
      .wdata(ram_wdata),
      .re   (ram_re),
      .raddr(ram_raddr),
      .rdata(ram_rdata)
  );

  // Cycle 1: newest view of the row
  logic                    s1_valid;
  logic       [ADDR_W-1:0] s1_addr;
  logic       [ADDR_W-1:0] s2_addr;
  array_fwd_t              s2_fwd;
  array_fwd_t              last_fwd;
  older_fwd_t              older_fwd;
  logic                    s2_write;
  logic                    s2_parity_error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= read_valid;
    end
  end

  // Row matches against the writes in flight, compared a cycle early. The
  // read address of a token comes apart from the RAM address, which also
  // carries the host's row reads.
  logic s1_match_write;
  logic s1_match_last;
  logic s1_match_older;

  always_ff @(posedge clk) begin
    if (read_valid) begin
      s1_addr        <= read_addr;
      s1_match_write <= read_addr == s1_addr;
      s1_match_last  <= read_addr == s2_addr;
      s1_match_older <= read_addr == last_fwd.addr;
    end
  end

  logic s1_hit_write;
  logic s1_hit_last;
  logic s1_hit_older;
  logic s1_forwarded;

  assign s1_hit_write = s2_fwd.valid && s1_match_write;
  assign s1_hit_last = last_fwd.valid && s1_match_last;
  assign s1_hit_older = older_fwd.valid && s1_match_older;
  assign s1_forwarded = s1_hit_write || s1_hit_last || s1_hit_older;

  assign s1_parity_error = s1_valid && s1_check && !s1_forwarded && row_valid[s1_addr] && (parity_of(
      512'({ram_rdata.slot1, ram_rdata.slot0})
  ) != ram_rdata.parity);

  tbt_book_state_t ram_state;

  always_comb begin
    ram_state.flagged   = row_flag[s1_addr];
    ram_state.epoch     = row_epoch[s1_addr];
    ram_state.committed = row_pointer[s1_addr] ? ram_rdata.slot1 : ram_rdata.slot0;
    ram_state.view      = row_pointer[s1_addr] ? ram_rdata.slot0 : ram_rdata.slot1;
    if (!row_flag[s1_addr]) begin
      ram_state.view = ram_state.committed;
    end
    if (!row_valid[s1_addr] || s1_parity_error) begin
      ram_state = '0;
    end

    s1_base = apply_verdict(ram_state, verdict);
    if (s1_hit_older) begin
      s1_base = apply_verdict(older_fwd.state, verdict);
    end
    if (s1_hit_last) begin
      s1_base = apply_verdict(last_fwd.state, verdict);
    end
    if (s1_hit_write) begin
      s1_base = s2_fwd.state;
    end
  end

  // Merge. A closed token updates both copies, so a late write of a frame
  // that has closed good survives the rollback of a later frame on the row.
  function automatic logic [BOOK_HALF_W-1:0] merge(input logic [BOOK_HALF_W-1:0] old);
    return (old & ~s1_mask) | (s1_data & s1_mask);
  endfunction

  tbt_book_state_t s1_new;

  assign s1_new_top = {s1_new.view, s1_new.committed};

  always_comb begin
    s1_new      = s1_base;
    s1_new.view = merge(s1_base.view);
    if (s1_open) begin
      s1_new.flagged = 1'b1;
      s1_new.epoch   = s1_epoch;
    end else begin
      s1_new.committed = merge(s1_base.committed);
    end
  end

  // The read ahead of us sets the row's inhibit at the end of this cycle
  assign s1_parity_inhibit = row_parity_inhibit[s1_addr] || (s2_parity_error && s1_match_write)
      || s1_parity_error;

  // Cycle 2: the write, with this cycle's verdict applied to it
  logic                          s2_take;
  logic                          s2_open;
  logic            [EPOCH_W-1:0] s2_open_epoch;
  tbt_book_state_t               s2_state;
  tbt_book_state_t               s2_after;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_take         <= 1'b0;
      s2_parity_error <= 1'b0;
    end else begin
      s2_take         <= s1_take;
      s2_parity_error <= s1_parity_error;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_addr       <= s1_addr;
      s2_open       <= s1_open;
      s2_open_epoch <= s1_epoch;
      s2_state      <= s1_new;
    end
  end

  assign s2_write = s2_take && !(s2_open && verdict.bad[s2_open_epoch]);
  assign s2_after = apply_verdict(s2_state, verdict);

  always_comb begin
    s2_fwd.valid = s2_write;
    s2_fwd.addr  = s2_addr;
    s2_fwd.state = s2_after;
  end

  // Cycle 3: the RAM write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_we <= 1'b0;
    end else begin
      s3_we <= s2_write;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_write) begin
      s3_addr         <= s2_addr;
      s3_wdata.slot0  <= s2_after.committed;
      s3_wdata.slot1  <= s2_after.view;
      s3_wdata.parity <= parity_of(512'({s2_after.view, s2_after.committed}));
    end
  end

  logic       last_fwd_valid;
  array_fwd_t last_fwd_body;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_fwd_valid <= 1'b0;
    end else begin
      last_fwd_valid <= s2_fwd.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_fwd.valid) begin
      last_fwd_body <= s2_fwd;
    end
  end

  always_comb begin
    last_fwd       = last_fwd_body;
    last_fwd.valid = last_fwd_valid;
  end

  // The write the RAM took last cycle is not in a read of that cycle. It
  // takes the verdict of that cycle here, as the row flops did.
  logic            older_fwd_valid;
  tbt_book_state_t older_fwd_body;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      older_fwd_valid <= 1'b0;
    end else begin
      older_fwd_valid <= last_fwd.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (last_fwd.valid) begin
      older_fwd_body <= apply_verdict(last_fwd.state, verdict);
    end
  end

  always_comb begin
    older_fwd.valid = older_fwd_valid;
    older_fwd.state = older_fwd_body;
  end

  // Row flops
  tbt_book_rows #(
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS)
  ) u_rows (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s2_write            (s2_write),
      .s2_addr             (s2_addr),
      .s2_flag             (s2_after.flagged),
      .s2_epoch            (s2_after.epoch),
      .s2_parity_error     (s2_parity_error),
      .host_book_clear     (host_clear),
      .host_book_clear_addr(host_clear_addr),
      .verdict             (verdict),
      .row_valid           (row_valid),
      .row_pointer         (row_pointer),
      .row_flag            (row_flag),
      .row_epoch           (row_epoch),
      .row_parity_inhibit  (row_parity_inhibit)
  );

  assign busy = s1_valid || s2_take || s3_we;

endmodule
