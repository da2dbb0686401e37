// APB register file: region table, modes, counters and error status.
module bzm_csr
  import bzm_pkg::*;
(
  input  logic                         i_clk,
  input  logic                         i_rst_n,
  input  logic                         i_psel,
  input  logic                         i_penable,
  input  logic                         i_pwrite,
  input  logic        [APB_ADDR_W-1:0] i_paddr,
  input  logic        [APB_DATA_W-1:0] i_pwdata,
  output logic        [APB_DATA_W-1:0] o_prdata,
  output logic                         o_pready,
  output logic                         o_pslverr,
  output logic                         o_irq,
  output region_t     [   REGIONS-1:0] o_regions,
  output policy_e                      o_default_policy,
  output merge_mode_e                  o_merge_mode,
  output logic        [  PERIOD_W-1:0] o_fair_period,
  output logic                         o_fwt_clear,
  input  logic        [ FWT_CNT_W-1:0] i_fwt_count,
  input  events_t                      i_events,
  output logic                         o_region_commit,
  output logic        [  REGION_W-1:0] o_region_commit_index,
  input  logic                         i_clean_busy
);

  // REGISTER MAP
  localparam logic [APB_ADDR_W-1:0] ID_OFFSET = 12'h000;
  localparam logic [APB_ADDR_W-1:0] CTRL_OFFSET = 12'h004;
  localparam logic [APB_ADDR_W-1:0] FAIR_PERIOD_OFFSET = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ERR_STATUS_OFFSET = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] IRQ_ENABLE_OFFSET = 12'h010;
  localparam logic [APB_ADDR_W-1:0] FWT_CTRL_OFFSET = 12'h014;
  localparam logic [APB_ADDR_W-1:0] CNT_CTRL_OFFSET = 12'h018;
  localparam logic [APB_ADDR_W-1:0] CNT_MERGE_OFFSET = 12'h020;
  localparam logic [APB_ADDR_W-1:0] CNT_ACQ_STALL_OFFSET = 12'h024;
  localparam logic [APB_ADDR_W-1:0] CNT_RD_BYTES_LO_OFFSET = 12'h028;
  localparam logic [APB_ADDR_W-1:0] CNT_RD_BYTES_HI_OFFSET = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] CNT_WR_BYTES_LO_OFFSET = 12'h030;
  localparam logic [APB_ADDR_W-1:0] CNT_WR_BYTES_HI_OFFSET = 12'h034;
  localparam logic [APB_ADDR_W-1:0] CNT_RD_ERR_OFFSET = 12'h038;
  localparam logic [APB_ADDR_W-1:0] CNT_WR_ERR_OFFSET = 12'h03C;
  localparam logic [APB_ADDR_W-1:0] CNT_POISON_DROP_OFFSET = 12'h040;
  localparam logic [5:0] CNT_ALLOC_BLOCK = 6'h02;  // 0x080 to 0x0BC, one word per group

  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h425A_4D01;
  localparam logic [PERIOD_W-1:0] FAIR_PERIOD_RESET_VALUE = PERIOD_W'(FAIR_PERIOD_RESET);

  // SIZES
  localparam int unsigned COUNT_W = 32;
  localparam int unsigned BYTE_COUNT_W = 64;
  localparam int unsigned BEAT_SHIFT = $clog2(AXI_DATA_W / 8);  // 32 bytes per beat
  localparam int unsigned BEAT_COUNT_W = BYTE_COUNT_W - BEAT_SHIFT;
  localparam int unsigned BEAT_LO_W = 32;  // carries into the upper part one cycle late
  localparam int unsigned BEAT_HI_W = BEAT_COUNT_W - BEAT_LO_W;
  localparam int unsigned ERR_BITS = 4;
  localparam int unsigned ACQ_OPEN_W = 8;  // acquires held anywhere in the slice

  // ERR_STATUS bits
  localparam int unsigned ERR_RD = 0;
  localparam int unsigned ERR_WR = 1;
  localparam int unsigned ERR_POISON_DROP = 2;
  localparam int unsigned ERR_FWT_FULL = 3;

  // STATE
  logic [1:0] merge_mode_r;
  policy_e default_policy_r;
  logic [PERIOD_W-1:0] fair_period_r;
  logic [ERR_BITS-1:0] err_status_r;
  logic [ERR_BITS-1:0] irq_enable_r;
  logic fwt_clear_r;
  logic [COUNT_W-1:0] merge_count_r;
  logic [COUNT_W-1:0] acq_stall_count_r;
  logic [ACQ_OPEN_W-1:0] acq_open_r;  // acquires open in the cycle before
  logic [BEAT_COUNT_W-1:0] rd_beat_count_r;
  logic [BEAT_COUNT_W-1:0] wr_beat_count_r;
  logic rd_beat_carry_r;
  logic wr_beat_carry_r;
  logic [COUNT_W-1:0] rd_err_count_r;
  logic [COUNT_W-1:0] wr_err_count_r;
  logic [COUNT_W-1:0] poison_count_r;
  logic [COUNT_W-1:0] rd_bytes_hi_r;  // snapshot taken by a read of the LO word
  logic [COUNT_W-1:0] wr_bytes_hi_r;
  logic [APB_DATA_W-1:0] prdata_r;
  logic pslverr_r;  // high in the access phase of a failing access only
  logic pready_r;  // low in reset, so no access completes then

  // per group
  logic [GROUPS-1:0][COUNT_W-1:0] alloc_count_r;

  // BEAT COUNTERS
  // The lower part's carry is registered and added to the upper part in the next cycle,
  // which splits the 59-bit increment in two. A read adds the pending carry itself.
  function automatic logic [BEAT_COUNT_W-1:0] beats_read(input logic [BEAT_COUNT_W-1:0] count,
                                                         input logic carry);
    return {count[BEAT_COUNT_W-1:BEAT_LO_W] + BEAT_HI_W'(carry), count[BEAT_LO_W-1:0]};
  endfunction

  function automatic logic [BEAT_COUNT_W:0] beats_next(
    input logic [BEAT_COUNT_W-1:0] count, input logic carry, input logic clear, input logic beat);
    logic [  BEAT_LO_W:0] lower;
    logic [BEAT_HI_W-1:0] upper;
    lower = {1'b0, count[BEAT_LO_W-1:0]} + (BEAT_LO_W + 1)'(beat);
    upper = count[BEAT_COUNT_W-1:BEAT_LO_W] + BEAT_HI_W'(carry);
    return clear ? '0 : {lower[BEAT_LO_W], upper, lower[BEAT_LO_W-1:0]};
  endfunction

  // ADDRESS DECODE
  logic word_aligned;
  logic in_alloc_block;
  logic in_region_block;
  logic region_mapped;
  logic [APB_DATA_W-1:0] region_read_value;
  logic [GROUP_W-1:0] group_index;
  logic mapped;
  logic writable;
  logic [APB_DATA_W-1:0] read_value;
  logic [BEAT_COUNT_W-1:0] rd_beats;
  logic [BEAT_COUNT_W-1:0] wr_beats;
  logic [BYTE_COUNT_W-1:0] rd_bytes;
  logic [BYTE_COUNT_W-1:0] wr_bytes;

  assign word_aligned    = i_paddr[1:0] == 2'b00;
  assign in_alloc_block  = word_aligned && i_paddr[APB_ADDR_W-1:6] == CNT_ALLOC_BLOCK;
  assign group_index     = i_paddr[2+:GROUP_W];
  assign rd_beats        = beats_read(rd_beat_count_r, rd_beat_carry_r);
  assign wr_beats        = beats_read(wr_beat_count_r, wr_beat_carry_r);
  assign rd_bytes        = {rd_beats, BEAT_SHIFT'(0)};
  assign wr_bytes        = {wr_beats, BEAT_SHIFT'(0)};

  always_comb begin
    mapped     = 1'b1;
    writable   = 1'b0;
    read_value = '0;

    if (in_alloc_block) begin
      read_value = alloc_count_r[group_index];
    end else if (in_region_block) begin
      mapped     = region_mapped;
      writable   = region_mapped;
      read_value = region_read_value;
    end else begin
      case (i_paddr)
        ID_OFFSET:              read_value = ID_VALUE;
        CTRL_OFFSET: begin
          writable        = 1'b1;
          read_value[1:0] = merge_mode_r;
          read_value[5:4] = default_policy_r;
          read_value[8]   = i_clean_busy;
        end
        FAIR_PERIOD_OFFSET: begin
          writable   = 1'b1;
          read_value = APB_DATA_W'(fair_period_r);
        end
        ERR_STATUS_OFFSET: begin
          writable   = 1'b1;
          read_value = APB_DATA_W'(err_status_r);
        end
        IRQ_ENABLE_OFFSET: begin
          writable   = 1'b1;
          read_value = APB_DATA_W'(irq_enable_r);
        end
        FWT_CTRL_OFFSET: begin
          writable   = 1'b1;
          read_value = APB_DATA_W'(i_fwt_count);
        end
        CNT_CTRL_OFFSET:        writable = 1'b1;
        CNT_MERGE_OFFSET:       read_value = merge_count_r;
        CNT_ACQ_STALL_OFFSET:   read_value = acq_stall_count_r;
        CNT_RD_BYTES_LO_OFFSET: read_value = rd_bytes[COUNT_W-1:0];
        CNT_RD_BYTES_HI_OFFSET: read_value = rd_bytes_hi_r;
        CNT_WR_BYTES_LO_OFFSET: read_value = wr_bytes[COUNT_W-1:0];
        CNT_WR_BYTES_HI_OFFSET: read_value = wr_bytes_hi_r;
        CNT_RD_ERR_OFFSET:      read_value = rd_err_count_r;
        CNT_WR_ERR_OFFSET:      read_value = wr_err_count_r;
        CNT_POISON_DROP_OFFSET: read_value = poison_count_r;
        default:                mapped = 1'b0;
      endcase
    end
  end

  // APB PHASES
  // Read data and PSLVERR are decoded in the setup phase and registered, so the access
  // phase drives them from flops with no path from the APB inputs. PSLVERR is cleared
  // after the access phase instead of being gated by it for the same reason.
  logic setup;
  logic write_setup;

  assign setup       = i_psel && !i_penable;
  assign write_setup = setup && i_pwrite && mapped && writable;

  // WRITE STROBES
  // Writes are decoded in the setup phase as well and applied in the access phase from
  // these flops, without PENABLE, because every setup phase is followed by its access
  // phase. This keeps the APB inputs away from the counters.
  logic write_ctrl_r;
  logic write_fair_period_r;
  logic write_err_status_r;
  logic write_irq_enable_r;
  logic write_fwt_ctrl_r;
  logic count_clear_r;

  // REGION TABLE
  logic write_region;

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
    .o_commit     (o_region_commit),
    .o_write_index(o_region_commit_index),
    .o_regions    (o_regions)
  );

  // COUNTERS
  // Events are registered on entry, so a counter takes an event one cycle after it
  // happens. The clear is applied behind the adder and drops the registered events with
  // the count, so an event in the clear's access phase is still counted.
  // A B error is the exception. It comes from the write buffer one cycle after its B,
  // already from a register, so it is counted as it arrives.
  events_t                                 events_r;
  logic    [    ERR_BITS-1:0]              err_set;
  logic    [    ERR_BITS-1:0]              err_clear;
  logic    [    ERR_BITS-1:0]              err_status_nxt;
  logic    [     COUNT_W-1:0]              merge_count_nxt;
  logic    [     COUNT_W-1:0]              acq_stall_count_nxt;
  logic    [BEAT_COUNT_W-1:0]              rd_beat_count_nxt;
  logic    [BEAT_COUNT_W-1:0]              wr_beat_count_nxt;
  logic                                    rd_beat_carry_nxt;
  logic                                    wr_beat_carry_nxt;
  logic    [     COUNT_W-1:0]              rd_err_count_nxt;
  logic    [     COUNT_W-1:0]              wr_err_count_nxt;
  logic    [     COUNT_W-1:0]              poison_count_nxt;

  logic    [      GROUPS-1:0][COUNT_W-1:0] alloc_count_nxt;

  function automatic logic [COUNT_W-1:0] count_next(
    input logic [COUNT_W-1:0] count, input logic clear, input logic [COUNT_W-1:0] increment);
    return clear ? '0 : count + increment;
  endfunction

  assign merge_count_nxt = count_next(merge_count_r, count_clear_r, COUNT_W'(events_r.merge));
  assign acq_stall_count_nxt = count_next(
    acq_stall_count_r, count_clear_r, COUNT_W'(acq_open_r)
  );
  assign rd_err_count_nxt = count_next(rd_err_count_r, count_clear_r, COUNT_W'(events_r.rd_error));
  assign wr_err_count_nxt = count_next(wr_err_count_r, count_clear_r, COUNT_W'(i_events.wr_error));
  assign poison_count_nxt = count_next(
    poison_count_r, count_clear_r, COUNT_W'(events_r.poison_drop)
  );
  assign {rd_beat_carry_nxt, rd_beat_count_nxt} = beats_next(
    rd_beat_count_r, rd_beat_carry_r, count_clear_r, events_r.rd_beat
  );
  assign {wr_beat_carry_nxt, wr_beat_count_nxt} = beats_next(
    wr_beat_count_r, wr_beat_carry_r, count_clear_r, events_r.wr_beat
  );

  // FWT_FULL only sets its error bit, which takes the event unregistered, and the B error
  // is counted unregistered.
  logic unused_event;
  assign unused_event = events_r.fwt_full ^ events_r.wr_error;

  // OPEN ACQUIRES
  // Acquires are counted from acceptance until their acknowledgment is taken. The count is
  // state, not a counter, so CNT_CTRL leaves it alone.
  logic [ACQ_OPEN_W-1:0] acq_open_nxt;
  assign acq_open_nxt = acq_open_r + ACQ_OPEN_W'(events_r.acq_accept)
                      - ACQ_OPEN_W'(events_r.acq_answer);

  for (genvar g = 0; g < GROUPS; g++) begin : g_alloc
    logic allocated;
    assign allocated = events_r.alloc && events_r.alloc_group == GROUP_W'(g);
    assign alloc_count_nxt[g] = count_next(alloc_count_r[g], count_clear_r, COUNT_W'(allocated));
  end

  // ERROR STATUS
  // The error bits take the events as they arrive, so the interrupt is not delayed. A new
  // error wins over a clear of the same bit in one cycle, so none is lost.
  always_comb begin
    err_set                  = '0;
    err_set[ERR_RD]          = i_events.rd_error;
    err_set[ERR_WR]          = i_events.wr_error;
    err_set[ERR_POISON_DROP] = i_events.poison_drop;
    err_set[ERR_FWT_FULL]    = i_events.fwt_full;
  end

  assign err_clear      = write_err_status_r ? i_pwdata[ERR_BITS-1:0] : '0;
  assign err_status_nxt = (err_status_r & ~err_clear) | err_set;

  // REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      merge_mode_r         <= MODE_SCOPED;
      default_policy_r     <= POLICY_WB;
      fair_period_r        <= FAIR_PERIOD_RESET_VALUE;
      err_status_r         <= '0;
      irq_enable_r         <= '0;
      fwt_clear_r          <= 1'b0;
      merge_count_r        <= '0;
      acq_stall_count_r    <= '0;
      acq_open_r           <= '0;
      rd_beat_count_r      <= '0;
      wr_beat_count_r      <= '0;
      rd_beat_carry_r      <= 1'b0;
      wr_beat_carry_r      <= 1'b0;
      rd_err_count_r       <= '0;
      wr_err_count_r       <= '0;
      poison_count_r       <= '0;
      rd_bytes_hi_r        <= '0;
      wr_bytes_hi_r        <= '0;
      prdata_r             <= '0;
      pslverr_r            <= 1'b0;
      pready_r             <= 1'b0;
      alloc_count_r        <= '0;
      write_ctrl_r         <= 1'b0;
      write_fair_period_r  <= 1'b0;
      write_err_status_r   <= 1'b0;
      write_irq_enable_r   <= 1'b0;
      write_fwt_ctrl_r     <= 1'b0;
      count_clear_r        <= 1'b0;
      events_r             <= '0;
    end else begin
      // control
      if (write_ctrl_r) begin
        merge_mode_r     <= i_pwdata[1:0];
        default_policy_r <= policy_e'(i_pwdata[5:4]);
      end
      if (write_fair_period_r) begin
        fair_period_r <= i_pwdata[PERIOD_W-1:0];
      end
      if (write_irq_enable_r) begin
        irq_enable_r <= i_pwdata[ERR_BITS-1:0];
      end
      err_status_r        <= err_status_nxt;
      fwt_clear_r         <= write_fwt_ctrl_r && i_pwdata[0];

      // counters
      merge_count_r       <= merge_count_nxt;
      acq_stall_count_r   <= acq_stall_count_nxt;
      acq_open_r          <= acq_open_nxt;
      rd_beat_count_r     <= rd_beat_count_nxt;
      wr_beat_count_r     <= wr_beat_count_nxt;
      rd_beat_carry_r     <= rd_beat_carry_nxt;
      wr_beat_carry_r     <= wr_beat_carry_nxt;
      rd_err_count_r      <= rd_err_count_nxt;
      wr_err_count_r      <= wr_err_count_nxt;
      poison_count_r      <= poison_count_nxt;
      alloc_count_r       <= alloc_count_nxt;
      events_r            <= i_events;

      // write decode, for the access phase
      write_ctrl_r        <= write_setup && i_paddr == CTRL_OFFSET;
      write_fair_period_r <= write_setup && i_paddr == FAIR_PERIOD_OFFSET;
      write_err_status_r  <= write_setup && i_paddr == ERR_STATUS_OFFSET;
      write_irq_enable_r  <= write_setup && i_paddr == IRQ_ENABLE_OFFSET;
      write_fwt_ctrl_r    <= write_setup && i_paddr == FWT_CTRL_OFFSET;
      count_clear_r       <= write_setup && i_paddr == CNT_CTRL_OFFSET && i_pwdata[0];

      // read data, and the HI snapshot taken with the LO word
      pready_r  <= 1'b1;
      pslverr_r <= setup && (!mapped || (i_pwrite && !writable));
      if (setup) begin
        prdata_r <= i_pwrite ? '0 : read_value;
        if (!i_pwrite && i_paddr == CNT_RD_BYTES_LO_OFFSET) begin
          rd_bytes_hi_r <= rd_bytes[BYTE_COUNT_W-1:COUNT_W];
        end
        if (!i_pwrite && i_paddr == CNT_WR_BYTES_LO_OFFSET) begin
          wr_bytes_hi_r <= wr_bytes[BYTE_COUNT_W-1:COUNT_W];
        end
      end
    end
  end

  // OUTPUTS
  assign o_prdata         = prdata_r;
  assign o_pready         = pready_r;
  assign o_pslverr        = pslverr_r;
  assign o_irq            = |(err_status_r & irq_enable_r);
  assign o_default_policy = default_policy_r;
  assign o_merge_mode     = merge_mode_r == 2'd3 ? MODE_CONSERVATIVE : merge_mode_e'(merge_mode_r);
  assign o_fair_period    = fair_period_r == '0 ? PERIOD_W'(1) : fair_period_r;
  assign o_fwt_clear      = fwt_clear_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic                access;
  events_t             events_known;  // without the group, defined only with an allocation
  logic                controls_known;
  logic                address_known;
  logic [APB_ADDR_W:0] request_r;

  assign access         = i_psel && i_penable;

  always_comb begin
    events_known             = i_events;
    events_known.alloc_group = '0;
  end

  assign controls_known = !$isunknown({i_psel, events_known}) &&
                          (!i_events.alloc || !$isunknown(i_events.alloc_group));
  assign address_known  = !$isunknown({i_penable, i_pwrite, i_paddr});

  always_ff @(posedge i_clk) begin
    request_r <= {i_pwrite, i_paddr};
  end

  // The setup-phase decode relies on every access phase following its own setup phase.
  // An access phase may also go on from one that PREADY held, which happens only in
  // cycle 0 after a setup phase in reset.
  a_access_after_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    access |-> $past(setup) || ($past(access && !o_pready) && {i_pwrite, i_paddr} == request_r))
  else $error("bzm_csr: APB access phase without a setup phase");

  a_setup_then_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    setup |=> access && {i_pwrite, i_paddr} == request_r)
  else $error("bzm_csr: APB setup phase not followed by a stable access phase");

  a_write_select_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
    {
      write_ctrl_r,
      write_fair_period_r,
      write_err_status_r,
      write_irq_enable_r,
      write_fwt_ctrl_r,
      count_clear_r,
      write_region
    }
  ))
  else $error("bzm_csr: more than one register selected for a write");

  a_write_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (write_ctrl_r || write_fair_period_r || write_err_status_r || write_irq_enable_r
     || write_fwt_ctrl_r || count_clear_r || write_region) |-> access && i_pwrite)
  else $error("bzm_csr: write select without its access phase");

  a_acq_open_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(events_r.acq_answer && !events_r.acq_accept && acq_open_r == '0)
    && !(events_r.acq_accept && !events_r.acq_answer && acq_open_r == '1))
  else $error("bzm_csr: open acquire count leaves its range");

  a_fwt_clear_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fwt_clear |=> !o_fwt_clear)
  else $error("bzm_csr: failed-write table clear longer than one cycle");

  a_apb_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    controls_known && (!i_psel || address_known))
  else $error("bzm_csr: unknown APB control or event");

  // COVER POINTS
  c_region_commit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_region_commit);
  c_apb_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) access && o_pslverr);
  c_fwt_clear :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_fwt_clear);
  c_counter_clear :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) count_clear_r);
  c_irq :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_irq);
`endif

endmodule
