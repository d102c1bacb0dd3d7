// Two-port RAM built from ASAP7 fakeregfile macros, for synthesis with
// TBT_SYNTH_MACROS. The fakeram7 macros have a single port, so we use the
// fakeregfile macros, which have a read and a write port, and tile the one
// with the least area in rows (upper address bits) and columns (data slices).
module tbt_ram_1r1w_tiles #(
    parameter  int unsigned DEPTH  = 1024,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata,
    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata
);

  // Macro table
  localparam int unsigned NUM_KINDS = 3;
  localparam int unsigned KIND_32X46 = 0;
  localparam int unsigned KIND_64X64 = 1;
  localparam int unsigned KIND_128X64 = 2;

  function automatic int unsigned kind_depth(input int unsigned kind);
    case (kind)
      KIND_32X46: return 32;
      KIND_64X64: return 64;
      default: return 128;
    endcase
  endfunction

  function automatic int unsigned kind_width(input int unsigned kind);
    case (kind)
      KIND_32X46: return 46;
      default: return 64;
    endcase
  endfunction

  // Outline from the LEF in units of 10 nm, 2 um halo included
  function automatic longint unsigned kind_area(input int unsigned kind);
    case (kind)
      KIND_32X46: return longint'(608 + 400) * (1680 + 400);
      KIND_64X64: return longint'(836 + 400) * (2800 + 400);
      default: return longint'(836 + 400) * (3360 + 400);
    endcase
  endfunction

  function automatic int unsigned tile_count(input int unsigned kind);
    int unsigned rows = (DEPTH + kind_depth(kind) - 1) / kind_depth(kind);
    int unsigned cols = (WIDTH + kind_width(kind) - 1) / kind_width(kind);
    return rows * cols;
  endfunction

  // Every macro also costs 500 um2 in this sum, so that a few large macros win
  // over many small ones of about the same area.
  function automatic int unsigned best_kind();
    longint unsigned best_cost = '1;
    int unsigned     best = KIND_128X64;
    for (int unsigned kind = 0; kind < NUM_KINDS; kind++) begin
      longint unsigned cost = longint'(tile_count(kind)) * (kind_area(kind) + 64'd5_000_000);
      if (cost < best_cost) begin
        best_cost = cost;
        best = kind;
      end
    end
    return best;
  endfunction

  localparam int unsigned KIND = best_kind();
  localparam int unsigned TILE_DEPTH = kind_depth(KIND);
  localparam int unsigned TILE_WIDTH = kind_width(KIND);
  localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int unsigned COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned ROW_SLOTS = 2 ** ROW_W;
  localparam int unsigned PAD_WIDTH = COLS * TILE_WIDTH;

  // Address split
  logic [TILE_ADDR_W-1:0] tile_waddr;
  logic [TILE_ADDR_W-1:0] tile_raddr;
  logic [      ROW_W-1:0] write_row;
  logic [      ROW_W-1:0] read_row;

  if (ROWS > 1) begin : g_row_addr
    assign tile_waddr = waddr[TILE_ADDR_W-1:0];
    assign tile_raddr = raddr[TILE_ADDR_W-1:0];
    assign write_row  = waddr[ADDR_W-1:TILE_ADDR_W];
    assign read_row   = raddr[ADDR_W-1:TILE_ADDR_W];
  end else begin : g_one_row
    assign tile_waddr = TILE_ADDR_W'(waddr);
    assign tile_raddr = TILE_ADDR_W'(raddr);
    assign write_row  = '0;
    assign read_row   = '0;
  end

  logic [PAD_WIDTH-1:0] wdata_pad;

  assign wdata_pad = PAD_WIDTH'(wdata);

  // Tiles
  logic [ROW_SLOTS-1:0][PAD_WIDTH-1:0] row_rdata;

  for (genvar r = 0; r < ROW_SLOTS; r++) begin : g_row
    if (r < ROWS) begin : g_used
      logic tile_write;
      logic tile_read;

      assign tile_write = we && (write_row == ROW_W'(r));
      assign tile_read  = re && (read_row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        logic [TILE_WIDTH-1:0] tile_wdata;
        logic [TILE_WIDTH-1:0] tile_rdata;

        assign tile_wdata = wdata_pad[c*TILE_WIDTH+:TILE_WIDTH];
        assign row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH] = tile_rdata;

        case (KIND)
          KIND_32X46: begin : g_32x46
            fakeregfile_32x46 u_macro (
                .wclk     (clk),
                .wen_in   (tile_write),
                .waddr_in (tile_waddr),
                .wdata_in (tile_wdata),
                .wmask_in ('1),
                .rclk     (clk),
                .ren_in   (tile_read),
                .raddr_in (tile_raddr),
                .rdata_out(tile_rdata)
            );
          end
          KIND_64X64: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .wclk     (clk),
                .wen_in   (tile_write),
                .waddr_in (tile_waddr),
                .wdata_in (tile_wdata),
                .wmask_in ('1),
                .rclk     (clk),
                .ren_in   (tile_read),
                .raddr_in (tile_raddr),
                .rdata_out(tile_rdata)
            );
          end
          default:
          begin : g_128x64
            fakeregfile_128x64 u_macro (
                .wclk     (clk),
                .wen_in   (tile_write),
                .waddr_in (tile_waddr),
                .wdata_in (tile_wdata),
                .wmask_in ('1),
                .rclk     (clk),
                .ren_in   (tile_read),
                .raddr_in (tile_raddr),
                .rdata_out(tile_rdata)
            );
          end
        endcase
      end
    end else begin : g_unused
      assign row_rdata[r] = '0;
    end
  end

  // Read row select
  if (ROWS > 1) begin : g_row_select
    logic [ROW_W-1:0] read_row_q;

    always_ff @(posedge clk) begin
      if (re) begin
        read_row_q <= read_row;
      end
    end

    assign rdata = row_rdata[read_row_q][WIDTH-1:0];
  end else begin : g_single_row
    assign rdata = row_rdata[0][WIDTH-1:0];
  end

endmodule
