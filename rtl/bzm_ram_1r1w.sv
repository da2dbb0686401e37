// One-read one-write RAM with a bit write mask, on flops or fakeregfile tiles.
module bzm_ram_1r1w #(
  parameter  int unsigned DEPTH  = 64,
  parameter  int unsigned WIDTH  = 64,
  localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
  input  logic              i_clk,
  input  logic              i_re,
  input  logic [ADDR_W-1:0] i_raddr,
  output logic [ WIDTH-1:0] o_rdata,
  input  logic              i_we,
  input  logic [ADDR_W-1:0] i_waddr,
  input  logic [ WIDTH-1:0] i_wdata,
  input  logic [ WIDTH-1:0] i_wmask
);

  // MACRO CHOICE
  localparam int unsigned FLOP_BITS = 4096;
  localparam int unsigned KIND_128X64 = 0;
  localparam int unsigned KIND_64X64 = 1;
  localparam int unsigned KIND_32X46 = 2;
  localparam int unsigned KINDS = 3;

  function automatic int unsigned tile_depth(input int unsigned kind);
    case (kind)
      KIND_128X64: return 128;
      KIND_64X64:  return 64;
      default:     return 32;
    endcase
  endfunction

  function automatic int unsigned tile_width(input int unsigned kind);
    case (kind)
      KIND_128X64: return 64;
      KIND_64X64:  return 64;
      default:     return 46;
    endcase
  endfunction

  // Cell areas from the macros' Liberty files, in units of 0.001 um2.
  function automatic int unsigned tile_area(input int unsigned kind);
    case (kind)
      KIND_128X64: return 275188;
      KIND_64X64:  return 229324;
      default:     return 82413;
    endcase
  endfunction

  function automatic int unsigned tiled_area(input int unsigned kind);
    int unsigned rows;
    int unsigned cols;
    rows = (DEPTH + tile_depth(kind) - 1) / tile_depth(kind);
    cols = (WIDTH + tile_width(kind) - 1) / tile_width(kind);
    return rows * cols * tile_area(kind);
  endfunction

  // Smallest total area wins, and a tie goes to the larger macro.
  function automatic int unsigned best_kind();
    int unsigned kind;
    kind = KIND_128X64;
    for (int unsigned k = 1; k < KINDS; k++) begin
      if (tiled_area(k) < tiled_area(kind)) begin
        kind = k;
      end
    end
    return kind;
  endfunction

  localparam bit USE_FLOPS = DEPTH * WIDTH <= FLOP_BITS;
  localparam int unsigned KIND = best_kind();
  localparam int unsigned TILE_DEPTH = tile_depth(KIND);
  localparam int unsigned TILE_WIDTH = tile_width(KIND);
  localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int unsigned COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int unsigned PAD_WIDTH = COLS * TILE_WIDTH;
  localparam int unsigned ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;

  if (DEPTH < 2) begin : g_bad_depth
    $error("bzm_ram_1r1w: DEPTH must be at least 2");
  end

  if (USE_FLOPS) begin : g_flops

    // FLOP ARRAY
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_we) begin
        mem_r[i_waddr] <= (mem_r[i_waddr] & ~i_wmask) | (i_wdata & i_wmask);
      end
      if (i_re) begin
        rdata_r <= mem_r[i_raddr];
      end
    end

    assign o_rdata = rdata_r;

  end else begin : g_tiles

    // TILE SELECT
    logic [      ROW_W-1:0] read_row;
    logic [      ROW_W-1:0] write_row;
    logic [TILE_ADDR_W-1:0] read_index;
    logic [TILE_ADDR_W-1:0] write_index;
    logic [  PAD_WIDTH-1:0] wdata_pad;
    logic [  PAD_WIDTH-1:0] wmask_pad;
    logic [  PAD_WIDTH-1:0] rdata_row      [ROWS];
    logic [  PAD_WIDTH-1:0] rdata_selected;
    logic [       ROWS-1:0] ren_row;
    logic [       ROWS-1:0] wen_row;

    assign read_row    = ROW_W'(32'(i_raddr) >> TILE_ADDR_W);
    assign write_row   = ROW_W'(32'(i_waddr) >> TILE_ADDR_W);
    assign read_index  = TILE_ADDR_W'(i_raddr);
    assign write_index = TILE_ADDR_W'(i_waddr);
    assign wdata_pad   = PAD_WIDTH'(i_wdata);
    assign wmask_pad   = PAD_WIDTH'(i_wmask);

    // TILES
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      assign ren_row[row] = i_re && read_row == ROW_W'(row);
      assign wen_row[row] = i_we && write_row == ROW_W'(row);

      for (genvar col = 0; col < COLS; col++) begin : g_col
        localparam int unsigned LSB = col * TILE_WIDTH;

        if (KIND == KIND_128X64) begin : g_128x64
          fakeregfile_128x64 u_macro (
            .rclk     (i_clk),
            .wclk     (i_clk),
            .ren_in   (ren_row[row]),
            .wen_in   (wen_row[row]),
            .raddr_in (read_index),
            .waddr_in (write_index),
            .wdata_in (wdata_pad[LSB+:TILE_WIDTH]),
            .wmask_in (wmask_pad[LSB+:TILE_WIDTH]),
            .rdata_out(rdata_row[row][LSB+:TILE_WIDTH])
          );
        end else if (KIND == KIND_64X64) begin : g_64x64
          fakeregfile_64x64 u_macro (
            .rclk     (i_clk),
            .wclk     (i_clk),
            .ren_in   (ren_row[row]),
            .wen_in   (wen_row[row]),
            .raddr_in (read_index),
            .waddr_in (write_index),
            .wdata_in (wdata_pad[LSB+:TILE_WIDTH]),
            .wmask_in (wmask_pad[LSB+:TILE_WIDTH]),
            .rdata_out(rdata_row[row][LSB+:TILE_WIDTH])
          );
        end else if (KIND == KIND_32X46) begin : g_32x46
          fakeregfile_32x46 u_macro (
            .rclk     (i_clk),
            .wclk     (i_clk),
            .ren_in   (ren_row[row]),
            .wen_in   (wen_row[row]),
            .raddr_in (read_index),
            .waddr_in (write_index),
            .wdata_in (wdata_pad[LSB+:TILE_WIDTH]),
            .wmask_in (wmask_pad[LSB+:TILE_WIDTH]),
            .rdata_out(rdata_row[row][LSB+:TILE_WIDTH])
          );
        end
      end
    end

    // OUTPUT MUX
    if (ROWS > 1) begin : g_mux
      logic [ROW_W-1:0] read_row_r;

      // The select only moves on a read, so the data holds until the next one.
      always_ff @(posedge i_clk) begin
        if (i_re) begin
          read_row_r <= read_row;
        end
      end

      assign rdata_selected = rdata_row[read_row_r];
    end else begin : g_single
      assign rdata_selected = rdata_row[0];
    end

    assign o_rdata = rdata_selected[WIDTH-1:0];

    // Pad columns carry nothing.
    logic unused_pad;
    assign unused_pad = ^rdata_selected;

  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_raddr_known :
  assert property (@(posedge i_clk) i_re |-> !$isunknown(i_raddr))
  else $error("bzm_ram_1r1w: unknown read address");

  a_waddr_known :
  assert property (@(posedge i_clk) i_we |-> !$isunknown(i_waddr))
  else $error("bzm_ram_1r1w: unknown write address");

  a_raddr_range :
  assert property (@(posedge i_clk) i_re |-> 32'(i_raddr) < DEPTH)
  else $error("bzm_ram_1r1w: read address %0d beyond depth %0d", i_raddr, DEPTH);

  a_waddr_range :
  assert property (@(posedge i_clk) i_we |-> 32'(i_waddr) < DEPTH)
  else $error("bzm_ram_1r1w: write address %0d beyond depth %0d", i_waddr, DEPTH);
`endif

endmodule
