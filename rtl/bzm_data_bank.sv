// One bank of the data array, a macro per way with registered outputs and a pending merge write.
module bzm_data_bank
  import bzm_pkg::*;
#(
  parameter  int unsigned PROBES    = 3,
  localparam int unsigned LINE_ID_W = SET_W + WAY_W
) (
  input  logic                                   i_clk,
  input  logic                                   i_rst_n,
  input  logic                                   i_acc_valid,
  input  logic                                   i_acc_write,
  input  logic                                   i_acc_rmw,
  input  logic [       SET_W-1:0]                i_acc_set,
  input  logic [       WAY_W-1:0]                i_acc_way,
  input  logic [ SECTOR_BITS-1:0]                i_acc_wdata,
  input  logic [SECTOR_BYTES-1:0]                i_acc_take,
  input  logic [      PROBES-1:0][LINE_ID_W-1:0] i_probe,
  output logic [      PROBES-1:0]                o_probe_block,
  output logic                                   o_avail,
  output logic [ SECTOR_BITS-1:0]                o_rdata
);

  // MACRO PORT
  logic                    drain;
  logic [        WAYS-1:0] macro_ce;
  logic                    macro_we;
  logic [       SET_W-1:0] macro_addr;
  logic [ SECTOR_BITS-1:0] macro_wdata;
  logic [ SECTOR_BITS-1:0] macro_rdata [WAYS];

  // READ AND MERGE STAGES
  logic                    s1_read_r;
  logic                    s1_rmw_r;
  logic [       SET_W-1:0] s1_set_r;
  logic [       WAY_W-1:0] s1_way_r;
  logic [ SECTOR_BITS-1:0] s1_wdata_r;
  logic [SECTOR_BYTES-1:0] s1_take_r;
  logic                    s2_rmw_r;
  logic [       SET_W-1:0] s2_set_r;
  logic [       WAY_W-1:0] s2_way_r;
  logic [ SECTOR_BITS-1:0] s2_wdata_r;
  logic [SECTOR_BYTES-1:0] s2_take_r;
  logic [ SECTOR_BITS-1:0] way_q_r     [WAYS];
  logic [ SECTOR_BITS-1:0] merged;

  // PENDING WRITE
  logic                    pw_valid_r;
  logic [       SET_W-1:0] pw_set_r;
  logic [       WAY_W-1:0] pw_way_r;
  logic [ SECTOR_BITS-1:0] pw_data_r;

  // ACCESS SELECT
  // A merge result waits in the pending write until the bank has an idle cycle.
  assign drain       = pw_valid_r && !i_acc_valid;
  assign macro_we    = i_acc_valid ? i_acc_write : 1'b1;
  assign macro_addr  = i_acc_valid ? i_acc_set : pw_set_r;
  assign macro_wdata = i_acc_valid ? i_acc_wdata : pw_data_r;

  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      macro_ce[w] = (i_acc_valid && i_acc_way == WAY_W'(w)) || (drain && pw_way_r == WAY_W'(w));
    end
  end

  // MACROS
  for (genvar w = 0; w < WAYS; w++) begin : g_way
    bzm_ram_1p #(
      .DEPTH(SETS),
      .WIDTH(SECTOR_BITS)
    ) u_ram (
      .i_clk  (i_clk),
      .i_ce   (macro_ce[w]),
      .i_we   (macro_we),
      .i_addr (macro_addr),
      .i_wdata(macro_wdata),
      .o_rdata(macro_rdata[w])
    );
  end

  // STAGE CONTROL
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_read_r  <= 1'b0;
      s1_rmw_r   <= 1'b0;
      s2_rmw_r   <= 1'b0;
      pw_valid_r <= 1'b0;
    end else begin
      s1_read_r  <= i_acc_valid && !i_acc_write;
      s1_rmw_r   <= i_acc_valid && i_acc_rmw;
      s2_rmw_r   <= s1_rmw_r;
      pw_valid_r <= s2_rmw_r || (pw_valid_r && !drain);
    end
  end

  // STAGE DATA
  always_ff @(posedge i_clk) begin
    if (i_acc_valid && !i_acc_write) begin
      s1_set_r <= i_acc_set;
      s1_way_r <= i_acc_way;
    end
    if (i_acc_valid && i_acc_rmw) begin
      s1_wdata_r <= i_acc_wdata;
      s1_take_r  <= i_acc_take;
    end
    if (s1_read_r) begin
      s2_set_r <= s1_set_r;
      s2_way_r <= s1_way_r;
    end
    if (s1_rmw_r) begin
      s2_wdata_r <= s1_wdata_r;
      s2_take_r  <= s1_take_r;
    end
    if (s2_rmw_r) begin
      pw_set_r  <= s2_set_r;
      pw_way_r  <= s2_way_r;
      pw_data_r <= merged;
    end
  end

  // MACRO OUTPUT REGISTERS
  for (genvar w = 0; w < WAYS; w++) begin : g_out
    always_ff @(posedge i_clk) begin
      if (s1_read_r && s1_way_r == WAY_W'(w)) begin
        way_q_r[w] <= macro_rdata[w];
      end
    end
  end

  assign o_rdata = way_q_r[s2_way_r];

  // BYTE MERGE
  always_comb begin
    for (int b = 0; b < SECTOR_BYTES; b++) begin
      merged[b*8+:8] = s2_take_r[b] ? s2_wdata_r[b*8+:8] : o_rdata[b*8+:8];
    end
  end

  // HAZARDS
  // A pending merge must be written before its line is touched again, and the
  // bank drains the pending write whenever a new merge result would replace it.
  assign o_avail = !(pw_valid_r && s2_rmw_r);

  always_comb begin
    for (int p = 0; p < PROBES; p++) begin
      o_probe_block[p] = (s1_rmw_r && {s1_set_r, s1_way_r} == i_probe[p])
                      || (s2_rmw_r && {s2_set_r, s2_way_r} == i_probe[p])
                      || (pw_valid_r && {pw_set_r, pw_way_r} == i_probe[p]);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(macro_ce))
  else $error("bzm_data_bank: more than one way accessed");
  a_access_avail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_acc_valid |-> o_avail)
  else $error("bzm_data_bank: access while the pending write must drain");
  a_access_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_acc_valid |-> !(i_acc_write && i_acc_rmw))
  else $error("bzm_data_bank: access is both a write and a merge");
  a_access_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_acc_valid |-> !$isunknown(
    {i_acc_write, i_acc_rmw, i_acc_set, i_acc_way}
  ))
  else $error("bzm_data_bank: unknown access control");
  a_access_hazard :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_acc_valid |-> !((s1_rmw_r && {s1_set_r, s1_way_r} == {i_acc_set, i_acc_way})
                   || (s2_rmw_r && {s2_set_r, s2_way_r} == {i_acc_set, i_acc_way})
                   || (pw_valid_r && {pw_set_r, pw_way_r} == {i_acc_set, i_acc_way})))
  else $error("bzm_data_bank: access to a line with a merge in flight");
  a_pending_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s2_rmw_r |-> !(pw_valid_r && !drain))
  else $error("bzm_data_bank: pending write overwritten");
`endif

endmodule
