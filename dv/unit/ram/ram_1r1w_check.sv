// Random read and write traffic on one bzm_ram_1r1w shape against an array model.
module ram_1r1w_check #(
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

  logic              re;
  logic [ADDR_W-1:0] raddr;
  logic [ WIDTH-1:0] rdata;
  logic              we;
  logic [ADDR_W-1:0] waddr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] wmask;

  bzm_ram_1r1w #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
  ) u_dut (
    .i_clk  (i_clk),
    .i_re   (re),
    .i_raddr(raddr),
    .o_rdata(rdata),
    .i_we   (we),
    .i_waddr(waddr),
    .i_wdata(wdata),
    .i_wmask(wmask)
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

  function automatic logic [ADDR_W-1:0] random_addr();
    return ADDR_W'($urandom_range(DEPTH - 1));
  endfunction

  function automatic logic [WIDTH-1:0] random_mask();
    case ($urandom_range(
      3
    ))
      0: return '1;
      1: return '0;
      default: return random_bits();
    endcase
  endfunction

  task automatic check_output();
    if (expected_valid && rdata !== expected) begin
      o_errors++;
      if (o_errors <= 5) begin
        $error("%m: %0d x %0d read data %h, expected %h", DEPTH, WIDTH, rdata, expected);
      end
    end
  endtask

  // Inputs change on the falling edge, and the model steps with them.
  task automatic step();
    if (re) begin
      expected       = model[raddr];
      expected_valid = 1'b1;
      reads++;
    end
    if (we) begin
      model[waddr] = (model[waddr] & ~wmask) | (wdata & wmask);
    end
  endtask

  // STIMULUS
  initial begin
    o_done         = 1'b0;
    o_errors       = 0;
    reads          = 0;
    re             = 1'b0;
    we             = 1'b0;
    raddr          = '0;
    waddr          = '0;
    wdata          = '0;
    wmask          = '0;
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
      we    = 1'b1;
      waddr = ADDR_W'(a);
      wdata = random_bits();
      wmask = '1;
      step();
    end

    for (int n = 0; n < CYCLES; n++) begin
      @(negedge i_clk);
      check_output();
      re    = $urandom_range(99) < 60;
      we    = $urandom_range(99) < 60;
      raddr = random_addr();
      waddr = $urandom_range(3) == 0 ? raddr : random_addr();
      wdata = random_bits();
      wmask = random_mask();
      if ($urandom_range(15) == 0) begin
        raddr = ADDR_W'(DEPTH - 1);
      end
      step();
    end

    @(negedge i_clk);
    check_output();
    re = 1'b0;
    we = 1'b0;
    @(negedge i_clk);
    check_output();

    if (reads < CYCLES / 3) begin
      o_errors++;
      $error("%m: only %0d reads checked", reads);
    end
    o_done = 1'b1;
  end

endmodule
