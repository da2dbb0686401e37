// Proof harness of the replay queue's service order at a reduced size.
module fair_replay_harness
  import bzm_pkg::*;
(
  input logic                    i_clk,
  input lookup_t                 i_lookup,
  input rq_update_t              i_update,
  input logic                    i_replay_ready,
  input logic [TARGET_CNT_W-1:0] i_target_free_count,
  input logic                    i_freed_valid,
  input logic [     ENTRY_W-1:0] i_freed,
  input logic [    WB_CNT_W-1:0] i_wb_free_count,
  input logic                    i_fence_slot_free,
  input logic [  REQUESTERS-1:0] i_rel_pending,
  input logic                    i_scrub_ok
);

  // RESET
  // Held for the first cycle only, from the initial value of the harness.
  logic rst_n_r = 1'b0;

  always_ff @(posedge i_clk) begin
    rst_n_r <= 1'b1;
  end

  // DUT
  // Admission is left idle: no allocation reaches the queue, so a waiter for an
  // entry is served only once it holds a grant, and its grant is a wake level like
  // any other.
  logic               order_block;
  logic               replay_valid;
  replay_t            replay;
  logic [RQ_CNT_W-1:0] free;
  logic               alloc_grant;
  logic               entry_waiters;

  bzm_fair u_fair (
    .i_clk              (i_clk),
    .i_rst_n            (rst_n_r),
    .i_fair_period      (PERIOD_W'(FAIR_PERIOD_RESET)),
    .i_lookup           (i_lookup),
    .o_t2_order_block   (order_block),
    .i_update           (i_update),
    .o_replay_valid     (replay_valid),
    .o_replay           (replay),
    .i_replay_ready     (i_replay_ready),
    .o_free             (free),
    .i_mshr_free_count  (ENTRY_CNT_W'(ENTRIES)),
    .i_target_free_count(i_target_free_count),
    .i_freed_valid      (i_freed_valid),
    .i_freed            (i_freed),
    .i_wb_free_count    (i_wb_free_count),
    .i_fence_slot_free  (i_fence_slot_free),
    .i_rel_pending      (i_rel_pending),
    .i_scrub_ok         (i_scrub_ok),
    .o_alloc_grant      (alloc_grant),
    .o_entry_waiters    (entry_waiters),
    .i_alloc_valid      (1'b0),
    .i_alloc_group      ('0),
    .i_alloc_reserved   (1'b0),
    .i_resv_drop        (1'b0)
  );

  // REPLAYS IN FLIGHT
  // A slot taken by S0 is between S0 and its T2 until T2 reports it.
  logic [RQ_ENTRIES-1:0] flight_r;
  logic                  take;

  assign take = replay_valid && i_replay_ready;

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      flight_r <= '0;
    end else begin
      if (take) begin
        flight_r[replay.slot] <= 1'b1;
      end
      if (i_update.valid && i_update.replay) begin
        flight_r[i_update.slot] <= 1'b0;
      end
    end
  end

  // ENVIRONMENT
  // T2 reports each replay once and pushes a new request only into a free slot.
  always_comb begin
    if (rst_n_r) begin
      assume (!(i_update.valid && i_update.replay) || flight_r[i_update.slot]);
      assume (!(i_update.valid && !i_update.replay && i_update.requeue) || free != '0);
      assume (32'(i_update.slot) < RQ_ENTRIES);
    end
  end

  // WATCHED SLOT
  // Any one slot, chosen at the start. It waits while it could be offered: valid,
  // not in flight, its wake condition true and no older slot ahead of it in line
  // order. Only cycles in which S0 takes a replay are counted.
  localparam int unsigned WAIT_BOUND = RQ_ENTRIES + 1;
  localparam int unsigned WAIT_W = $clog2(WAIT_BOUND + 2);

  logic [RQ_W-1:0]   watch_r;
  logic              waiting;
  logic              passed_r;  // an older slot was re-armed during the wait
  logic [WAIT_W-1:0] wait_r;

  always_ff @(posedge i_clk) begin
    watch_r <= watch_r;
  end

  // A queue size that is not a power of two leaves slot codes that name no slot.
  always_comb assume (32'(watch_r) < RQ_ENTRIES);

  assign waiting = u_fair.valid_r[watch_r] && !u_fair.flight_r[watch_r]
                && u_fair.wake_ok[watch_r] && !u_fair.blocked[watch_r];

  always_ff @(posedge i_clk) begin
    if (!rst_n_r || !waiting) begin
      wait_r   <= '0;
      passed_r <= 1'b0;
    end else begin
      if (i_replay_ready && 32'(wait_r) <= WAIT_BOUND) begin
        wait_r <= wait_r + 1'b1;
      end
      if (u_fair.rearm && u_fair.older_r[watch_r][u_fair.update_r.slot]) begin
        passed_r <= 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n_r) begin
      p_replay_served : assert (32'(wait_r) <= WAIT_BOUND);
    end
  end

  // REACHABILITY
  // The watched slot waiting its longest behind older slots with the queue full, and
  // waiting its longest after an older slot was re-armed in its wait. Each run that
  // checks one expects its assertion to fail, since a bounded model check reaches them
  // far faster than a cover search in this unit.
`ifdef FAIR_REACH
  always_comb begin
    if (rst_n_r) begin
      r_longest_wait : assert (!(32'(wait_r) == WAIT_BOUND && free == '0));
    end
  end
`endif
`ifdef FAIR_REACH_REARM
  always_comb begin
    if (rst_n_r) begin
      r_rearmed_wait : assert (!(32'(wait_r) == WAIT_BOUND && passed_r));
    end
  end
`endif

endmodule
