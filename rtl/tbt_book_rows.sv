// Per-row valid bit, committed pointer, speculative flag, writer epoch and
// parity inhibit of one book array, in flops so that a verdict reaches every
// row in one cycle
module tbt_book_rows
  import tbt_pkg::*;
#(
    parameter  int unsigned NUM_INSTRUMENTS = tbt_pkg::NUM_INSTRUMENTS,
    localparam int unsigned ADDR_W          = (NUM_INSTRUMENTS > 1) ? $clog2(NUM_INSTRUMENTS) : 1
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            s2_write,
    input  logic         [         ADDR_W-1:0]              s2_addr,
    input  logic                                            s2_flag,
    input  logic         [        EPOCH_W-1:0]              s2_epoch,
    input  logic                                            s2_parity_error,
    input  logic                                            host_book_clear,
    input  logic         [         ADDR_W-1:0]              host_book_clear_addr,
    input  tbt_verdict_t                                    verdict,
    output logic         [NUM_INSTRUMENTS-1:0]              row_valid,
    output logic         [NUM_INSTRUMENTS-1:0]              row_pointer,
    output logic         [NUM_INSTRUMENTS-1:0]              row_flag,
    output logic         [NUM_INSTRUMENTS-1:0][EPOCH_W-1:0] row_epoch,
    output logic         [NUM_INSTRUMENTS-1:0]              row_parity_inhibit
);

  // The host clear is taken a cycle late, from the row number decoded into
  // two one-hot halves, so each row needs one AND gate and the decode stays
  // off the host's registers. The host clears only with both pipelines
  // empty, so no row write falls in that cycle, and a token read in it looks
  // at the row flops only after the clear.
  localparam int unsigned LOW_W = (ADDR_W + 1) / 2;
  localparam int unsigned LOW_ROWS = 1 << LOW_W;
  localparam int unsigned HIGH_ROWS = 1 << (ADDR_W - LOW_W);

  logic [ LOW_ROWS-1:0] clear_low;
  logic [HIGH_ROWS-1:0] clear_high;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_low  <= '0;
      clear_high <= '0;
    end else begin
      clear_low  <= host_book_clear ? LOW_ROWS'(1) << host_book_clear_addr[LOW_W-1:0] : '0;
      clear_high <= host_book_clear ? HIGH_ROWS'(1) << (host_book_clear_addr >> LOW_W) : '0;
    end
  end

  // A write stores both copies with the committed one in slot 0, and it has
  // already taken this cycle's verdict, so it goes first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_valid          <= '0;
      row_pointer        <= '0;
      row_flag           <= '0;
      row_epoch          <= '0;
      row_parity_inhibit <= '0;
    end else begin
      for (int row = 0; row < NUM_INSTRUMENTS; row++) begin
        if (s2_write && s2_addr == ADDR_W'(row)) begin
          row_valid[row]   <= 1'b1;
          row_pointer[row] <= 1'b0;
          row_flag[row]    <= s2_flag;
          row_epoch[row]   <= s2_epoch;
        end else if (clear_low[row&(LOW_ROWS-1)] && clear_high[row>>LOW_W]) begin
          row_valid[row] <= 1'b0;
          row_flag[row]  <= 1'b0;
        end else if (row_flag[row] && verdict.good[row_epoch[row]]) begin
          row_pointer[row] <= !row_pointer[row];
          row_flag[row]    <= 1'b0;
        end else if (verdict.bad[row_epoch[row]]) begin
          row_flag[row] <= 1'b0;
        end

        if (s2_parity_error && s2_addr == ADDR_W'(row)) begin
          row_parity_inhibit[row] <= 1'b1;
        end else if (clear_low[row&(LOW_ROWS-1)] && clear_high[row>>LOW_W]) begin
          row_parity_inhibit[row] <= 1'b0;
        end
      end
    end
  end

endmodule
