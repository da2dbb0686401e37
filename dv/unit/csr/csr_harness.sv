// Test harness around bzm_csr: events and regions by field name, and the package encodings.
module csr_harness
  import bzm_pkg::*;
(
  input  logic                             i_clk,
  input  logic                             i_rst_n,
  input  logic                             i_psel,
  input  logic                             i_penable,
  input  logic                             i_pwrite,
  input  logic [           APB_ADDR_W-1:0] i_paddr,
  input  logic [           APB_DATA_W-1:0] i_pwdata,
  output logic [           APB_DATA_W-1:0] o_prdata,
  output logic                             o_pready,
  output logic                             o_pslverr,
  output logic                             o_irq,
  output logic [              REGIONS-1:0] o_region_enable,
  output logic [                      1:0] o_region_policy    [REGIONS],
  output logic [ADDR_W-REGION_GRAIN_W-1:0] o_region_base      [REGIONS],
  output logic [ADDR_W-REGION_GRAIN_W-1:0] o_region_limit     [REGIONS],
  output logic [                      1:0] o_default_policy,
  output logic [                      1:0] o_merge_mode,
  output logic [             PERIOD_W-1:0] o_fair_period,
  output logic                             o_fwt_clear,
  input  logic                             i_merge,
  input  logic                             i_alloc,
  input  logic [              GROUP_W-1:0] i_alloc_group,
  input  logic                             i_acq_accept,
  input  logic                             i_acq_answer,
  input  logic                             i_rd_beat,
  input  logic                             i_wr_beat,
  input  logic                             i_rd_error,
  input  logic                             i_wr_error,
  input  logic                             i_poison_drop,
  input  logic                             i_fwt_full,
  input  logic [            FWT_CNT_W-1:0] i_fwt_count,
  // package encodings, compared against the register header
  output logic [                      1:0] o_enc_policy       [      4],
  output logic [                      1:0] o_enc_merge_mode   [      3],
  output logic [                      1:0] o_enc_scope        [      3],
  output logic [                      2:0] o_enc_op           [      4],
  output logic [                      1:0] o_enc_rsp          [      4],
  output logic [                     31:0] o_regions,
  output logic [                     31:0] o_groups,
  output logic [                     31:0] o_fair_period_reset
);

  events_t                   events;
  region_t     [REGIONS-1:0] regions;
  policy_e                   default_policy;
  merge_mode_e               merge_mode;

  always_comb begin
    events             = '0;
    events.merge       = i_merge;
    events.alloc       = i_alloc;
    events.alloc_group = i_alloc_group;
    events.acq_accept  = i_acq_accept;
    events.acq_answer  = i_acq_answer;
    events.rd_beat     = i_rd_beat;
    events.wr_beat     = i_wr_beat;
    events.rd_error    = i_rd_error;
    events.wr_error    = i_wr_error;
    events.poison_drop = i_poison_drop;
    events.fwt_full    = i_fwt_full;
  end

  bzm_csr u_csr (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_psel          (i_psel),
    .i_penable       (i_penable),
    .i_pwrite        (i_pwrite),
    .i_paddr         (i_paddr),
    .i_pwdata        (i_pwdata),
    .o_prdata        (o_prdata),
    .o_pready        (o_pready),
    .o_pslverr       (o_pslverr),
    .o_irq           (o_irq),
    .o_regions       (regions),
    .o_default_policy(default_policy),
    .o_merge_mode    (merge_mode),
    .o_fair_period   (o_fair_period),
    .o_fwt_clear     (o_fwt_clear),
    .i_fwt_count     (i_fwt_count),
    .i_events        (events),
    .o_region_commit (),
    .o_region_commit_index(),
    .i_clean_busy    (1'b0)
  );

  for (genvar r = 0; r < REGIONS; r++) begin : g_region
    assign o_region_enable[r] = regions[r].enable;
    assign o_region_policy[r] = regions[r].policy;
    assign o_region_base[r]   = regions[r].base;
    assign o_region_limit[r]  = regions[r].limit;
  end

  assign o_default_policy    = default_policy;
  assign o_merge_mode        = merge_mode;

  assign o_enc_policy        = '{POLICY_WB, POLICY_WT, POLICY_STREAM, POLICY_UC};
  assign o_enc_merge_mode    = '{MODE_SCOPED, MODE_CONSERVATIVE, MODE_NO_MERGE};
  assign o_enc_scope         = '{SCOPE_DIE, SCOPE_DEVICE, SCOPE_SYSTEM};
  assign o_enc_op            = '{OP_READ, OP_WRITE, OP_ACQUIRE, OP_RELEASE};
  assign o_enc_rsp           = '{RSP_READ_DATA, RSP_WRITE_ACK, RSP_ACQUIRE_ACK, RSP_RELEASE_ACK};
  assign o_regions           = REGIONS;
  assign o_groups            = GROUPS;
  assign o_fair_period_reset = FAIR_PERIOD_RESET;

endmodule
