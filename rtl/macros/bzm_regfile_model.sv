// Behaviour shared by the simulation models of the ASAP7 fakeregfile macros.
module bzm_regfile_model #(
  parameter  int unsigned DEPTH  = 128,
  parameter  int unsigned WIDTH  = 64,
  localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
  input  logic              rclk,
  input  logic              wclk,
  input  logic              ren_in,
  input  logic              wen_in,
  input  logic [ADDR_W-1:0] raddr_in,
  input  logic [ADDR_W-1:0] waddr_in,
  input  logic [ WIDTH-1:0] wdata_in,
  input  logic [ WIDTH-1:0] wmask_in,
  output logic [ WIDTH-1:0] rdata_out
);

  logic [WIDTH-1:0] mem[DEPTH];

  // WRITE PORT
  // Bits under a set mask bit are written. An unknown enable turns those bits to X,
  // and an unknown address with a possible write corrupts every word.
  always_ff @(posedge wclk) begin
    if (wen_in !== 1'b0) begin
      if ($isunknown(waddr_in)) begin
        for (int i = 0; i < DEPTH; i++) begin
          mem[i] <= 'x;
        end
      end else if (wen_in === 1'b1) begin
        mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
      end else begin
        mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | ({WIDTH{1'bx}} & wmask_in);
      end
    end
  end

  // READ PORT
  // A read of the word being written in the same cycle returns the old contents.
  // A cycle without a read leaves rdata_out as it was.
  always_ff @(posedge rclk) begin
    if (ren_in !== 1'b0) begin
      if (ren_in === 1'b1 && !$isunknown(raddr_in)) begin
        rdata_out <= mem[raddr_in];
      end else begin
        rdata_out <= 'x;
      end
    end
  end

endmodule
