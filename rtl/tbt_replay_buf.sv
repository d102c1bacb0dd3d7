// Replay buffer of one feed line.
// We store a frame's payload words as received, four to a 256-bit RAM line, in 256-byte pages
// taken from a free bitmap, so a freed frame hands its pages back at once. The writer takes the
// RAM in the cycle a line fills and the reader uses the other cycles, sending two words a cycle.
// A replay may trail the writer through the frame that is still arriving.
module tbt_replay_buf
  import tbt_pkg::*;
#(
    parameter int unsigned REPLAY_BYTES = tbt_pkg::REPLAY_BYTES,
    parameter int unsigned REPLAY_FRAMES = tbt_pkg::REPLAY_FRAMES,
    localparam int unsigned SLOT_W = (REPLAY_FRAMES > 1) ? $clog2(REPLAY_FRAMES) : 1,
    localparam int unsigned NUM_PAGES = REPLAY_BYTES / 256,
    localparam int unsigned PAGE_COUNT_W = $clog2(NUM_PAGES + 1)
) (
    input logic clk,
    input logic rst_n,

    input  logic                      arb_buf_wr_start,
    input  logic [        SLOT_W-1:0] arb_buf_wr_slot,
    input  logic                      arb_buf_wr_valid,
    input  logic [  XGMII_DATA_W-1:0] arb_buf_wr_data,
    input  logic [XGMII_DATA_W/8-1:0] arb_buf_wr_keep,
    input  logic [      OFFSET_W-1:0] arb_buf_wr_offset,
    input  logic                      arb_buf_wr_last,
    output logic                      buf_arb_page_avail,
    output logic                      buf_arb_overflow,
    output logic [  PAGE_COUNT_W-1:0] buf_arb_free_pages,

    input logic [REPLAY_FRAMES-1:0] arb_buf_free,

    input  logic                  arb_buf_rd_start,
    input  logic [    SLOT_W-1:0] arb_buf_rd_slot,
    input  logic                  arb_buf_rd_abort,
    input  logic                  arb_buf_rd_ready,
    output logic                  buf_arb_rd_valid,
    output logic [MRG_DATA_W-1:0] buf_arb_rd_data,
    output logic [ MRG_BYTES-1:0] buf_arb_rd_keep,
    output logic [  OFFSET_W-1:0] buf_arb_rd_offset,
    output logic                  buf_arb_rd_sof,
    output logic                  buf_arb_rd_eof
);

  // Geometry
  localparam int unsigned WORDS_PER_LINE = 4;
  localparam int unsigned LINE_W = WORDS_PER_LINE * XGMII_DATA_W;
  localparam int unsigned RAM_LINES = REPLAY_BYTES / (LINE_W / 8);
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_LINES);
  localparam int unsigned PAGE_LINES = 8;
  localparam int unsigned PAGE_W = $clog2(NUM_PAGES);
  localparam int unsigned FRAME_PAGES = 8;
  localparam int unsigned FRAME_PAGE_W = $clog2(FRAME_PAGES);
  localparam int unsigned WORDS_PER_PAGE = PAGE_LINES * WORDS_PER_LINE;
  localparam int unsigned FRAME_WORDS = FRAME_PAGES * WORDS_PER_PAGE;
  localparam int unsigned WORD_COUNT_W = $clog2(FRAME_WORDS + 1);
  localparam int unsigned FRAME_LINE_W = $clog2(FRAME_PAGES * PAGE_LINES + 1);
  localparam int unsigned BEAT_W = WORD_COUNT_W;
  localparam int unsigned PAGE_SHIFT = $clog2(WORDS_PER_PAGE);

  typedef logic [PAGE_W-1:0] page_t;

  // Per-slot storage record
  page_t [FRAME_PAGES-1:0] slot_pages_q[REPLAY_FRAMES];
  logic [OFFSET_W-1:0] slot_first_offset_q[REPLAY_FRAMES];
  logic [OFFSET_W-1:0] slot_length_q[REPLAY_FRAMES];
  logic [WORD_COUNT_W-1:0] slot_words_q[REPLAY_FRAMES];
  logic [REPLAY_FRAMES-1:0] slot_complete_q;

  // Frees take effect one cycle late, which keeps the arbiter's decisions off the page table.
  // A slot freed and taken again in one cycle keeps the page it takes, since that page was free.
  logic [REPLAY_FRAMES-1:0] free_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q <= '0;
    end else begin
      free_q <= arb_buf_free;
    end
  end

  // Page owners
  logic [NUM_PAGES-1:0] page_used_q;
  logic [SLOT_W-1:0] page_owner_q[NUM_PAGES];

  // Writer
  logic wr_active_q;
  logic [SLOT_W-1:0] wr_slot_q;
  logic [WORD_COUNT_W-1:0] wr_words_q;
  logic [XGMII_DATA_W-1:0] wr_line_q[WORDS_PER_LINE-1];

  // Reader
  logic rd_active_q;
  logic [SLOT_W-1:0] rd_slot_q;
  logic [BEAT_W-1:0] rd_beat_q;
  logic [FRAME_LINE_W-1:0] rd_line_q;
  logic rd_pending_q;
  logic [LINE_W-1:0] rd_fifo_q[2];
  logic rd_fifo_head_q;
  logic [1:0] rd_fifo_count_q;

  logic ram_en;
  logic ram_we;
  logic [RAM_ADDR_W-1:0] ram_addr;
  logic [LINE_W-1:0] ram_wdata;
  logic [LINE_W-1:0] ram_rdata;

  tbt_ram_1rw #(
      .DEPTH(RAM_LINES),
      .WIDTH(LINE_W)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // Lowest free page
  logic  page_found;
  page_t page_free_index;
  always_comb begin
    page_found = 1'b0;
    page_free_index = '0;
    for (int p = NUM_PAGES - 1; p >= 0; p--) begin
      if (!page_used_q[p]) begin
        page_found = 1'b1;
        page_free_index = page_t'(p);
      end
    end
  end

  always_comb begin
    buf_arb_free_pages = '0;
    for (int p = 0; p < NUM_PAGES; p++) begin
      buf_arb_free_pages = buf_arb_free_pages + PAGE_COUNT_W'(!page_used_q[p]);
    end
  end

  assign buf_arb_page_avail = page_found;

  // Write step
  logic wr_take;
  logic [SLOT_W-1:0] wr_slot;
  logic [WORD_COUNT_W-1:0] wr_index;
  logic wr_new_page;
  logic wr_page_fail;
  logic [FRAME_PAGE_W-1:0] wr_page_index;
  page_t wr_page;
  logic wr_line_write;
  logic [3:0] wr_top_lane;

  always_comb begin
    wr_slot = arb_buf_wr_start ? arb_buf_wr_slot : wr_slot_q;
    wr_take = arb_buf_wr_valid && (arb_buf_wr_start || wr_active_q);
    wr_index = arb_buf_wr_start ? '0 : wr_words_q;
    wr_new_page = wr_index[PAGE_SHIFT-1:0] == '0;
    wr_page_index = wr_index[PAGE_SHIFT+:FRAME_PAGE_W];
    wr_page_fail = wr_take && wr_new_page && (!page_found || wr_index[WORD_COUNT_W-1]);
    wr_page = wr_new_page ? page_free_index : slot_pages_q[wr_slot][wr_page_index];
    wr_line_write = wr_take && !wr_page_fail && ((wr_index[1:0] == 2'd3) || arb_buf_wr_last);
    wr_top_lane = '0;
    for (int b = 0; b < XGMII_DATA_W / 8; b++) begin
      if (arb_buf_wr_keep[b]) wr_top_lane = 4'(b);
    end
  end

  // Registered so that the arbiter's reaction does not loop back into the write step
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_arb_overflow <= 1'b0;
    end else begin
      buf_arb_overflow <= wr_page_fail;
    end
  end

  // Read step
  logic [FRAME_LINE_W-1:0] rd_lines_ready;
  logic rd_issue;
  logic [WORD_COUNT_W-1:0] rd_words;
  logic rd_complete;
  logic rd_known_more;
  logic rd_last;
  logic rd_pop;
  logic [LINE_W-1:0] rd_head_line;
  logic [OFFSET_W-1:0] rd_offset;

  always_comb begin
    rd_words = slot_words_q[rd_slot_q];
    rd_complete = slot_complete_q[rd_slot_q];
    rd_lines_ready = rd_complete ? FRAME_LINE_W'((rd_words + WORD_COUNT_W'(3)) >> 2)
                                 : FRAME_LINE_W'(rd_words >> 2);
    rd_issue = rd_active_q && !arb_buf_rd_abort && !wr_line_write && (rd_line_q < rd_lines_ready)
        && ((2'(rd_pending_q) + rd_fifo_count_q) < 2'd2);
    rd_last = rd_complete && ((WORD_COUNT_W'({rd_beat_q, 1'b0}) + WORD_COUNT_W'(2)) >= rd_words);
    rd_known_more = rd_words > (WORD_COUNT_W'({rd_beat_q, 1'b0}) + WORD_COUNT_W'(2));
    rd_head_line = rd_fifo_q[rd_fifo_head_q];
    rd_offset = slot_first_offset_q[rd_slot_q] + OFFSET_W'({rd_beat_q, 4'd0});
  end

  assign buf_arb_rd_valid = rd_active_q && (rd_fifo_count_q != 2'd0)
      && (rd_complete || rd_known_more);
  assign buf_arb_rd_data = rd_beat_q[0] ? rd_head_line[LINE_W-1:MRG_DATA_W]
                                        : rd_head_line[MRG_DATA_W-1:0];
  assign buf_arb_rd_offset = rd_offset;
  assign buf_arb_rd_sof = rd_beat_q == '0;
  assign buf_arb_rd_eof = rd_last;
  assign rd_pop = buf_arb_rd_valid && arb_buf_rd_ready;

  // Payload bytes lie between offset 0 and the length seen so far
  always_comb begin
    logic [OFFSET_W-1:0] byte_offset;
    for (int b = 0; b < MRG_BYTES; b++) begin
      byte_offset = rd_offset + OFFSET_W'(b);
      buf_arb_rd_keep[b] = !byte_offset[OFFSET_W-1] && (byte_offset < slot_length_q[rd_slot_q]);
    end
  end

  // RAM port
  always_comb begin
    ram_en = wr_line_write || rd_issue;
    ram_we = wr_line_write;
    ram_wdata = '0;
    ram_wdata[XGMII_DATA_W*wr_index[1:0]+:XGMII_DATA_W] = arb_buf_wr_data;
    for (int w = 0; w < WORDS_PER_LINE - 1; w++) begin
      if (2'(w) < wr_index[1:0]) ram_wdata[XGMII_DATA_W*w+:XGMII_DATA_W] = wr_line_q[w];
    end
    if (wr_line_write) begin
      ram_addr = RAM_ADDR_W'({wr_page, 3'(wr_index >> 2)});
    end else begin
      ram_addr = RAM_ADDR_W'({slot_pages_q[rd_slot_q][rd_line_q[3+:FRAME_PAGE_W]], 3'(rd_line_q)});
    end
  end

  // Page table
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      page_used_q <= '0;
    end else begin
      for (int p = 0; p < NUM_PAGES; p++) begin
        if (wr_take && wr_new_page && !wr_page_fail && (page_free_index == page_t'(p))) begin
          page_used_q[p] <= 1'b1;
        end else if (page_used_q[p] && free_q[page_owner_q[p]]) begin
          page_used_q[p] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (wr_take && wr_new_page && !wr_page_fail) begin
      page_owner_q[page_free_index] <= wr_slot;
    end
  end

  // Slot records; only meaningful while the arbiter holds the slot
  always_ff @(posedge clk) begin
    if (wr_take && !wr_page_fail) begin
      if (wr_new_page) slot_pages_q[wr_slot][wr_page_index] <= page_free_index;
      if (arb_buf_wr_start) slot_first_offset_q[wr_slot] <= arb_buf_wr_offset;
      if (arb_buf_wr_start || (arb_buf_wr_keep != '0)) begin
        slot_length_q[wr_slot] <= arb_buf_wr_offset + OFFSET_W'(wr_top_lane) + OFFSET_W'(1);
      end
      slot_words_q[wr_slot] <= wr_index + WORD_COUNT_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_complete_q <= '0;
    end else begin
      for (int s = 0; s < REPLAY_FRAMES; s++) begin
        if (wr_take && (wr_slot == SLOT_W'(s))) begin
          slot_complete_q[s] <= arb_buf_wr_last && !wr_page_fail;
        end
      end
    end
  end

  // Writer state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_active_q <= 1'b0;
      wr_slot_q   <= '0;
      wr_words_q  <= '0;
    end else begin
      if (wr_take) begin
        wr_active_q <= !arb_buf_wr_last && !wr_page_fail && (arb_buf_wr_start || !free_q[wr_slot]);
        wr_slot_q   <= wr_slot;
        wr_words_q  <= wr_index + WORD_COUNT_W'(1);
      end else if (wr_active_q && free_q[wr_slot_q]) begin
        wr_active_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int w = 0; w < WORDS_PER_LINE - 1; w++) begin
      if (wr_take && (wr_index[1:0] == 2'(w))) wr_line_q[w] <= arb_buf_wr_data;
    end
  end

  // Reader state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_active_q <= 1'b0;
      rd_slot_q <= '0;
      rd_beat_q <= '0;
      rd_line_q <= '0;
      rd_pending_q <= 1'b0;
      rd_fifo_head_q <= 1'b0;
      rd_fifo_count_q <= '0;
    end else begin
      if (arb_buf_rd_start) begin
        rd_active_q <= 1'b1;
        rd_slot_q <= arb_buf_rd_slot;
        rd_beat_q <= '0;
        rd_line_q <= '0;
        rd_pending_q <= 1'b0;
        rd_fifo_head_q <= 1'b0;
        rd_fifo_count_q <= '0;
      end else if (arb_buf_rd_abort) begin
        rd_active_q <= 1'b0;
        rd_pending_q <= 1'b0;
        rd_fifo_count_q <= '0;
      end else begin
        rd_pending_q <= rd_issue;
        if (rd_issue) rd_line_q <= rd_line_q + FRAME_LINE_W'(1);
        if (rd_pop) begin
          rd_beat_q <= rd_beat_q + BEAT_W'(1);
          if (rd_last) rd_active_q <= 1'b0;
        end
        if (rd_pop && (rd_beat_q[0] || rd_last)) begin
          rd_fifo_head_q <= !rd_fifo_head_q;
        end
        rd_fifo_count_q <= rd_fifo_count_q + 2'(rd_pending_q && rd_active_q)
            - 2'(rd_pop && (rd_beat_q[0] || rd_last));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rd_pending_q && rd_active_q) begin
      rd_fifo_q[rd_fifo_head_q^(rd_fifo_count_q!=2'd0)] <= ram_rdata;
    end
  end

endmodule
