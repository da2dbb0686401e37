// APB registers of the atomic unit: region table, control, counters and error status.
module bzm_amo_csr
  import bzm_amo_pkg::*;
(
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic                                    i_psel,
    input  logic                                    i_penable,
    input  logic                                    i_pwrite,
    input  logic             [      APB_ADDR_W-1:0] i_paddr,
    input  logic             [      APB_DATA_W-1:0] i_pwdata,
    output logic             [      APB_DATA_W-1:0] o_prdata,
    output logic                                    o_pready,
    output logic                                    o_pslverr,
    output logic                                    o_irq,
    output logic                                    o_enable,
    output bzm_pkg::policy_e                        o_default_policy,
    output bzm_pkg::region_t [bzm_pkg::REGIONS-1:0] o_regions,
    output logic             [           AGE_W-1:0] o_age_limit,
    output logic                                    o_leave_wb,
    output logic                                    o_region_change,
    input  logic                                    i_flush_busy,
    input  amo_events_t                             i_events
);

  // REGISTER MAP
  localparam logic [APB_ADDR_W-1:0] ID_OFFSET = 12'h000;
  localparam logic [APB_ADDR_W-1:0] CTRL_OFFSET = 12'h004;
  localparam logic [APB_ADDR_W-1:0] AGE_LIMIT_OFFSET = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ERR_STATUS_OFFSET = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] IRQ_ENABLE_OFFSET = 12'h010;
  localparam logic [APB_ADDR_W-1:0] CNT_CTRL_OFFSET = 12'h018;
  localparam logic [APB_ADDR_W-1:0] CNT_LOCAL_OFFSET = 12'h020;
  localparam logic [APB_ADDR_W-1:0] CNT_FAR_OFFSET = 12'h024;
  localparam logic [APB_ADDR_W-1:0] CNT_REDUCE_OFFSET = 12'h028;
  localparam logic [APB_ADDR_W-1:0] CNT_BUF_HIT_OFFSET = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] CNT_BUF_MISS_OFFSET = 12'h030;
  localparam logic [APB_ADDR_W-1:0] CNT_HOLD_OFFSET = 12'h034;
  localparam logic [APB_ADDR_W-1:0] CNT_FAR_PENDING_OFFSET = 12'h038;
  localparam logic [APB_ADDR_W-1:0] CNT_FAR_ERR_OFFSET = 12'h03C;
  localparam logic [APB_ADDR_W-1:0] CNT_REL_ERR_OFFSET = 12'h040;
  localparam logic [APB_ADDR_W-1:0] CNT_FETCH_ERR_OFFSET = 12'h044;
  localparam logic [APB_ADDR_W-1:0] CNT_REFUSED_OFFSET = 12'h048;

  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h425A_4D41;

  // ERR_STATUS bits
  localparam int unsigned ERR_BITS = 5;
  localparam int unsigned ERR_REFUSED = 0;
  localparam int unsigned ERR_FETCH = 1;
  localparam int unsigned ERR_FAR = 2;
  localparam int unsigned ERR_REL = 3;
  localparam int unsigned ERR_DROP = 4;

  // counter indices
  localparam int unsigned COUNTERS = 11;
  localparam int unsigned CNT_LOCAL = 0;
  localparam int unsigned CNT_FAR = 1;
  localparam int unsigned CNT_REDUCE = 2;
  localparam int unsigned CNT_BUF_HIT = 3;
  localparam int unsigned CNT_BUF_MISS = 4;
  localparam int unsigned CNT_HOLD = 5;
  localparam int unsigned CNT_FAR_PENDING = 6;
  localparam int unsigned CNT_FAR_ERR = 7;
  localparam int unsigned CNT_REL_ERR = 8;
  localparam int unsigned CNT_FETCH_ERR = 9;
  localparam int unsigned CNT_REFUSED = 10;

  // STATE
  logic                                          enable_r;
  bzm_pkg::policy_e                              default_policy_r;
  logic             [     AGE_W-1:0]             age_limit_r;
  logic             [  ERR_BITS-1:0]             err_status_r;
  logic             [  ERR_BITS-1:0]             irq_enable_r;
  logic             [  COUNTERS-1:0][ CNT_W-1:0] count_r;
  bzm_pkg::region_t [bzm_pkg::REGIONS-1:0]       regions;
  logic             [APB_DATA_W-1:0]             prdata_r;
  logic                                          pslverr_r;
  logic                                          pready_r;
  logic                                          leave_wb_r;
  logic                                          region_change_r;

  // ADDRESS DECODE
  logic                                          in_region_block;
  logic                                          region_mapped;
  logic             [APB_DATA_W-1:0]             region_read_value;
  logic                                          mapped;
  logic                                          writable;
  logic             [APB_DATA_W-1:0]             read_value;

  always_comb begin
    mapped     = 1'b1;
    writable   = 1'b0;
    read_value = '0;

    if (in_region_block) begin
      mapped     = region_mapped;
      writable   = region_mapped;
      read_value = region_read_value;
    end else begin
      case (i_paddr)
        ID_OFFSET:              read_value = ID_VALUE;
        CTRL_OFFSET: begin
          writable        = 1'b1;
          read_value[0]   = enable_r;
          read_value[5:4] = default_policy_r;
          // A read right after a write that leaves write-back must see the flush.
          read_value[8]   = i_flush_busy || leave_wb_r;
        end
        AGE_LIMIT_OFFSET: begin
          writable   = 1'b1;
          read_value = APB_DATA_W'(age_limit_r);
        end
        ERR_STATUS_OFFSET: begin
          writable   = 1'b1;
          read_value = APB_DATA_W'(err_status_r);
        end
        IRQ_ENABLE_OFFSET: begin
          writable   = 1'b1;
          read_value = APB_DATA_W'(irq_enable_r);
        end
        CNT_CTRL_OFFSET:        writable = 1'b1;
        CNT_LOCAL_OFFSET:       read_value = count_r[CNT_LOCAL];
        CNT_FAR_OFFSET:         read_value = count_r[CNT_FAR];
        CNT_REDUCE_OFFSET:      read_value = count_r[CNT_REDUCE];
        CNT_BUF_HIT_OFFSET:     read_value = count_r[CNT_BUF_HIT];
        CNT_BUF_MISS_OFFSET:    read_value = count_r[CNT_BUF_MISS];
        CNT_HOLD_OFFSET:        read_value = count_r[CNT_HOLD];
        CNT_FAR_PENDING_OFFSET: read_value = count_r[CNT_FAR_PENDING];
        CNT_FAR_ERR_OFFSET:     read_value = count_r[CNT_FAR_ERR];
        CNT_REL_ERR_OFFSET:     read_value = count_r[CNT_REL_ERR];
        CNT_FETCH_ERR_OFFSET:   read_value = count_r[CNT_FETCH_ERR];
        CNT_REFUSED_OFFSET:     read_value = count_r[CNT_REFUSED];
        default:                mapped = 1'b0;
      endcase
    end
  end

  // APB PHASES
  // As at the slice, reads and writes are decoded in the setup phase and registered, so
  // the access phase works from flops and the APB inputs reach no counter.
  logic setup;
  logic write_setup;

  assign setup       = i_psel && !i_penable;
  assign write_setup = setup && i_pwrite && mapped && writable;

  // WRITE STROBES
  logic write_ctrl_r;
  logic write_age_limit_r;
  logic write_err_status_r;
  logic write_irq_enable_r;
  logic count_clear_r;

  // REGION TABLE
  logic                         write_region;
  logic                         write_region_ctrl;
  logic [bzm_pkg::REGION_W-1:0] write_region_index;

  bzm_region_table u_region_table (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_setup      (setup),
      .i_write_setup(write_setup),
      .i_paddr      (i_paddr),
      .i_pwdata     (i_pwdata),
      .o_selected   (in_region_block),
      .o_mapped     (region_mapped),
      .o_read_value (region_read_value),
      .o_write      (write_region),
      .o_commit     (write_region_ctrl),
      .o_write_index(write_region_index),
      .o_regions    (regions)
  );

  // LEAVING WRITE-BACK
  // The writes that start the slice's clean walk: a REGION_CTRL write to a region enabled
  // as write-back or enabling another policy, and a CTRL write moving DEFAULT_POLICY off
  // write-back.
  logic region_leaves;
  logic default_leaves;

  assign region_leaves = write_region_ctrl
      && ((regions[write_region_index].enable
           && regions[write_region_index].policy == bzm_pkg::POLICY_WB)
          || (i_pwdata[0] && i_pwdata[5:4] != bzm_pkg::POLICY_WB));
  assign default_leaves = write_ctrl_r && default_policy_r == bzm_pkg::POLICY_WB
                       && i_pwdata[5:4] != bzm_pkg::POLICY_WB;

  // COUNTERS
  // Events are registered on entry, so a counter takes an event one cycle after it
  // happens. The clear drops the registered events with the count. The far engine gives
  // the AXI error a cycle late, from its registered B and R, so CNT_FAR_ERR adds it without
  // the entry register.
  amo_events_t                           events_r;
  logic        [COUNTERS-1:0][CNT_W-1:0] increment;

  always_comb begin
    increment                  = '0;
    increment[CNT_LOCAL]       = CNT_W'(events_r.local_atomic);
    increment[CNT_FAR]         = CNT_W'(events_r.far_atomic);
    increment[CNT_REDUCE]      = CNT_W'(events_r.reduce);
    increment[CNT_BUF_HIT]     = CNT_W'(events_r.buf_hit);
    increment[CNT_BUF_MISS]    = CNT_W'(events_r.buf_miss);
    increment[CNT_HOLD]        = CNT_W'(events_r.hold_cycle);
    increment[CNT_FAR_PENDING] = CNT_W'(events_r.far_pending);
    increment[CNT_FAR_ERR]     = CNT_W'(i_events.far_error);
    increment[CNT_REL_ERR]     = CNT_W'(events_r.release_error);
    increment[CNT_FETCH_ERR]   = CNT_W'(events_r.fetch_error);
    increment[CNT_REFUSED]     = CNT_W'(events_r.refused);
  end

  // The drop error has a status bit and no counter, and the far error is counted as it comes.
  logic unused_event;
  assign unused_event = ^{events_r.drop_error, events_r.far_error};

  // ERROR STATUS
  // Error bits take the events unregistered, and a new error wins over a clear of its bit.
  logic [ERR_BITS-1:0] err_set;
  logic [ERR_BITS-1:0] err_clear;

  always_comb begin
    err_set              = '0;
    err_set[ERR_REFUSED] = i_events.refused;
    err_set[ERR_FETCH]   = i_events.fetch_error;
    err_set[ERR_FAR]     = |i_events.far_error;
    err_set[ERR_REL]     = i_events.release_error;
    err_set[ERR_DROP]    = i_events.drop_error;
  end

  assign err_clear = write_err_status_r ? i_pwdata[ERR_BITS-1:0] : '0;

  // REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r             <= 1'b1;
      default_policy_r     <= bzm_pkg::POLICY_WB;
      age_limit_r          <= AGE_W'(AGE_LIMIT_RESET);
      err_status_r         <= '0;
      irq_enable_r         <= '0;
      count_r              <= '0;
      prdata_r             <= '0;
      pslverr_r            <= 1'b0;
      pready_r             <= 1'b0;
      leave_wb_r           <= 1'b0;
      region_change_r      <= 1'b0;
      write_ctrl_r         <= 1'b0;
      write_age_limit_r    <= 1'b0;
      write_err_status_r   <= 1'b0;
      write_irq_enable_r   <= 1'b0;
      count_clear_r        <= 1'b0;
      events_r             <= '0;
    end else begin
      // control
      if (write_ctrl_r) begin
        enable_r         <= i_pwdata[0];
        default_policy_r <= bzm_pkg::policy_e'(i_pwdata[5:4]);
      end
      if (write_age_limit_r) age_limit_r <= i_pwdata[AGE_W-1:0];
      if (write_irq_enable_r) irq_enable_r <= i_pwdata[ERR_BITS-1:0];
      err_status_r    <= (err_status_r & ~err_clear) | err_set;
      leave_wb_r      <= region_leaves || default_leaves;
      region_change_r <= write_region_ctrl || write_ctrl_r;

      // counters
      for (int c = 0; c < COUNTERS; c++) begin
        count_r[c] <= count_clear_r ? '0 : count_r[c] + increment[c];
      end
      events_r           <= i_events;

      // write decode, for the access phase
      write_ctrl_r       <= write_setup && i_paddr == CTRL_OFFSET;
      write_age_limit_r  <= write_setup && i_paddr == AGE_LIMIT_OFFSET;
      write_err_status_r <= write_setup && i_paddr == ERR_STATUS_OFFSET;
      write_irq_enable_r <= write_setup && i_paddr == IRQ_ENABLE_OFFSET;
      count_clear_r      <= write_setup && i_paddr == CNT_CTRL_OFFSET && i_pwdata[0];

      // read data
      pready_r  <= 1'b1;
      pslverr_r <= setup && (!mapped || (i_pwrite && !writable));
      if (setup) prdata_r <= i_pwrite ? '0 : read_value;
    end
  end

  // OUTPUTS
  assign o_prdata         = prdata_r;
  assign o_pready         = pready_r;
  assign o_pslverr        = pslverr_r;
  assign o_irq            = |(err_status_r & irq_enable_r);
  assign o_enable         = enable_r;
  assign o_default_policy = default_policy_r;
  assign o_regions        = regions;
  assign o_age_limit      = age_limit_r;
  assign o_leave_wb       = leave_wb_r;
  assign o_region_change  = region_change_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic access;
  logic [APB_ADDR_W:0] request_r;

  assign access = i_psel && i_penable;

  always_ff @(posedge i_clk) begin
    request_r <= {i_pwrite, i_paddr};
  end

  // The setup-phase decode relies on every access phase following its own setup phase.
  // An access phase may also go on from one that PREADY held, which happens only in
  // cycle 0 after a setup phase in reset.
  a_access_after_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    access |-> $past(setup) || ($past(access && !o_pready) && {i_pwrite, i_paddr} == request_r))
  else $error("bzm_amo_csr: APB access phase without a setup phase");
  a_setup_then_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    setup |=> access && {i_pwrite, i_paddr} == request_r)
  else $error("bzm_amo_csr: APB setup phase not followed by a stable access phase");
  a_write_select_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {
        write_ctrl_r,
        write_age_limit_r,
        write_err_status_r,
        write_irq_enable_r,
        count_clear_r,
        write_region
      }
  ))
  else $error("bzm_amo_csr: more than one register selected for a write");
  a_write_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (write_ctrl_r || write_age_limit_r || write_err_status_r || write_irq_enable_r
     || count_clear_r || write_region) |-> access && i_pwrite)
  else $error("bzm_amo_csr: write select without its access phase");
  a_pulses :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_region_change |=> !o_region_change && !o_leave_wb)
  else $error("bzm_amo_csr: region change longer than one cycle");
  a_leave_is_change :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_leave_wb |-> o_region_change)
  else $error("bzm_amo_csr: leaving write-back without a region change");
  a_pending_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_events.far_pending <= FAR_CNT_W'(FAR_OUTSTANDING))
  else $error("bzm_amo_csr: more far atomics pending than the far engine holds");
  a_apb_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_psel, i_events}
  ) && (!i_psel || !$isunknown(
      {i_penable, i_pwrite, i_paddr}
  )))
  else $error("bzm_amo_csr: unknown APB control or event");

  c_leave_wb :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_leave_wb);
  c_apb_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) access && o_pslverr);
  c_irq :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_irq);
`endif

endmodule
