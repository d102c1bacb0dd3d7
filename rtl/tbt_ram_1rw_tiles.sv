// Single-port RAM built from ASAP7 fakeram7 macros, for synthesis with
// TBT_SYNTH_MACROS. We pick the macro that covers DEPTH x WIDTH with the least
// area and tile it in rows (upper address bits) and columns (data slices). The
// row of a read is registered to select the row's read data in the next cycle.
module tbt_ram_1rw_tiles #(
    parameter  int unsigned DEPTH  = 1024,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  // Macro table
  localparam int unsigned NUM_KINDS = 9;
  localparam int unsigned KIND_64X21 = 0;
  localparam int unsigned KIND_64X25 = 1;
  localparam int unsigned KIND_64X28 = 2;
  localparam int unsigned KIND_64X256 = 3;
  localparam int unsigned KIND_128X64 = 4;
  localparam int unsigned KIND_256X32 = 5;
  localparam int unsigned KIND_256X34 = 6;
  localparam int unsigned KIND_256X256 = 7;
  localparam int unsigned KIND_2048X39 = 8;

  function automatic int unsigned kind_depth(input int unsigned kind);
    case (kind)
      KIND_128X64: return 128;
      KIND_256X32, KIND_256X34, KIND_256X256: return 256;
      KIND_2048X39: return 2048;
      default: return 64;
    endcase
  endfunction

  function automatic int unsigned kind_width(input int unsigned kind);
    case (kind)
      KIND_64X21: return 21;
      KIND_64X25: return 25;
      KIND_64X28: return 28;
      KIND_256X32: return 32;
      KIND_256X34: return 34;
      KIND_2048X39: return 39;
      KIND_128X64: return 64;
      default: return 256;
    endcase
  endfunction

  // Outline from the LEF in units of 10 nm, 2 um halo included
  function automatic longint unsigned kind_area(input int unsigned kind);
    case (kind)
      KIND_64X21: return longint'(551 + 400) * (1120 + 400);
      KIND_64X25: return longint'(1311 + 400) * (600 + 400);
      KIND_64X28: return longint'(1463 + 400) * (600 + 400);
      KIND_64X256: return longint'(3325 + 400) * (4680 + 400);
      KIND_128X64: return longint'(1672 + 400) * (2160 + 400);
      KIND_256X32: return longint'(836 + 400) * (4200 + 400);
      KIND_256X34: return longint'(893 + 400) * (4200 + 400);
      KIND_256X256: return longint'(3325 + 400) * (8400 + 400);
      default: return longint'(2033 + 400) * (16660 + 400);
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
    int unsigned     best = KIND_256X256;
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
  logic [TILE_ADDR_W-1:0] tile_addr;
  logic [      ROW_W-1:0] row;

  if (ROWS > 1) begin : g_row_addr
    assign tile_addr = addr[TILE_ADDR_W-1:0];
    assign row = addr[ADDR_W-1:TILE_ADDR_W];
  end else begin : g_one_row
    assign tile_addr = TILE_ADDR_W'(addr);
    assign row = '0;
  end

  logic [PAD_WIDTH-1:0] wdata_pad;

  assign wdata_pad = PAD_WIDTH'(wdata);

  // Tiles
  logic [ROW_SLOTS-1:0][PAD_WIDTH-1:0] row_rdata;

  for (genvar r = 0; r < ROW_SLOTS; r++) begin : g_row
    if (r < ROWS) begin : g_used
      logic tile_enable;

      assign tile_enable = en && (row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        logic [TILE_WIDTH-1:0] tile_wdata;
        logic [TILE_WIDTH-1:0] tile_rdata;

        assign tile_wdata = wdata_pad[c*TILE_WIDTH+:TILE_WIDTH];
        assign row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH] = tile_rdata;

        case (KIND)
          KIND_64X21: begin : g_64x21
            fakeram7_64x21 u_macro (
                .clk    (clk),
                .ce_in  (tile_enable),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          KIND_64X25: begin : g_64x25
            fakeram7_64x25 u_macro (
                .clk    (clk),
                .ce_in  (tile_enable),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          KIND_64X28: begin : g_64x28
            fakeram7_64x28 u_macro (
                .clk    (clk),
                .ce_in  (tile_enable),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          KIND_64X256: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (tile_enable),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          KIND_128X64: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (tile_enable),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          KIND_256X32: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (tile_enable),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          KIND_256X34: begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk),
                .ce_in  (tile_enable),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          KIND_256X256: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (tile_enable),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          default:
          begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (tile_enable),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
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
      if (en && !we) begin
        read_row_q <= row;
      end
    end

    assign rdata = row_rdata[read_row_q][WIDTH-1:0];
  end else begin : g_single_row
    assign rdata = row_rdata[0][WIDTH-1:0];
  end

endmodule
