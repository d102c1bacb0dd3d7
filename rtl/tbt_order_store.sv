// Host frame store. Frames from s_axis_host are packed four beats to a row of a
// 4 KB ring and queued as descriptors once their last row is written, so a host
// frame never starts before it is whole. Every frame starts on a new row. While
// a frame streams in we pick up the fields the sequence patch needs.
module tbt_order_store
  import tbt_pkg::*;
  import tbt_order_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  logic [63:0] s_axis_host_tdata,
    input  logic [ 7:0] s_axis_host_tkeep,
    input  logic        s_axis_host_tlast,
    input  logic [ 2:0] s_axis_host_tuser,
    input  logic        s_axis_host_tvalid,
    output logic        s_axis_host_tready,

    input  logic host_store_inject,
    output logic store_host_row_written,

    input  logic                              build_store_re,
    input  logic           [STORE_ADDR_W-1:0] build_store_addr,
    output logic           [            64:0] store_build_word,
    output logic                              store_build_desc_valid,
    output tbt_host_desc_t                    store_build_desc,
    input  logic                              build_store_pop,
    input  logic                              build_store_free,
    input  logic           [  STORE_ADDR_W:0] build_store_free_words,

    output logic                         store_events_drop,
    output logic [        SESSION_W-1:0] store_events_drop_session,
    output logic [      FRAME_LEN_W-1:0] store_events_drop_bytes,
    output logic [$clog2(STORE_DESCS):0] store_host_frames,
    output logic [       STORE_ADDR_W:0] store_host_words
);

  localparam int unsigned DESC_PTR_W = $clog2(STORE_DESCS);
  localparam int unsigned STORE_ROW_W = STORE_ADDR_W - 2;
  localparam int unsigned ROW_BITS = 4 * 65;

  // A row is four beats, each with its parity bit
  typedef struct packed {
    logic                   valid;
    logic                   last;
    logic [STORE_ROW_W-1:0] row;
    logic [ROW_BITS-1:0]    data;
  } store_row_t;

  logic                             open_q;
  logic           [STORE_ROW_W-1:0] write_row_q;
  logic           [  STORE_ROW_W:0] used_q;
  logic           [ STORE_ADDR_W:0] beats_q;
  logic                             dropping_q;
  tbt_host_desc_t                   frame_q;
  logic           [           15:0] total_len_q;
  logic           [   ROW_BITS-1:0] fill_q;
  store_row_t                       pending_q;
  tbt_host_desc_t                   finished_q;
  logic           [   ROW_BITS-1:0] read_row_q;
  logic           [            1:0] read_lane_q;

  tbt_host_desc_t [STORE_DESCS-1:0] desc_q;
  logic           [ DESC_PTR_W-1:0] desc_head_q;
  logic           [ DESC_PTR_W-1:0] desc_tail_q;
  logic           [   DESC_PTR_W:0] desc_count_q;

  logic                             beat;
  logic                             write;
  logic                             too_long;
  logic                             opens_row;
  logic                             closes_row;
  logic           [            1:0] lane;
  logic                             room;
  logic                             read_row;
  logic                             pending_write;
  logic                             desc_push;
  logic           [   ROW_BITS-1:0] filled;
  logic           [            3:0] last_bytes;
  logic           [FRAME_LEN_W-1:0] frame_bytes;
  logic           [            3:0] data_offset;
  logic           [  STORE_ROW_W:0] free_rows;
  logic           [  STORE_ROW_W:0] used_freed;
  logic           [  STORE_ROW_W:0] used_opened;
  logic           [  STORE_ROW_W:0] used_rewound;
  logic           [   ROW_BITS-1:0] ram_rdata;
  logic           [   ROW_BITS-1:0] ram_wdata;
  tbt_host_desc_t                   finished;

  // The transmit side reads a row for the first word of every four, and the other three come
  // from the row register, so the ingress has the RAM three cycles in four.
  assign read_row = build_store_re && (build_store_addr[1:0] == 2'd0);
  assign pending_write = pending_q.valid && !read_row;
  assign store_host_row_written = pending_write;

  // Accept beats while there is room and the pending row can move on
  assign lane = beats_q[1:0];
  assign room = dropping_q || (lane != 2'd0) || (used_q < (STORE_ROW_W + 1)'(STORE_WORDS / 4));
  assign s_axis_host_tready = open_q && room && !(pending_q.valid && !pending_write)
      && ((desc_count_q + (DESC_PTR_W + 1)'(pending_q.valid && pending_q.last))
          < (DESC_PTR_W + 1)'(STORE_DESCS));
  assign beat = s_axis_host_tvalid && s_axis_host_tready;
  assign write = beat && !dropping_q;
  assign opens_row = write && (lane == 2'd0);
  assign closes_row = write && ((lane == 2'd3) || s_axis_host_tlast);
  assign too_long = write && !s_axis_host_tlast && (beats_q == (STORE_ADDR_W + 1)'(STORE_WORDS - 1));

  always_comb begin
    last_bytes = '0;
    for (int byte_lane = 0; byte_lane < 8; byte_lane++) begin
      last_bytes = last_bytes + 4'(s_axis_host_tkeep[byte_lane]);
    end
  end

  assign frame_bytes = {beats_q, 3'd0} + FRAME_LEN_W'(last_bytes);
  assign data_offset = (beats_q == 5) ? s_axis_host_tdata[55:52] : frame_q.payload[15:12];

  // Descriptor of the frame whose last beat arrives now
  always_comb begin
    logic [15:0] headers;
    finished = frame_q;
    if (beats_q == '0) begin
      finished.first   = {write_row_q, 2'b00};
      finished.session = s_axis_host_tuser[SESSION_W-1:0];
      finished.patch   = 1'b0;
    end
    finished.bytes = frame_bytes;
    headers = 16'd20 + {10'd0, data_offset, 2'b00};
    finished.payload = total_len_q - headers;
    finished.patch = frame_q.patch && (frame_bytes >= FRAME_LEN_W'(HEADER_BYTES));
  end

  always_comb begin
    filled = fill_q;
    for (int l = 0; l < 4; l++) begin
      if (lane == 2'(l)) begin
        filled[65*l+:65] = {^s_axis_host_tdata, s_axis_host_tdata};
      end
    end
  end

  // An injected fault inverts the parity of the row's first beat, the one beat every row has
  assign ram_wdata = {
    pending_q.data[ROW_BITS-1:65], pending_q.data[64] ^ host_store_inject, pending_q.data[63:0]
  };

  // Store RAM, 128 rows of four beats
  tbt_ram_1rw #(
      .DEPTH(STORE_WORDS / 4),
      .WIDTH(ROW_BITS)
  ) u_store_ram (
      .clk  (clk),
      .en   (read_row || pending_write),
      .we   (!read_row),
      .addr (read_row ? build_store_addr[STORE_ADDR_W-1:2] : pending_q.row),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // Word to the transmit side, one cycle after its request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_row_q  <= '0;
      read_lane_q <= '0;
    end else begin
      if (build_store_re) begin
        read_lane_q <= build_store_addr[1:0];
      end
      if (build_store_re && (read_lane_q == 2'd0)) begin
        read_row_q <= ram_rdata;
      end
    end
  end

  always_comb begin
    store_build_word = ram_rdata[64:0];
    for (int l = 1; l < 4; l++) begin
      if (read_lane_q == 2'(l)) begin
        store_build_word = read_row_q[65*l+:65];
      end
    end
  end

  // Ingress
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      write_row_q <= '0;
      beats_q <= '0;
      dropping_q <= 1'b0;
      frame_q <= '0;
      total_len_q <= '0;
      fill_q <= '0;
      pending_q <= '0;
      finished_q <= '0;
    end else begin
      open_q <= 1'b1;
      if (pending_write) begin
        pending_q.valid <= 1'b0;
      end
      if (beat) begin
        beats_q <= beats_q + 1'b1;
        if (beats_q == '0) begin
          frame_q <= '0;
          frame_q.first <= {write_row_q, 2'b00};
          frame_q.session <= s_axis_host_tuser[SESSION_W-1:0];
          frame_q.patch <= s_axis_host_tuser[2];
        end
        case (beats_q)
          (STORE_ADDR_W + 1)'(2): total_len_q <= {s_axis_host_tdata[7:0], s_axis_host_tdata[15:8]};
          (STORE_ADDR_W + 1)'(4):
          frame_q.old_seq[31:16] <= {s_axis_host_tdata[55:48], s_axis_host_tdata[63:56]};
          (STORE_ADDR_W + 1)'(5): begin
            frame_q.old_seq[15:0]  <= {s_axis_host_tdata[7:0], s_axis_host_tdata[15:8]};
            // The data offset waits in the payload field until the length is known
            frame_q.payload[15:12] <= s_axis_host_tdata[55:52];
          end
          (STORE_ADDR_W + 1)'(6):
          frame_q.old_csum <= {s_axis_host_tdata[23:16], s_axis_host_tdata[31:24]};
          default: ;
        endcase
        if (write) begin
          fill_q <= filled;
        end
        if (closes_row) begin
          pending_q.valid <= 1'b1;
          pending_q.last <= s_axis_host_tlast;
          pending_q.row <= write_row_q;
          pending_q.data <= filled;
          write_row_q <= write_row_q + 1'b1;
        end
        if (write && s_axis_host_tlast) begin
          finished_q <= finished;
        end
        if (too_long) begin
          dropping_q <= 1'b1;
          write_row_q <= frame_q.first[STORE_ADDR_W-1:2];
          pending_q.last <= 1'b0;
        end
        if (s_axis_host_tlast) begin
          beats_q <= '0;
          dropping_q <= 1'b0;
        end
      end
    end
  end

  // Rows in use; the sums are formed ahead of the late beat handshake
  assign free_rows = build_store_free ? (STORE_ROW_W + 1)'((build_store_free_words + (STORE_ADDR_W + 1)'(3)) >> 2) : '0;
  assign used_freed = used_q - free_rows;
  assign used_opened = used_freed + 1'b1;
  assign used_rewound = used_freed - (STORE_ROW_W + 1)'(beats_q[STORE_ADDR_W:2]) - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q <= '0;
    end else if (too_long) begin
      used_q <= used_rewound;
    end else if (opens_row) begin
      used_q <= used_opened;
    end else begin
      used_q <= used_freed;
    end
  end

  // Descriptor queue, filled once a frame's last row is in the RAM
  assign desc_push = pending_write && pending_q.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_q <= '0;
      desc_head_q <= '0;
      desc_tail_q <= '0;
      desc_count_q <= '0;
    end else begin
      if (desc_push) begin
        desc_q[desc_tail_q] <= finished_q;
        desc_tail_q <= desc_tail_q + 1'b1;
      end
      if (build_store_pop) begin
        desc_head_q <= desc_head_q + 1'b1;
      end
      desc_count_q <= desc_count_q + (DESC_PTR_W + 1)'(desc_push)
          - (DESC_PTR_W + 1)'(build_store_pop);
    end
  end

  assign store_build_desc_valid = desc_count_q != '0;
  assign store_build_desc = desc_q[desc_head_q];

  // Drops
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_events_drop <= 1'b0;
      store_events_drop_session <= '0;
      store_events_drop_bytes <= '0;
    end else begin
      store_events_drop <= beat && dropping_q && s_axis_host_tlast;
      if (too_long) begin
        store_events_drop_session <= frame_q.session;
        store_events_drop_bytes   <= frame_bytes;
      end
    end
  end

  assign store_host_frames = desc_count_q;
  assign store_host_words  = {used_q, 2'b00};

endmodule
