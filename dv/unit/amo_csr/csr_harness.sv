// Harness around bzm_amo_csr with the events and regions split into plain ports.
module amo_csr_harness
  import bzm_amo_pkg::*;
(
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  logic                                      i_psel,
    input  logic                                      i_penable,
    input  logic                                      i_pwrite,
    input  logic [                    APB_ADDR_W-1:0] i_paddr,
    input  logic [                    APB_DATA_W-1:0] i_pwdata,
    output logic [                    APB_DATA_W-1:0] o_prdata,
    output logic                                      o_pready,
    output logic                                      o_pslverr,
    output logic                                      o_irq,
    output logic                                      o_enable,
    output logic [                               1:0] o_default_policy,
    output logic [              bzm_pkg::REGIONS-1:0] o_region_enable,
    output logic [                               1:0] o_region_policy [bzm_pkg::REGIONS],
    output logic [ADDR_W-bzm_pkg::REGION_GRAIN_W-1:0] o_region_base   [bzm_pkg::REGIONS],
    output logic [ADDR_W-bzm_pkg::REGION_GRAIN_W-1:0] o_region_limit  [bzm_pkg::REGIONS],
    output logic [                         AGE_W-1:0] o_age_limit,
    output logic                                      o_leave_wb,
    output logic                                      o_region_change,
    input  logic                                      i_flush_busy,
    input  logic                                      i_local_atomic,
    input  logic                                      i_far_atomic,
    input  logic                                      i_reduce,
    input  logic                                      i_buf_hit,
    input  logic                                      i_buf_miss,
    input  logic                                      i_hold_cycle,
    input  logic [                     FAR_CNT_W-1:0] i_far_pending,
    input  logic                                      i_refused,
    input  logic                                      i_fetch_error,
    input  logic [                     FAR_ERR_W-1:0] i_far_error,
    input  logic                                      i_release_error,
    input  logic                                      i_drop_error
);

  amo_events_t                             events;
  bzm_pkg::region_t [bzm_pkg::REGIONS-1:0] regions;
  bzm_pkg::policy_e                        default_policy;

  always_comb begin
    events               = '0;
    events.local_atomic  = i_local_atomic;
    events.far_atomic    = i_far_atomic;
    events.reduce        = i_reduce;
    events.buf_hit       = i_buf_hit;
    events.buf_miss      = i_buf_miss;
    events.hold_cycle    = i_hold_cycle;
    events.far_pending   = i_far_pending;
    events.refused       = i_refused;
    events.fetch_error   = i_fetch_error;
    events.far_error     = i_far_error;
    events.release_error = i_release_error;
    events.drop_error    = i_drop_error;
  end

  bzm_amo_csr u_csr (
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
      .o_enable        (o_enable),
      .o_default_policy(default_policy),
      .o_regions       (regions),
      .o_age_limit     (o_age_limit),
      .o_leave_wb      (o_leave_wb),
      .o_region_change (o_region_change),
      .i_flush_busy    (i_flush_busy),
      .i_events        (events)
  );

  for (genvar r = 0; r < bzm_pkg::REGIONS; r++) begin : g_region
    assign o_region_enable[r] = regions[r].enable;
    assign o_region_policy[r] = regions[r].policy;
    assign o_region_base[r]   = regions[r].base;
    assign o_region_limit[r]  = regions[r].limit;
  end

  assign o_default_policy = default_policy;

endmodule
