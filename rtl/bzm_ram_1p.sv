// One-port RAM without write mask, on flops or fakeram7_256x256 tiles.
module bzm_ram_1p #(
  parameter  int unsigned DEPTH  = 256,
  parameter  int unsigned WIDTH  = 256,
  localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
  input  logic              i_clk,
  input  logic              i_ce,
  input  logic              i_we,
  input  logic [ADDR_W-1:0] i_addr,
  input  logic [ WIDTH-1:0] i_wdata,
  output logic [ WIDTH-1:0] o_rdata
);

  // MACRO CHOICE
  localparam int unsigned FLOP_BITS = 4096;
  localparam int unsigned TILE_DEPTH = 256;
  localparam int unsigned TILE_WIDTH = 256;
  localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam bit USE_FLOPS = DEPTH * WIDTH <= FLOP_BITS;
  localparam int unsigned ROWS = DEPTH / TILE_DEPTH;
  localparam int unsigned COLS = WIDTH / TILE_WIDTH;
  localparam int unsigned ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;

  if (DEPTH < 2) begin : g_bad_depth
    $error("bzm_ram_1p: DEPTH must be at least 2");
  end

  if (USE_FLOPS) begin : g_flops

    // FLOP ARRAY
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_ce && i_we) begin
        mem_r[i_addr] <= i_wdata;
      end
      if (i_ce && !i_we) begin
        rdata_r <= mem_r[i_addr];
      end
    end

    assign o_rdata = rdata_r;

  end else if (DEPTH % TILE_DEPTH != 0 || WIDTH % TILE_WIDTH != 0) begin : g_bad_shape
    $error("bzm_ram_1p: %0d x %0d does not tile fakeram7_256x256", DEPTH, WIDTH);

  end else begin : g_tiles

    // TILE SELECT
    logic [      ROW_W-1:0] row;
    logic [TILE_ADDR_W-1:0] index;
    logic [      WIDTH-1:0] rdata_row[ROWS];
    logic [       ROWS-1:0] ce_row;

    assign row   = ROW_W'(32'(i_addr) >> TILE_ADDR_W);
    assign index = TILE_ADDR_W'(i_addr);

    // TILES
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      assign ce_row[r] = i_ce && row == ROW_W'(r);

      for (genvar c = 0; c < COLS; c++) begin : g_col
        fakeram7_256x256 u_macro (
          .clk    (i_clk),
          .ce_in  (ce_row[r]),
          .we_in  (i_we),
          .addr_in(index),
          .wd_in  (i_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
          .rd_out (rdata_row[r][c*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end

    // OUTPUT MUX
    if (ROWS > 1) begin : g_mux
      logic [ROW_W-1:0] row_r;

      // The select only moves on a read, so the data holds until the next one.
      always_ff @(posedge i_clk) begin
        if (i_ce && !i_we) begin
          row_r <= row;
        end
      end

      assign o_rdata = rdata_row[row_r];
    end else begin : g_single
      assign o_rdata = rdata_row[0];
    end

  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_control_known :
  assert property (@(posedge i_clk) i_ce |-> !$isunknown({i_we, i_addr}))
  else $error("bzm_ram_1p: unknown write enable or address");

  a_addr_range :
  assert property (@(posedge i_clk) i_ce |-> 32'(i_addr) < DEPTH)
  else $error("bzm_ram_1p: address %0d beyond depth %0d", i_addr, DEPTH);
`endif

endmodule
