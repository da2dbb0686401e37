// RAM wrapper testbench: every shape the slice uses, plus the flop and tiling corners.
module tb;

  localparam int unsigned WATCHDOG_CYCLES = 20000;

  // ONE-PORT SHAPES: flops, the flop limit, the data array macro, and 2 x 2 tiles
  localparam int unsigned SHAPES_1P = 4;
  localparam int unsigned DEPTH_1P[SHAPES_1P] = '{16, 64, 256, 512};
  localparam int unsigned WIDTH_1P[SHAPES_1P] = '{64, 64, 256, 512};
  localparam int unsigned TILES_1P[SHAPES_1P] = '{0, 0, 1, 4};  // 0 means flops

  // ONE-READ ONE-WRITE SHAPES
  // flops and the flop limit; tag array at 63 and 64 bits; target table; write data buffer;
  // write-target masks; write buffer data with strobes; fill buffer at 128 and 16 lines;
  // then a 32x46 choice, depths that are not a power of two and a depth below the tile's
  localparam int unsigned SHAPES_1R1W = 14;
  localparam int unsigned DEPTH_1R1W[SHAPES_1R1W] = '{
    32,
    64,
    256,
    256,
    512,
    64,
    128,
    64,
    512,
    64,
    32,
    48,
    96,
    200
  };
  localparam int unsigned WIDTH_1R1W[SHAPES_1R1W] = '{
    32,
    64,
    63,
    64,
    25,
    576,
    128,
    288,
    256,
    256,
    200,
    128,
    64,
    100
  };
  localparam int unsigned TILES_1R1W[SHAPES_1R1W] = '{0, 0, 2, 2, 4, 9, 2, 5, 16, 4, 5, 2, 1, 4};

  localparam int unsigned CHECKS = SHAPES_1P + SHAPES_1R1W;

  logic              clk;
  logic [CHECKS-1:0] done;
  int                errors[CHECKS];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  for (genvar i = 0; i < SHAPES_1P; i++) begin : g_1p
    ram_1p_check #(
      .DEPTH       (DEPTH_1P[i]),
      .WIDTH       (WIDTH_1P[i]),
      .EXPECT_FLOPS(TILES_1P[i] == 0),
      .EXPECT_TILES(TILES_1P[i])
    ) u_check (
      .i_clk   (clk),
      .o_done  (done[i]),
      .o_errors(errors[i])
    );
  end

  for (genvar i = 0; i < SHAPES_1R1W; i++) begin : g_1r1w
    ram_1r1w_check #(
      .DEPTH       (DEPTH_1R1W[i]),
      .WIDTH       (WIDTH_1R1W[i]),
      .EXPECT_FLOPS(TILES_1R1W[i] == 0),
      .EXPECT_TILES(TILES_1R1W[i])
    ) u_check (
      .i_clk   (clk),
      .o_done  (done[SHAPES_1P+i]),
      .o_errors(errors[SHAPES_1P+i])
    );
  end

  // RESULT
  initial begin
    int passed;
    int failed;
    for (int n = 0; n < WATCHDOG_CYCLES && done !== '1; n++) begin
      @(posedge clk);
    end
    if (done !== '1) begin
      $fatal(1, "watchdog: shapes still running after %0d cycles (done %b)", WATCHDOG_CYCLES, done);
    end
    passed = 0;
    failed = 0;
    for (int i = 0; i < CHECKS; i++) begin
      if (errors[i] == 0) begin
        passed++;
      end else begin
        failed++;
      end
    end
    $display("ram: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "ram: %0d shapes failed", failed);
    end
    $finish;
  end

endmodule
