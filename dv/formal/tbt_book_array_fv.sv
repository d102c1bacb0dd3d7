// Book row array: after a bad frame every row's committed copy, and what the next read sees,
// equals the state before the frame (PROOF 2)
module tbt_book_array_fv
  import tbt_pkg::*;
  import tbt_book_pkg::*;
#(
    parameter  int unsigned NUM_INSTRUMENTS_P = 4,
    localparam int unsigned ADDR_W            = $clog2(NUM_INSTRUMENTS_P)
) (
    input logic                       clk,
    input tbt_verdict_t               verdict,
    input logic                       read_valid,
    input logic       [ ADDR_W-1:0]   read_addr,
    input logic                       ram_re,
    input logic       [ ADDR_W-1:0]   ram_raddr,
    input logic                       s1_check,
    input logic                       s1_take,
    input logic                       s1_open,
    input logic       [EPOCH_W-1:0]   s1_epoch,
    input logic       [BOOK_HALF_W-1:0] s1_mask,
    input logic       [BOOK_HALF_W-1:0] s1_data,
    input logic                       inject_parity,
    input logic                       host_clear,
    input logic       [ ADDR_W-1:0]   host_clear_addr,
    input logic                       frame_open,
    input logic       [EPOCH_W-1:0]   frame_epoch
);

  logic rst_n;
  logic started_q;

  tbt_book_word_t ram_rdata;
  tbt_book_state_t s1_base;
  logic [2*BOOK_HALF_W-1:0] s1_new_top;
  logic s1_parity_error;
  logic s1_parity_inhibit;
  logic ram_we;
  logic [NUM_INSTRUMENTS_P-1:0] row_valid;
  logic [NUM_INSTRUMENTS_P-1:0] row_pointer;
  logic [NUM_INSTRUMENTS_P-1:0] row_flag;
  logic [NUM_INSTRUMENTS_P-1:0][EPOCH_W-1:0] row_epoch;
  logic [NUM_INSTRUMENTS_P-1:0] row_parity_inhibit;
  logic busy;

  tbt_book_array #(
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS_P)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .verdict           (verdict),
      .ram_re            (ram_re),
      .ram_raddr         (ram_raddr),
      .read_valid        (read_valid),
      .read_addr         (read_addr),
      .ram_rdata         (ram_rdata),
      .s1_check          (s1_check),
      .s1_take           (s1_take),
      .s1_open           (s1_open),
      .s1_epoch          (s1_epoch),
      .s1_mask           (s1_mask),
      .s1_data           (s1_data),
      .s1_base           (s1_base),
      .s1_new_top        (s1_new_top),
      .s1_parity_error   (s1_parity_error),
      .s1_parity_inhibit (s1_parity_inhibit),
      .inject_parity     (inject_parity),
      .ram_we            (ram_we),
      .host_clear        (host_clear),
      .host_clear_addr   (host_clear_addr),
      .row_valid         (row_valid),
      .row_pointer       (row_pointer),
      .row_flag          (row_flag),
      .row_epoch         (row_epoch),
      .row_parity_inhibit(row_parity_inhibit),
      .busy              (busy)
  );

  // Reset in the first cycle only
  initial started_q = 1'b0;
  always @(posedge clk) started_q <= 1'b1;
  assign rst_n = started_q;

  // The book's drive of the array: a token read takes the RAM read with the same row, and its
  // take and check come in the next cycle, a take only with a check
  logic read_q;

  always_ff @(posedge clk) read_q <= rst_n && read_valid;

  always_comb begin
    if (rst_n) begin
      assume ((verdict.good & verdict.bad) == '0);
      assume (!read_valid || (ram_re && ram_raddr == read_addr));
      assume (!s1_take || (read_q && s1_check));
      assume (!s1_check || read_q);
      assume (!s1_take || !s1_open || !verdict.bad[s1_epoch]);
      assume (!s1_open || !verdict.good[s1_epoch]);
    end
  end

  // Bad frame window. It opens at a cycle the solver picks with the array idle and no row
  // flagged or cleared, and closes at the first bad verdict on the frame's epoch (V). In the
  // window every take is an open write of the frame, there is no good verdict for it, and the
  // host neither reads, clears nor injects. From V+1 on nothing is taken, and reads go on.
  typedef enum logic [1:0] {
    ROLL_IDLE,
    ROLL_OPEN,
    ROLL_CHECK
  } roll_e;

  roll_e roll_q;
  logic [EPOCH_W-1:0] epoch_q;
  logic [1:0] check_age_q;
  logic opening;
  logic in_window;
  logic [EPOCH_W-1:0] epoch;
  logic [NUM_INSTRUMENTS_P-1:0][BOOK_HALF_W-1:0] before_q;
  logic [NUM_INSTRUMENTS_P-1:0][BOOK_HALF_W-1:0] seen;

  // The rows take a host clear a cycle late
  logic clear_q;

  always_ff @(posedge clk) clear_q <= rst_n && host_clear;

  assign opening = roll_q == ROLL_IDLE && frame_open && !busy && row_flag == '0 && !clear_q;
  assign in_window = opening || roll_q == ROLL_OPEN;
  assign epoch = opening ? frame_epoch : epoch_q;

  // Committed copy of each row as a read sees it, with the write still on its way to the RAM. A
  // row with a parity fault reads as zero.
  always_comb begin
    for (int row = 0; row < NUM_INSTRUMENTS_P; row++) begin
      tbt_book_word_t word;
      word = u_dut.u_ram.g_flops.mem[row];
      if (!row_valid[row] || (parity_of(512'({word.slot1, word.slot0})) != word.parity)) begin
        seen[row] = '0;
      end else begin
        seen[row] = row_pointer[row] ? word.slot1 : word.slot0;
      end
      if (u_dut.s3_we && u_dut.s3_addr == ADDR_W'(row)) begin
        seen[row] = u_dut.s3_wdata.slot0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      roll_q <= ROLL_IDLE;
      epoch_q <= '0;
      check_age_q <= '0;
    end else begin
      if (opening) begin
        epoch_q  <= frame_epoch;
        before_q <= seen;
      end
      case (roll_q)
        ROLL_IDLE: begin
          roll_q <= opening ? (verdict.bad[frame_epoch] ? ROLL_CHECK : ROLL_OPEN) : ROLL_IDLE;
          check_age_q <= '0;
        end
        ROLL_OPEN: begin
          roll_q <= verdict.bad[epoch_q] ? ROLL_CHECK : ROLL_OPEN;
          check_age_q <= '0;
        end
        default: begin
          if (check_age_q != '1) begin
            check_age_q <= check_age_q + 2'd1;
          end
        end
      endcase
    end
  end

  always_comb begin
    if (rst_n && (in_window || roll_q == ROLL_CHECK)) begin
      assume (!inject_parity && !host_clear);
      assume (!ram_re || read_valid);
    end
    if (rst_n && in_window) begin
      assume (!verdict.good[epoch]);
      assume (!s1_take || (s1_open && s1_epoch == epoch));
    end
    if (rst_n && roll_q == ROLL_CHECK) begin
      assume (!s1_take);
    end
  end

  // In the window a flagged row belongs to the frame, and no committed copy moves. From V+1 no
  // row is flagged and every committed copy is as before the frame.
  for (genvar row = 0; row < NUM_INSTRUMENTS_P; row++) begin : g_row
    always_comb begin
      if (rst_n && roll_q == ROLL_OPEN) begin
        window_flag : assert (!row_flag[row] || row_epoch[row] == epoch_q);
        window_committed : assert (seen[row] == before_q[row]);
      end
      if (rst_n && roll_q == ROLL_CHECK) begin
        after_flag : assert (!row_flag[row]);
        after_committed : assert (seen[row] == before_q[row]);
      end
    end
  end

  // Writes in flight: in the window they carry the committed copy from before the frame, and
  // from V+1 there are none
  logic [ADDR_W-1:0] older_addr_q;

  always_ff @(posedge clk) begin
    if (u_dut.last_fwd.valid) begin
      older_addr_q <= u_dut.last_fwd.addr;
    end
  end

  always_comb begin
    if (rst_n && roll_q == ROLL_OPEN) begin
      window_stage :
      assert (!u_dut.s2_take
              || (u_dut.s2_open && u_dut.s2_open_epoch == epoch_q && u_dut.s2_state.flagged
                  && u_dut.s2_state.epoch == epoch_q
                  && u_dut.s2_state.committed == before_q[u_dut.s2_addr]));
      window_last :
      assert (!u_dut.last_fwd.valid
              || ((!u_dut.last_fwd.state.flagged || u_dut.last_fwd.state.epoch == epoch_q)
                  && u_dut.last_fwd.state.committed == before_q[u_dut.last_fwd.addr]));
      window_older :
      assert (!u_dut.older_fwd.valid
              || ((!u_dut.older_fwd.state.flagged || u_dut.older_fwd.state.epoch == epoch_q)
                  && u_dut.older_fwd.state.committed == before_q[older_addr_q]));
    end
    if (rst_n) begin
      age_in_check : assert (roll_q == ROLL_CHECK || check_age_q == '0);
    end
    if (rst_n && roll_q == ROLL_CHECK) begin
      after_stage :
      assert (!u_dut.s2_take && !u_dut.s3_we && !u_dut.last_fwd.valid
              && (check_age_q == '0 || !u_dut.older_fwd.valid));
    end
  end

  // From V+2 a checked read merges into exactly the state before the frame
  always_comb begin
    if (rst_n && roll_q == ROLL_CHECK && check_age_q != '0 && u_dut.s1_valid && s1_check) begin
      after_read :
      assert (!s1_base.flagged && s1_base.view == before_q[u_dut.s1_addr]
              && s1_base.committed == before_q[u_dut.s1_addr]);
    end
  end

  // The window reaches a checked read after the rollback of a row the frame wrote
  logic wrote_q;

  always_ff @(posedge clk) begin
    wrote_q <= rst_n && (wrote_q || (roll_q == ROLL_OPEN && u_dut.s2_write));
  end

  always_comb begin
    if (rst_n) begin
      read_after_write :
      cover (roll_q == ROLL_CHECK && check_age_q != '0 && u_dut.s1_valid && s1_check && wrote_q
             && row_valid[u_dut.s1_addr]);
    end
  end

endmodule
