// First-in first-out queue with valid/ready on both sides, holding DEPTH words
// in flops or, with USE_RAM, in a tbt_ram_1r1w. The RAM form reads ahead into a
// two-entry output buffer, so pop_data always comes from a flop and a word can
// be popped every cycle. A push into an empty queue can be popped in the next
// cycle in both forms, because the RAM form then bypasses the RAM.
module tbt_fifo #(
    parameter  int unsigned DEPTH   = 4,
    parameter  int unsigned WIDTH   = 32,
    parameter  bit          USE_RAM = 1'b0,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               push_valid,
    output logic               push_ready,
    input  logic [  WIDTH-1:0] push_data,
    output logic               pop_valid,
    input  logic               pop_ready,
    output logic [  WIDTH-1:0] pop_data,
    output logic [COUNT_W-1:0] count
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic               push_fire;
  logic               pop_fire;
  logic [COUNT_W-1:0] count_next;
  logic               not_full_q;

  assign push_fire  = push_valid && push_ready;
  assign pop_fire   = pop_valid && pop_ready;
  assign count_next = count + COUNT_W'(push_fire) - COUNT_W'(pop_fire);

  // Occupancy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else if (push_fire != pop_fire) begin
      count <= count_next;
    end
  end

  // push_ready comes from a flop, so it stays low in reset and in the first cycle after it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      not_full_q <= 1'b0;
    end else begin
      not_full_q <= count_next != COUNT_W'(DEPTH);
    end
  end

  assign push_ready = not_full_q;

  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  if (!USE_RAM) begin : g_flops

    // Rounded up to a power of two so that no read passes the end
    localparam int unsigned ROWS = 2 ** PTR_W;

    logic [WIDTH-1:0] slots       [ROWS];
    logic [PTR_W-1:0] write_ptr;
    logic [PTR_W-1:0] read_ptr;
    logic             not_empty_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_ptr <= '0;
      end else if (push_fire) begin
        write_ptr <= next_ptr(write_ptr);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_ptr <= '0;
      end else if (pop_fire) begin
        read_ptr <= next_ptr(read_ptr);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        not_empty_q <= 1'b0;
      end else begin
        not_empty_q <= count_next != '0;
      end
    end

    always_ff @(posedge clk) begin
      if (push_fire) begin
        slots[write_ptr] <= push_data;
      end
    end

    assign pop_valid = not_empty_q;
    assign pop_data  = slots[read_ptr];

  end else begin : g_ram

    // RAM side
    logic [  PTR_W-1:0] ram_write_ptr;
    logic [  PTR_W-1:0] ram_read_ptr;
    logic [COUNT_W-1:0] ram_count;
    logic               ram_write;
    logic               ram_read;
    logic [  WIDTH-1:0] ram_rdata;
    logic               read_pending;

    // Output buffer
    logic [  WIDTH-1:0] out_slots     [2];
    logic               out_head;
    logic [        1:0] out_count;
    logic [        1:0] out_kept;
    logic               out_write;
    logic               bypass;

    // A push skips the RAM only when nothing older is stored or in flight
    assign out_kept = out_count - 2'(pop_fire);
    assign bypass = push_fire && ram_count == '0 && !read_pending && out_kept != 2'd2;
    assign ram_write = push_fire && !bypass;

    // A read is issued only when its word is sure to find room next cycle
    assign ram_read = ram_count != '0 && (out_kept + 2'(read_pending)) <= 2'd1;

    assign out_write = read_pending || bypass;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ram_write_ptr <= '0;
      end else if (ram_write) begin
        ram_write_ptr <= next_ptr(ram_write_ptr);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ram_read_ptr <= '0;
      end else if (ram_read) begin
        ram_read_ptr <= next_ptr(ram_read_ptr);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ram_count <= '0;
      end else if (ram_write != ram_read) begin
        ram_count <= ram_write ? ram_count + 1'b1 : ram_count - 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_pending <= 1'b0;
      end else begin
        read_pending <= ram_read;
      end
    end

    tbt_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk  (clk),
        .we   (ram_write),
        .waddr(ram_write_ptr),
        .wdata(push_data),
        .re   (ram_read),
        .raddr(ram_read_ptr),
        .rdata(ram_rdata)
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        out_head <= 1'b0;
      end else if (pop_fire) begin
        out_head <= !out_head;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        out_count <= '0;
      end else if (out_write || pop_fire) begin
        out_count <= out_kept + 2'(out_write);
      end
    end

    // With two words kept a write lands only beside a pop, in the slot being freed
    always_ff @(posedge clk) begin
      if (out_write) begin
        out_slots[out_head^out_count[0]] <= read_pending ? ram_rdata : push_data;
      end
    end

    assign pop_valid = out_count != '0;
    assign pop_data  = out_slots[out_head];

  end

endmodule
