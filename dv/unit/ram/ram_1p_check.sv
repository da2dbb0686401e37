// Random traffic on one bzm_ram_1p shape against an array model.
module ram_1p_check #(
  parameter int unsigned DEPTH = 64,
  parameter int unsigned WIDTH = 64,
  parameter int unsigned CYCLES = 2000,
  parameter bit EXPECT_FLOPS = 1'b0,
  parameter int unsigned EXPECT_TILES = 0
) (
  input  logic i_clk,
  output logic o_done,
  output int   o_errors
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);

  logic              ce;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;

  bzm_ram_1p #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
  ) u_dut (
    .i_clk  (i_clk),
    .i_ce   (ce),
    .i_we   (we),
    .i_addr (addr),
    .i_wdata(wdata),
    .o_rdata(rdata)
  );

  // MODEL
  logic [WIDTH-1:0] model          [DEPTH];
  logic [WIDTH-1:0] expected;
  bit               expected_valid;
  int               reads;

  function automatic logic [WIDTH-1:0] random_bits();
    logic [WIDTH-1:0] bits;
    logic [     31:0] word;
    word = '0;
    for (int i = 0; i < WIDTH; i++) begin
      if (i % 32 == 0) begin
        word = $urandom;
      end
      bits[i] = word[i%32];
    end
    return bits;
  endfunction

  task automatic check_output();
    if (expected_valid && rdata !== expected) begin
      o_errors++;
      if (o_errors <= 5) begin
        $error("%m: %0d x %0d read data %h, expected %h", DEPTH, WIDTH, rdata, expected);
      end
    end
  endtask

  task automatic step();
    if (ce && we) begin
      model[addr] = wdata;
    end
    if (ce && !we) begin
      expected       = model[addr];
      expected_valid = 1'b1;
      reads++;
    end
  endtask

  // STIMULUS
  initial begin
    o_done         = 1'b0;
    o_errors       = 0;
    reads          = 0;
    ce             = 1'b0;
    we             = 1'b0;
    addr           = '0;
    wdata          = '0;
    expected_valid = 1'b0;

    if (u_dut.USE_FLOPS != EXPECT_FLOPS
        || (!EXPECT_FLOPS && u_dut.ROWS * u_dut.COLS != EXPECT_TILES)) begin
      o_errors++;
      $error("%m: %0d x %0d mapped to flops %0d, expected flops %0d and %0d tiles", DEPTH, WIDTH,
             u_dut.USE_FLOPS, EXPECT_FLOPS, EXPECT_TILES);
    end

    // fill every word once so that no read depends on initial contents
    for (int a = 0; a < DEPTH; a++) begin
      @(negedge i_clk);
      check_output();
      ce    = 1'b1;
      we    = 1'b1;
      addr  = ADDR_W'(a);
      wdata = random_bits();
      step();
    end

    // writes between reads check that the data holds
    for (int n = 0; n < CYCLES; n++) begin
      @(negedge i_clk);
      check_output();
      ce    = $urandom_range(99) < 70;
      we    = $urandom_range(99) < 45;
      addr  = ADDR_W'($urandom_range(DEPTH - 1));
      wdata = random_bits();
      step();
    end

    @(negedge i_clk);
    check_output();
    ce = 1'b0;
    @(negedge i_clk);
    check_output();

    if (reads < CYCLES / 4) begin
      o_errors++;
      $error("%m: only %0d reads checked", reads);
    end
    o_done = 1'b1;
  end

endmodule
