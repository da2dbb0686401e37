Verification
============

The slice is verified at two levels. The top-level testbench (``dv/tb``) drives
``bzm_top`` from C++ under Verilator and under the simulator, with a
transaction-level reference model written from the interface specification, an
AXI memory model with 40 to 400 cycles of out-of-order latency (in order per id),
error injection and simulated remote writers, and a scoreboard that checks every
response against the visibility rule. Every run starts from a random initial
state, holds reset, and checks the concurrent assertions of the RTL. Unit
testbenches exist for the RAM wrappers, the register block, the MSHR file, the
fence engine, the replay queue and the replacement logic (``dv/unit``).

Test plan
---------

The table lists the features of the interface specification, every corner case
and invariant of the requirements, every row of the specification's Errors
table, the reset cases, every ordered pair of region policies and of merge modes
changed under traffic, and the states of the fence engine, fair admission, the
epoch scrubber and the clean walk. Each row names a cover point and the tests
of the regression list that reach it. Two things have no point. An overdue
scrubber visit cannot occur in the slice as built (interface specification,
section "Epoch scrubber"), and the assertion ``a_scrub_bounded`` checks that in
every run. Counter events are compared with the testbench's own counts by the
counter tests (section "Mode changes and counters"), and only the clear of the
counters has a point.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - case
     - cover point
     - tests that reach it
   * - **Ports**
     -
     -
   * - Request waits at the port with o_req_ready low
     - ``bzm_req_front.c_request_stalled``
     - ``rand_backpressure``, ``rand_full_queues``, ``acquire_stream_long_fill`` and 46 other tests
   * - Response waits at the port for i_rsp_ready
     - ``bzm_data_rsp.c_response_stalled``
     - ``rand_backpressure``, ``rand_stall_extremes``, ``clean_walk_status`` and 50 other tests
   * - **Requests and policies**
     -
     -
   * - Read hit on a valid sector at the read's scope
     - ``bzm_req_decide.c_read_hit``
     - ``smoke``, ``uc5_hit_rate``, ``acquire_around_fill_return`` and 48 other tests
   * - Hit under miss: a read hit while MSHR entries are busy
     - ``bzm_req_decide.c_hit_under_miss``
     - ``rand_hits_and_fills``, ``clean_walk_under_traffic``, ``counters_alloc_exact`` and 26 other tests
   * - Read miss in a write-back or write-through region allocates a way and fills it
     - ``bzm_req_decide.c_read_alloc``
     - ``smoke``, ``rand_wb``, ``acquire_around_fill_return`` and 73 other tests
   * - Streaming or uncached read miss fetched without allocating
     - ``bzm_req_decide.c_read_no_alloc``
     - ``uc1_stream_bw``, ``rand_stream``, ``rand_uc`` and 40 other tests
   * - Uncached read served from a dirty sector
     - ``bzm_req_decide.c_uncached_dirty_hit``
     - ``uc_read_dirty_span``, ``rand_mode_change``, ``uc6_mode_changes``, ``uc6_wb_exit_remote``
   * - Read merges into an open entry of its line at its scope or wider
     - ``bzm_req_decide.c_read_merge``
     - ``uc3_hot_merge``, ``clean_walk_under_traffic``, ``counters_alloc_exact`` and 41 other tests
   * - Read adds sectors to a no-allocate entry before its AR
     - ``bzm_mshr.c_merge_adds_sectors``
     - ``counters_stream_exact``, ``fair_period_edge``, ``reset_errors_traffic`` and 15 other tests
   * - Write-back write into valid sectors
     - ``bzm_req_decide.c_write_hit``
     - ``uc5_hit_rate``, ``clean_walk_status``, ``clean_walk_under_traffic`` and 39 other tests
   * - Full-sector write-back write validates a sector without a fetch
     - ``bzm_req_decide.c_write_validate``
     - ``back_to_back_one_free_way``, ``clean_walk_under_traffic``, ``clean_walk_way_replaced`` and 37 other tests
   * - Partial write-back write to an invalid sector fetches the rest and merges
     - ``bzm_req_decide.c_write_fetch``
     - ``clean_walk_under_traffic``, ``counters_alloc_exact``, ``reset_errors_traffic`` and 20 other tests
   * - Write-through, streaming or uncached write through the write buffer
     - ``bzm_req_decide.c_write_through``
     - ``rand_wt``, ``write_buffer_full``, ``clean_walk_under_traffic`` and 42 other tests
   * - Write-through, streaming or uncached write also updates a valid sector
     - ``bzm_req_decide.c_write_through_update``
     - ``rand_wt``, ``clean_walk_under_traffic``, ``counters_alloc_exact`` and 25 other tests
   * - No-allocate miss on a present line copies sectors from the cache
     - ``bzm_req_decide.c_no_alloc_copies``
     - ``uc_read_dirty_span``, ``stream_read_dirty_span``, ``uc6_mode_changes``
   * - Dirty victim written back through the write buffer
     - ``bzm_req_decide.c_dirty_eviction``
     - ``plru_writeback_victim``, ``rand_evict``, ``back_to_back_one_free_way`` and 13 other tests
   * - Requests of one group to one line keep their order in the replay queue
     - ``bzm_req_decide.c_group_line_order``
     - ``polled_flag_uc``, ``polled_flag_wt``, ``clean_walk_under_traffic`` and 30 other tests
   * - Miss held in T2 for up to 8 cycles for a freed entry
     - ``bzm_req_decide.c_miss_held``
     - ``held_miss_takes_freed_entry``, ``acquire_stream_long_fill``, ``counters_stream_exact`` and 10 other tests
   * - Every MSHR entry busy
     - ``bzm_mshr.c_entries_full``
     - ``uc1_stream_bw``, ``acquire_past_held_miss``, ``acquire_stream_long_fill`` and 10 other tests
   * - Read waits for the B of an earlier write to its line
     - ``bzm_axi_read.c_read_waits_write``
     - ``read_after_write_in_flight``, ``rand_evict``, ``back_to_back_one_free_way`` and 34 other tests
   * - Read served from the data of an eviction
     - ``bzm_axi_read.c_read_from_eviction``
     - ``read_forwarded_from_eviction``, ``forward_with_write_buffer_full``, ``clean_walk_under_traffic`` and 7 other tests
   * - Read served in part from an eviction, its other sectors read downstream
     - ``bzm_axi_read.c_read_part_from_eviction``
     - ``read_after_evict_partial``, ``evict_forward_partial``, ``evict_forward_two_splits`` and 9 other tests
   * - Downstream read of the sectors that a partly served read still needs
     - ``bzm_axi_read.c_rest_of_part_read``
     - ``read_after_evict_missing_sector``, ``evict_forward_partial``, ``read_after_evict_partial`` and 9 other tests
   * - R beat of a sector taken from the eviction dropped
     - ``bzm_axi_read.c_r_beat_dropped``
     - ``evict_forward_partial``, ``evict_forward_drop_error``, ``evict_forward_two_splits`` and 2 other tests
   * - **Scopes, merging and fences**
     -
     -
   * - Acquire with an empty wait answered at T2 without a slot
     - ``bzm_scope.c_acquire_at_t2``
     - ``uc2_acquire_latency``, ``acquire_stream_long_fill``, ``acquire_around_fill_return`` and 33 other tests
   * - Acquire waits in a fence slot on its counter
     - ``bzm_scope.c_acquire_in_slot``
     - ``acquire_scope_modes``, ``acquire_around_fill_return``, ``acquire_at_fill_return`` and 35 other tests
   * - DEVICE or SYSTEM acquire answered at T2 while narrower fills are pending
     - ``bzm_scope.c_acquire_past_narrow``
     - ``uc2_acquire_latency``, ``acquire_stream_long_fill``, ``acquire_around_fill_return`` and 23 other tests
   * - Conservative mode: an acquire counts fills of narrower scopes
     - ``bzm_scope.c_acquire_conservative_wait``
     - ``acquire_scope_modes``, ``rand_conservative``, ``reset_errors_traffic`` and 3 other tests
   * - No-merge mode: a read allocates beside an open entry it could have joined
     - ``bzm_req_decide.c_alloc_born_closed``
     - ``rand_nomerge``, ``uc6_mode_changes``, ``counters_stream_exact`` and 2 other tests
   * - Open entries of two scopes on one line
     - ``bzm_mshr.c_open_two_scopes``
     - ``counters_stream_exact``, ``fair_period_edge``, ``reset_errors_traffic`` and 14 other tests
   * - Second entry on a line: a read supersedes a narrower entry before its first beat
     - ``bzm_mshr.c_second_entry_before_beat``
     - ``second_entry_on_line``, ``superseded_mid_fill``, ``read_merges_past_superseded`` and 31 other tests
   * - Second entry on a line: a read supersedes a narrower entry after its first beat
     - ``bzm_mshr.c_second_entry_after_beat``
     - ``second_entry_on_line``, ``supersede_write_targets``, ``reset_first_cycle`` and 8 other tests
   * - Release with no counted write outstanding answered at T2
     - ``bzm_scope.c_release_at_t2``
     - ``release_queued_write``, ``clean_walk_under_traffic``, ``counters_alloc_exact`` and 31 other tests
   * - Release waits in a fence slot on its write count
     - ``bzm_scope.c_release_in_slot``
     - ``release_queued_write``, ``release_error_attribution``, ``clean_walk_under_traffic`` and 32 other tests
   * - Release waiting on a write-through, streaming or uncached write ends on its B
     - ``bzm_scope.c_release_done_by_b``
     - ``release_queued_write``, ``err_bresp``, ``clean_walk_under_traffic`` and 31 other tests
   * - Second release of a requester waits for the first to be answered
     - ``bzm_scope.c_release_waits_release``
     - ``release_limit``, ``clean_walk_under_traffic``, ``counters_alloc_exact`` and 25 other tests
   * - Fourth outstanding release of a requester held at the request port
     - ``bzm_req_front.c_release_held``
     - ``release_limit``, ``counters_alloc_exact``, ``rand_mixed``, ``rand_stall_extremes``
   * - 16 fences in flight
     - ``bzm_scope.c_fence_slots_full``
     - ``fence_slots_full``, ``acquire_stream_long_fill``, ``clean_walk_under_traffic`` and 27 other tests
   * - Fence at T2 waits for a free slot
     - ``bzm_scope.c_fence_waits_slot``
     - ``fence_slots_full``, ``acquire_stream_long_fill``, ``clean_walk_under_traffic`` and 27 other tests
   * - Acquire that T2 is sure to take enters S0 without a replay queue place
     - ``bzm_req_front.c_acquire_without_place``
     - ``fence_room_acquires_sent_back``, ``acquire_fences_queue_full``
   * - Replay or clean visit kept out of S0 while such an acquire waits for reads and writes to leave T1 and T2
     - ``bzm_req_front.c_acquire_drains``
     - ``acquire_fences_queue_full``
   * - **Epoch scrubber**
     -
     -
   * - Visit sets stale lines of its set to DIE scope
     - ``bzm_req_visit.c_scrub_demotes``
     - ``scrub_under_full_rate``, ``epoch_wrap_stale``, ``counters_alloc_exact`` and 9 other tests
   * - Sweep wraps from set 255 to set 0
     - ``bzm_req_visit.c_scrub_set_wrap``
     - ``scrub_under_full_rate``, ``epoch_wrap_stale``, ``scrub_epoch_wrap``
   * - Visit count wraps with the acquire epoch
     - ``bzm_req_visit.c_scrub_count_wrap``
     - ``scrub_under_full_rate``, ``epoch_wrap_stale``, ``scrub_epoch_wrap``
   * - Acquire epoch wraps from 65,535 to 0
     - ``bzm_scope.c_epoch_wrap``
     - ``scrub_under_full_rate``, ``epoch_wrap_stale``, ``scrub_epoch_wrap``
   * - **Clean walk**
     -
     -
   * - Drain waits for writes accepted before the walk
     - ``bzm_req_visit.c_clean_drain_wait``
     - ``clean_walk_under_traffic``, ``uc6_wb_exit_remote``, ``clean_walk_way_replaced`` and 5 other tests
   * - Drain waits for entries that hold write targets
     - ``bzm_req_visit.c_clean_entries_wait``
     - ``uc6_mode_changes``
   * - Second visit of a way, after the first looked up its line's policy
     - ``bzm_req_visit.c_clean_revisit``
     - ``clean_walk_status``, ``clean_walk_way_replaced``, ``clean_walk_under_traffic`` and 9 other tests
   * - Line replaced between the two visits of its way, passed by the second
     - ``bzm_req_visit.c_way_replaced``
     - ``clean_walk_way_replaced``
   * - Dirty line written back by the walk
     - ``bzm_req_visit.c_clean_write_back``
     - ``clean_walk_status``, ``uc6_wb_exit_remote``, ``clean_walk_under_traffic`` and 9 other tests
   * - Walk visit finds no free write buffer entry and visits again
     - ``bzm_req_visit.c_clean_waits_wb``
     - ``clean_walk_under_traffic``, ``clean_walk_way_replaced``, ``stream_read_dirty_span`` and 4 other tests
   * - Acquire or release taken into S0 ahead of a walk visit
     - ``bzm_req_front.c_fence_passes_visit``
     - ``acquire_during_walk``, ``port_acquire_scrub_and_clean_visit``, ``fence_room_clean_walk`` and 11 other tests
   * - Acquire or release taken into S0 while the walk holds S0 for a write buffer entry
     - ``bzm_req_front.c_fence_passes_hold``
     - ``acquire_in_visit_hold``, ``port_acquire_in_visit_hold``, ``acquire_walk_buffer_busy`` and 6 other tests
   * - Completion waits for the B of the walk's write-backs and of evictions before its last visit
     - ``bzm_req_visit.c_clean_finish_wait``
     - ``clean_walk_status``, ``clean_walk_way_replaced``, ``uc6_wb_exit_remote``
   * - Register write restarts a running walk
     - ``bzm_req_visit.c_walk_restarted``
     - ``clean_walk_status``, ``mode_change_in_flight``, ``rand_mode_change``, ``uc6_mode_changes``
   * - **Fair admission**
     -
     -
   * - Credit used by a grant to a queued request
     - ``bzm_fair.c_credit_grant``
     - ``fair_credit_lapse``, ``fair_credit_catch_up``, ``uc4_fairness`` and 3 other tests
   * - Credit used by a miss that allocates at T2
     - ``bzm_fair.c_credit_direct``
     - ``rand_fair_period``
   * - Credit used in the cycle of a period end
     - ``bzm_fair.c_credit_used_at_period_end``
     - ``fair_credit_lapse``, ``fair_period_edge``
   * - Credits lapse at a period end
     - ``bzm_fair.c_credit_lapsed``
     - ``fair_credit_lapse``, ``fair_credit_catch_up``, ``fair_period_edge``, ``rand_fair_period``
   * - Credits earned and applied
     - ``bzm_fair.c_credit_earned``
     - ``fair_credit_catch_up``, ``fair_credit_lapse``, ``acquire_past_held_miss`` and 3 other tests
   * - Credits earned in the cycle of a period end, and dropped
     - ``bzm_fair.c_credit_earned_at_period_end``
     - ``fair_period_edge``
   * - Replay queue full
     - ``bzm_fair.c_replay_queue_full``
     - ``fair_queue_full``, ``rand_full_queues``, ``clean_walk_under_traffic`` and 26 other tests
   * - **Write buffer and registers**
     -
     -
   * - Write buffer full
     - ``bzm_wb.c_wb_full``
     - ``write_buffer_full``, ``forward_with_write_buffer_full``, ``clean_walk_under_traffic`` and 27 other tests
   * - Write buffer full with a read forwarded from an eviction
     - ``bzm_wb.c_wb_full_forward``
     - ``forward_with_write_buffer_full``, ``uc6_mode_changes``, ``uc6_wb_exit_remote`` and 2 other tests
   * - Region table change committed by REGION_CTRL
     - ``bzm_csr.c_region_commit``
     - ``region_commit``, ``register_map``, ``acquire_around_fill_return`` and 94 other tests
   * - Interrupt raised from ERR_STATUS
     - ``bzm_csr.c_irq``
     - ``err_fill_slverr16``, ``err_poison_drop``, ``err_bresp``, ``err_bresp_eviction``
   * - Failed-write table cleared through FWT_CTRL
     - ``bzm_csr.c_fwt_clear``
     - ``read_waits_on_failed_write``, ``err_fwt_full``, ``err_bresp``, ``err_bresp_eviction``
   * - Counters cleared through CNT_CTRL
     - ``bzm_csr.c_counter_clear``
     - ``counters_exact``, ``counters_alloc_exact``, ``acquire_around_fill_return`` and 92 other tests
   * - **Corner cases of the requirements**
     -
     -
   * - Acquire ordered in the cycle after its fill completes
     - ``bzm_scope.c_acquire_fill_before``
     - ``acquire_at_fill_return``, ``acquire_around_fill_return``, ``clean_walk_under_traffic`` and 27 other tests
   * - Acquire ordered in the cycle its fill completes
     - ``bzm_scope.c_acquire_fill_same``
     - ``acquire_at_fill_return``, ``acquire_around_fill_return``, ``clean_walk_under_traffic`` and 25 other tests
   * - Acquire ordered in the cycle before its fill completes
     - ``bzm_scope.c_acquire_fill_after``
     - ``acquire_at_fill_return``, ``acquire_around_fill_return``, ``clean_walk_under_traffic`` and 26 other tests
   * - Partial write joins an entry whose fill is in flight
     - ``bzm_req_decide.c_write_joins_fill``
     - ``write_target_evicted``, ``clean_walk_under_traffic``, ``counters_alloc_exact`` and 16 other tests
   * - Partial write waits for a fill of its sector
     - ``bzm_req_decide.c_write_waits_fill``
     - ``partial_write_on_fill``, ``clean_walk_under_traffic``, ``counters_alloc_exact`` and 32 other tests
   * - Fill beat merged around the bytes of a partial write
     - ``bzm_data_fill.c_fill_around_partial_write``
     - ``write_target_evicted``, ``clean_walk_under_traffic``, ``counters_alloc_exact`` and 22 other tests
   * - Every way of a set pinned by pending fills, with a miss to the set waiting
     - ``bzm_req_decide.c_miss_set_pinned``
     - ``pinned_set``, ``fair_blocked_credit``, ``rand_evict``, ``uc6_wb_exit_remote``
   * - Target table full while MSHR entries are free
     - ``bzm_mshr.c_targets_full_entries_free``
     - ``target_table_full``
   * - Read waits for a target slot while MSHR entries are free
     - ``bzm_req_decide.c_miss_waits_target``
     - ``target_table_full``
   * - SLVERR on a fill with 16 merged targets (entry side)
     - ``bzm_mshr.c_error_fill_16_targets``
     - ``err_fill_slverr16``
   * - SLVERR on a fill with 16 merged reads outstanding (port side)
     - ``tb.slverr_fill_16_reads``
     - ``err_fill_slverr16``
   * - **Invariants of the requirements**
     -
     -
   * - Each target is answered exactly once, on a fill with 16 targets
     - ``bzm_mshr.c_fill_16_targets``
     - ``uc3_hot_merge``, ``polled_flag_wt``, ``read_then_own_write``, ``target_table_full``
   * - At most one merge-open entry per line and scope, with two scopes open
     - ``bzm_mshr.c_open_two_scopes``
     - ``counters_stream_exact``, ``fair_period_edge``, ``reset_errors_traffic`` and 14 other tests
   * - No acquire acknowledged while an older entry of its scope or wider is pending
     - ``bzm_scope.c_acquire_in_slot``
     - ``acquire_scope_modes``, ``acquire_around_fill_return``, ``acquire_at_fill_return`` and 35 other tests
   * - No fill overtakes the write-back of its line, kept per byte: a downstream
       read takes no byte that an earlier write of its line still holds
     - ``bzm_axi_read.c_read_waits_write``
     - ``read_after_write_in_flight``, ``rand_evict``, ``back_to_back_one_free_way`` and 34 other tests
   * - **Errors**
     -
     -
   * - Unknown op, reserved scope, or read or write with an empty mask
     - ``bzm_req_decide.c_bad_request``
     - ``bad_requests``, ``counters_stream_exact``, ``fair_period_edge`` and 21 other tests
   * - SLVERR on a fill
     - ``bzm_axi_read.c_rresp_slverr``
     - ``err_fill_slverr16``, ``err_poison_drop``, ``poison_dirty_sectors`` and 2 other tests
   * - SLVERR on the fill of a superseded entry that handed write targets over:
       its write targets are answered OKAY with the successor's status
     - ``bzm_mshr.c_write_ok_after_older_error``
     - ``supersede_wt_answer_follows_fill``, ``supersede_wt_fill_error``, ``supersede_fill_error``
   * - SLVERR on the fill that carries write-target bytes: a read target of the
       superseded entry whose half holds them gets the error
     - ``bzm_mshr.c_read_error_from_chain``
     - ``supersede_wt_answer_follows_fill``
   * - A write answered with an error has no effect, and a write answered OKAY
       is seen by later reads
     - no point: the scoreboard checks it on every read
     - every test with fill errors
   * - A write that touches a valid sector waits for a pending fill of its line
       instead of joining it
     - ``bzm_req_decide.c_write_waits_valid_sector``
     - ``write_target_spans_valid_sector``
   * - DECERR on a fill
     - ``bzm_axi_read.c_rresp_decerr``
     - ``err_fill_decerr_stream``, ``rand_errors``, ``reset_errors_traffic``
   * - Read of a poisoned sector
     - ``bzm_req_decide.c_poisoned_read``
     - ``err_fill_slverr16``, ``poison_dirty_sectors``, ``evicted_line_reads_fail`` and 3 other tests
   * - Partial write into a poisoned sector is answered with an error and
       writes nothing
     - ``bzm_req_decide.c_poisoned_partial_write``
     - ``write_into_poisoned_sector``, ``write_target_spans_valid_sector``,
       ``poison_dirty_sectors``
   * - A write that must fetch and touches a valid sector lets the fill go
       first and writes all its bytes afterwards
     - ``bzm_req_decide.c_write_fetch_first``
     - ``write_error_on_valid_sector``
   * - Full-sector write to a poisoned sector clears the poison
     - ``bzm_req_decide.c_poison_cleared``
     - ``err_fill_slverr16``, ``rand_errors``, ``read_waits_on_failed_write``, ``reset_errors_traffic``
   * - Eviction of a poisoned dirty sector drops it
     - ``bzm_req_decide.c_poison_dropped``
     - ``err_poison_drop``
   * - BRESP error
     - ``bzm_wb.c_bresp_error``
     - ``err_bresp``, ``err_bresp_eviction``, ``err_fwt_full`` and 7 other tests
   * - Release answered with error after a BRESP error
     - ``bzm_scope.c_release_error``
     - ``err_bresp``, ``release_error_attribution``, ``err_fwt_full`` and 2 other tests
   * - BRESP error with a read waiting on it completes the read as a failed fill
     - ``bzm_axi_read.c_parked_read_fails``
     - ``read_waits_on_failed_write``, ``queued_read_after_failed_write``, ``evicted_line_reads_fail`` and 2 other tests
   * - Read miss on a line in the failed-write table
     - ``bzm_req_decide.c_failed_write_read``
     - ``read_waits_on_failed_write``, ``err_bresp``, ``err_bresp_eviction`` and 2 other tests
   * - Failed-write table full
     - ``bzm_wb.c_fwt_full``
     - ``err_fwt_full``
   * - BRESP error with the failed-write table full (FWT_FULL)
     - ``bzm_wb.c_fwt_full_error``
     - ``err_fwt_full``
   * - Access to an unmapped register or write to a read-only one (PSLVERR)
     - ``bzm_csr.c_apb_error``
     - ``registers``, ``register_map``, ``region_commit``
   * - **Reset**
     -
     -
   * - Reset with nothing outstanding
     - ``tb.reset_idle``
     - ``reset_in_clean_walk``, ``smoke``, ``acquire_around_fill_return`` and 94 other tests
   * - Reset in mid-traffic, with requests outstanding and AXI transfers in flight
     - ``tb.reset_mid_traffic``
     - ``reset_mid_traffic``, ``reset_first_cycle``, ``reset_errors_traffic``
   * - Request accepted in the first cycle after a reset from idle
     - ``tb.request_first_cycle``
     - ``reset_in_clean_walk``
   * - Request accepted in the first cycle after a reset in mid-traffic
     - ``tb.request_first_cycle_traffic``
     - ``reset_first_cycle``, ``reset_mid_traffic``, ``reset_errors_traffic``
   * - Reset during a clean walk
     - ``bzm_req_visit.c_reset_in_walk``
     - ``reset_in_clean_walk``
   * - **Region policies changed under traffic**
     -
     -
   * - Write-back to write-through
     - ``tb.policy_wb_wt``
     - ``uc6_mode_changes``, ``clean_walk_under_traffic``, ``clean_walk_way_replaced``, ``uc6_wb_exit_remote``
   * - Write-back to streaming
     - ``tb.policy_wb_stream``
     - ``uc6_mode_changes``, ``stream_read_dirty_span``, ``uc6_wb_exit_remote``
   * - Write-back to uncached
     - ``tb.policy_wb_uc``
     - ``uc6_mode_changes``, ``rand_mode_change``, ``uc6_wb_exit_remote``, ``uc_read_dirty_span``
   * - Write-through to write-back
     - ``tb.policy_wt_wb``
     - ``uc6_mode_changes``, ``rand_mode_change``, ``mode_change_in_flight``
   * - Write-through to streaming
     - ``tb.policy_wt_stream``
     - ``uc6_mode_changes``, ``rand_mode_change``
   * - Write-through to uncached
     - ``tb.policy_wt_uc``
     - ``uc6_mode_changes``, ``rand_mode_change``
   * - Streaming to write-back
     - ``tb.policy_stream_wb``
     - ``uc6_mode_changes``, ``mode_change_in_flight``
   * - Streaming to write-through
     - ``tb.policy_stream_wt``
     - ``uc6_mode_changes``, ``rand_mode_change``
   * - Streaming to uncached
     - ``tb.policy_stream_uc``
     - ``uc6_mode_changes``
   * - Uncached to write-back
     - ``tb.policy_uc_wb``
     - ``uc6_mode_changes``, ``mode_change_in_flight``
   * - Uncached to write-through
     - ``tb.policy_uc_wt``
     - ``uc6_mode_changes``, ``rand_mode_change``
   * - Uncached to streaming
     - ``tb.policy_uc_stream``
     - ``uc6_mode_changes``, ``rand_mode_change``
   * - **Merge modes changed under traffic**
     -
     -
   * - Scoped to conservative
     - ``tb.mode_scoped_conservative``
     - ``uc6_mode_changes``
   * - Scoped to no merging
     - ``tb.mode_scoped_nomerge``
     - ``uc6_mode_changes``, ``rand_mode_change``
   * - Conservative to scoped
     - ``tb.mode_conservative_scoped``
     - ``uc6_mode_changes``, ``rand_mode_change``
   * - Conservative to no merging
     - ``tb.mode_conservative_nomerge``
     - ``uc6_mode_changes``
   * - No merging to scoped
     - ``tb.mode_nomerge_scoped``
     - ``uc6_mode_changes``, ``mode_change_in_flight``
   * - No merging to conservative
     - ``tb.mode_nomerge_conservative``
     - ``uc6_mode_changes``, ``rand_mode_change``
   * - **Drops**
     -
     -
   * - Drop of a dirty sector writes it back
     - ``bzm_req_decide.c_drop_dirty``
     - ``drop_dirty_sector``, ``drop_write_error``, ``drop_waits_read_target`` and 2 other tests
   * - Drop of a clean valid sector
     - ``bzm_req_decide.c_drop_clean``
     - ``drop_remote_refetch``, ``rand_drop``
   * - Drop of a line that is not present
     - ``bzm_req_decide.c_drop_absent``
     - ``drop_absent_line``, ``rand_drop``
   * - Drop of the last valid sectors of a line, which keeps its way
     - ``bzm_req_decide.c_drop_last_sector``
     - ``drop_in_clean_walk``, ``rand_drop``
   * - Drop of a poisoned dirty sector, dropped without a write
     - ``bzm_req_decide.c_drop_poison``
     - ``drop_poisoned_sector``
   * - Drop waits in the replay queue for a pending entry of its line
     - ``bzm_req_decide.c_drop_waits_entry``
     - ``drop_waits_read_target``, ``rand_drop``
   * - Drop with nothing to write completes without AXI traffic
     - ``bzm_wb.c_drop_empty_done``
     - ``drop_absent_line``, ``drop_remote_refetch``, ``drop_poisoned_sector``, ``rand_drop``
   * - Drop with nothing to write waits for the B of an older write of its line
     - ``bzm_wb.c_drop_empty_waits``
     - ``drop_absent_line``, ``rand_drop``
   * - Drop answer waits for the response port
     - ``bzm_wb.c_drop_answer_stalled``
     - ``rand_drop``
   * - BRESP error on a drop's write
     - ``bzm_wb.c_drop_b_error``
     - ``drop_write_error``
   * - **A read and a later write to the sectors it fetches**
     -
     -
   * - Streaming read of half a line waits for the held B of a write to
       sector 2, and a write to sector 0 follows from the reader, its group or
       another group. A write of the reader's group is answered and issued
       after the read's last R beat, and the read returns the bytes from
       before it
     - ``bzm_req_decide.c_write_waits_fill``, ``bzm_axi_read.c_read_waits_write``
     - ``own_order_stream_b_held``
   * - The same streaming rounds with the read's AR held by ARREADY low
     - ``bzm_req_decide.c_write_waits_fill``
     - ``own_order_stream_ar_held``
   * - The same streaming rounds with an error on the held B. The
       read is answered with an error and no AR, and a write of the reader's
       group is answered after that B
     - ``bzm_axi_read.c_parked_read_fails``, ``bzm_req_decide.c_write_waits_fill``
     - ``own_order_stream_b_error``
   * - Uncached read of half a line waits for the held B of a write to
       sector 2, and a write to sector 0 follows from the reader, its group or
       another group. A write of the reader's group is answered and issued
       after the read's last R beat, and the read returns the bytes from
       before it
     - ``bzm_req_decide.c_write_waits_fill``, ``bzm_axi_read.c_read_waits_write``
     - ``own_order_uc_b_held``
   * - The same uncached rounds with the read's AR held by ARREADY low
     - ``bzm_req_decide.c_write_waits_fill``
     - ``own_order_uc_ar_held``
   * - The same uncached rounds with an error on the held B. The
       read is answered with an error and no AR, and a write of the reader's
       group is answered after that B
     - ``bzm_axi_read.c_parked_read_fails``, ``bzm_req_decide.c_write_waits_fill``
     - ``own_order_uc_b_error``
   * - Write-through read of half a line waits for the held B of a write to
       sector 2, and a write to sector 0 follows from the reader, its group or
       another group. A write of the reader's group is answered and issued
       after the read's last R beat, and the read returns the bytes from
       before it
     - ``bzm_req_decide.c_write_waits_fill``, ``bzm_axi_read.c_read_waits_write``
     - ``own_order_wt_b_held``
   * - The same write-through rounds with the read's AR held by ARREADY low
     - ``bzm_req_decide.c_write_waits_fill``
     - ``own_order_wt_ar_held``
   * - The same write-through rounds with an error on the held B. The
       read is answered with an error and no AR, and a write of the reader's
       group is answered after that B
     - ``bzm_axi_read.c_parked_read_fails``, ``bzm_req_decide.c_write_waits_fill``
     - ``own_order_wt_b_error``
   * - **Protocol model counterexamples**
     -
     -
   * - A DIE read of a write-back line evicted with sector 0 dirty and its B
       held is served from the eviction and fills, and its answer is held by
       i_rsp_ready low. A DEVICE read of the same chunk allocates and waits,
       because the only downstream read served with eviction data is held. The
       B fails, the DEVICE read is answered with an error and no AR, and the
       DIE read returns the evicted and the fetched bytes (M8)
     - no point: the test checks the answers and CNT_ALLOC at the ports
     - ``model_case_failed_fill_over_filled``
   * - A DIE read fills a write-back line and its answer is held by i_rsp_ready
       low. A DEVICE read of the same chunk misses, and its fill returns
       SLVERR. The DEVICE read gets an error and the DIE read the written bytes
       (M8 with an R error)
     - no point: the test checks the answers at the ports
     - ``model_case_read_error_over_filled``
   * - A drop of chunk 1 of a fully dirty write-back line has its B held, and
       the line is then evicted with sectors 0 and 1. Reads of both chunks
       issue no AR until the drop's B, are then served from the eviction with
       its B still held, and return the dropped and the evicted bytes (M9)
     - no point: the AXI memory model checks the order of the AR and the
       drop's write, and the test checks the data
     - ``model_case_read_behind_drop``

A cover point of one unit is a cover property in the assertion section of that
unit, named after the module and its label (``bzm_scope.c_fence_slots_full``).
Where the state lies between units, or at the ports, the testbench counts the
point itself (``tb.reset_mid_traffic``) and the harness writes the counts of
every run to a ``.points`` file beside its coverage data. ``make coverage`` sums
both over the regression list and prints every point of
``dv/tests/cases/cover_points.list`` with its count. It fails, naming the point,
when a listed point is never reached or is missing from the data. A point of a
feature that is not yet built may stand in the known-issues list with its
reason, where it is reported on every run and does not fail it.
``build/coverage/point_runs.txt`` gives the runs that reach each point, and the
last column of the table was taken from it. The rows of the partly served reads
and of fences ahead of the walk come from a later ``make coverage`` than the
others.

The three points of an acquire meeting its fill are taken in the fence engine,
where the acquire is ordered at T2 one cycle after, in the cycle of, or one
cycle before the completion of a fill of its scope or wider. At the ports,
``acquire_around_fill_return`` moves the acquire's acceptance over the cycles
around the fill's last R beat.

Four directed tests reach points that the list did not reach before, and each
checks its outcome against the scoreboard and its own expected data:

* ``forward_with_write_buffer_full`` evicts a dirty line with its B held, fills
  the other 15 write buffer entries with write-through writes held at B, and
  reads the evicted line from the eviction data without an AXI read.
* ``second_entry_on_line`` lets a DEVICE or SYSTEM read meet a DIE entry of its
  line before its first beat and after 1 to 3 beats, and checks the data of
  both entries and of later hits.
* ``reset_in_clean_walk`` resets the slice while CLEAN_BUSY is set, with a read
  waiting at the port, and checks that CLEAN_BUSY and the region table read
  their reset values and that traffic afterwards checks clean.
* ``fair_period_edge`` runs hot-spot reads with every entry busy under
  FAIR_PERIOD values of 4, 5 and 6, around the five cycles that credits take to
  compute, so that at 5 they are ready in the cycle of the next period end.

We checked that the point check fails. In a copy of the tree, the condition of
``bzm_wb.c_fwt_full`` was made false and ``bzm_scope.c_epoch_wrap`` was deleted.
``make coverage`` on the copy passed every test of the list and then failed,
naming ``c_fwt_full`` as never reached and ``c_epoch_wrap`` as missing. It also
named ``bzm_req_decide.c_alloc_born_closed``, whose first form could not be
reached in no-merge mode and was corrected afterwards. With the ``.points``
files taken out of that run's data, the check failed again and named all 23
testbench points as missing.

Drops are scored by the reference model in two ways. When a drop is answered,
memory must hold, for every byte of its named sectors, a value that a read
accepted with the drop could return, because every earlier write of the line
has had its B and the dirty bytes were written. A read of a remote line
accepted after a drop's answer must return a value no older than the remote
writes made before the drop was accepted. A release must come after the
answer of every drop its requester issued before it, and may carry an error
only if one of them did. ``+drop_mix=N`` adds drops with weight N to the
generated traffic of every random test whose mix sets none, and ``rand_drop``
uses weight 10 with remote lines and every policy.

We checked that the drop checks fail, on copies of the tree with a deliberate
fault each (test bugs, not in the product). With the drop's write-back removed,
``drop_dirty_sector`` stops on ``bzm_req_decide.a_drop_writes_dirty``. With the
answer offered before the drop's own B, the scoreboard fails
``drop_dirty_sector`` on the memory bytes of the sector, and
``drop_absent_line`` and ``rand_drop`` stop on
``bzm_wb.a_drop_freed_once_answered``. With the drop's write-back left out of
the clean walk's completion, CLEAN_BUSY falls about 1,000 cycles after the
region change while the drop's B is held, which ``drop_in_clean_walk``
reports.

Every run of the regression list starts from random initial register and RAM
contents, in the Verilator build and in the simulator build. Both are compiled
with ``-x-initial unique``, and the harness passes ``+verilator+rand+reset+2``
with a seed taken from the run's seed. Reset then clears the control state,
and the tag walk clears the tag array. Of the unit testbenches, only the register
block's passes the same option. The others start from zero under Verilator and
from unknown values under the simulator.

Regression
----------

``make test`` runs the unit testbenches on three seeds under both simulators and
the regression list ``dv/tests/cases/regress.list`` (directed and random tests on
fixed seeds, with response and AXI backpressure, errors, reset in mid-traffic and
requests in the first cycle after reset). Tests that fail for a known reason
are listed in ``dv/tests/known_issues.list``; they are reported on every run and
do not fail it.

``dv/tb/run_tests.sh`` runs ``-j`` tests at once, every core by default, and
starts the longest cycle budgets first. The make targets pass ``JOBS`` to it and
to the Verilator builds, and CI sets ``JOBS`` to the number of cores.

Initial state
~~~~~~~~~~~~~

Every top-level run starts from a random initial state. The testbench hands
``+verilator+rand+reset+2`` and ``+verilator+seed+N`` to the model after the
command line, so a seed given there cannot replace N. Every register and every
word of the macro models, which have no initial contents, then starts random.
The simulator's build of the testbench takes the same two options. N is the
run's initial-state seed and is separate from the test seed:

* ``run_tests.sh`` draws a base seed from ``/dev/urandom`` for each regression
  and prints it. Each run's N is derived from the base, the test name and the
  test seed, so the runs of one regression start differently, and so do those of
  the next regression.
* A run started by hand, by ``make uc1``, ``uc4`` or ``uc5``, or by the mutant
  runner draws its own N.

Every log begins with ``initial state: random, seed N``. A run fails when the
model does not report random reset with seed N, or when ``o_rsp_data`` is all
zeros or all ones before the first clock edge, which is what a start from zeros
or from ones gives (a random start sets about half of its 512 bits). Under
``run_tests.sh`` a run also fails when its log does not show the seed it was
given. A run is replayed as follows:

* one run: ``Vbzm_top +test=NAME +seed=S +cycles=C +init_seed=N``, the line that
  ``run_tests.sh`` prints under every failure and keeps beside the log
  (``LOG.cmd``);
* a whole regression: ``make test INIT_SEED=B`` (or ``make coverage``) with the
  printed base seed B;
* a use-case target: ``make uc4 INIT_SEED=N``, which gives every run that N.

Replaying ``uc4_fairness_all_groups`` on seed 1 with N = 1154812641 gave the
same log line for line (37,706 cycles), apart from the word that says the seed
was given rather than drawn. A list of four runs replayed from its base seed gave
identical logs. Different values of N changed nothing but the initial-state lines
in ``plru_writeback_victim`` (N = 101 and 202) and in the first load of use case
4, whose five runs with drawn seeds gave exactly the figures in the table below.

The unit testbenches do not follow this. Their Verilator runs start from zeros,
except the register block's, which starts random from its test seed, and their
simulator runs start from X.

Replacement
~~~~~~~~~~~

The tree-PLRU state and victim choice have their own testbench
(``dv/unit/plru``, ``make unit-plru``). Its model keeps, for each node of the
tree over the 16 ways, which child was touched last, and finds the victim by
going the other way wherever that side holds a candidate. Candidates are the
unpinned invalid ways if there are any, otherwise the unpinned ways. The model
never reads the state bits, so it holds for any encoding. A node is unknown
after a clear until a touch passes through it, and the check then accepts every
way the unknown nodes allow. Directed touch orders, each way alone unpinned or
invalid, all ways pinned, and 20,000 random steps over pins, invalid ways, hits,
allocations and clears give about 18,000 checks with a single allowed victim,
each of the 16 ways among them.

At the top level, ``plru_writeback_victim`` fills one write-back set with 16
dirty lines, touches them in a seeded order, and then writes 48 further lines of
the set, each of which writes one line back. The line seen on AW must be one
that the same model allows. The state left by the tag walk is unknown to the
test, so all 2^15 start states are carried and those that disagree with an
eviction are dropped. The run fails when none is left.

Replay service
~~~~~~~~~~~~~~

The replay queue has its own testbench (``dv/unit/fair``, ``make unit-fair``),
written from the interface specification's section "Replay service". It plays
T2 two cycles after each take by S0, as the pipeline does, and keeps a model of
the queue in push order with each request's wake condition. A request is ready
in the model when it is queued, not in flight, its wake level is true and no
earlier queued request holds it back. The checks are:

* every request that stays ready is taken within 36 cycles in which S0 takes a
  replay (RQ_ENTRIES + 1, the specification's bound);
* no other slot is taken twice during one such wait;
* an offer names a queued request that is not in flight, with its own payload,
  in the slot it was first offered from, and never one held back by line order;
* the queue drains to 35 free slots once every level is true.

Three directed storms fill the queue with 34 requests and a watched one, all
waiting on a wake level that is false, and then raise every level at once. T2
completes only the watched request and re-arms each other one on
``WAKE_ORDER``, whose level is always true, as soon as it returns, which is as
often as the pipeline allows. The storms run with S0 always open, open in half
the cycles, and with the watched request held back by an earlier request of its
line and group that T2 completes. In the first the watched request is taken
after exactly 36 replay cycles, which is the bound. A random phase of 40,000
cycles follows, over four lines, reads, writes and releases, every wake level
toggling and a reset in the middle.

Two directed cases check that the service order leaves the order rules alone. A
write and then a read of one line and group, and two releases of one
requester, are queued. T2 sends the earlier request back six times with its
level true, and the later one must not be taken before the earlier one has left
the queue. Both planted faults below were applied to a copy of the tree and run
with ``make unit-fair``:

======================================================  ==========================================
planted fault                                           outcome
======================================================  ==========================================
a re-armed slot keeps its age                           all three storms fail, the watched request
                                                        is never taken
line order read from the age (a slot is held back only  both order cases fail, and the random phase
by older slots of its ``ahead_r``)                      offers held-back requests
======================================================  ==========================================

Reset
~~~~~

``reset_mid_traffic``, ``reset_errors_traffic`` and ``reset_first_cycle`` reset
the slice under random traffic with fills, hits and write-backs in flight, for 1
to 20 cycles, with requests already waiting at the port. The first must be
accepted in the first cycle ``o_req_ready`` is high after the tag walk.
``reset_first_cycle`` offers nine more back to back behind it (misses of each
policy, writes, a hit on a line just written, acquires and a release), and then
a read that is served from an eviction. The three tests share the set-up in
``dv/tb/traffic.cpp``.

Superseding, request port and clean walk
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests follow the interface specification's sections "Superseding",
"Request port", "Reset" and "Leaving write-back". The AXI trace they share
records every burst with its ARID, ARUSER, sectors, AR cycle and last beat.

Superseding (``dv/tb/tests_superseding.cpp``). In most of these tests a DIE
read allocates the older entry on an absent line, and its fill is stopped after
its first beat for 200 cycles. A DEVICE or SYSTEM read of the line is then
accepted a few cycles after that beat, and it must issue its own AR with its
scope on ARUSER, covering the older entry's sectors, before the older fill's
last beat. ``supersede_wide_read_early``, ``supersede_with_write_targets`` and
``supersede_case_p4`` move the acceptance over the cycles around the beat and
fail unless offsets 1, 2, 3 and 8 were reached.

* ``supersede_wide_read_early``: write-through and write-back lines. On
  write-through lines a remote write is released and acquired at the read's
  scope first, so the wide read must return the remote data, the older entry's
  targets its own fill, and the line stays fresh with the newer data.
* ``supersede_with_write_targets``: a partial write-back write joins the older
  entry as a write target (CNT_MERGE must count it). The wide read comes from
  the writer's group and must see the write, and memory holds it after the
  line is evicted.
* ``supersede_dirty_sector``: a whole-sector write leaves one sector dirty,
  and the wide read of that half is accepted before the first beat or 2 or 8
  cycles after it. It must return the dirty bytes, and the eviction must write
  them back.
* ``supersede_fill_error``: SLVERR is forced on the older or on the newer fill.
  An error on the older fill fails only its read targets and poisons nothing.
  An error on the newer fill fails its target, leaves the older read targets,
  whose half holds no write-target bytes, without error, and poisons the line
  until whole-sector writes clear it. The older write target takes the newer
  fill's status, and it and the older read target are answered only after the
  newer fill's last beat. CNT_RD_ERR rises by one per round.
* ``supersede_wt_fill_error`` and ``supersede_wt_answer_follows_fill``: a
  partial write W allocates the older entry O, a DEVICE read supersedes it
  with N, and SLVERR falls on O or on N, with either fill released first. W
  must be answered OKAY exactly when N's fill succeeds. In the second test a
  DIE read of W's sector joins O after W and must get an error in every round,
  later reads of another group and of the writer must see W or get N's poison,
  and after the set is evicted memory must hold W's bytes when W was answered
  OKAY and the old bytes when it was not.
* ``supersede_case_p4``, ``supersede_case_p5`` and ``supersede_case_p6``: the
  three counterexamples of the pipeline model, with both orders of the two
  fills forced by holding their R beats. In P5 and P6 the write's WRITE_ACK
  must not come before the last beat of the newest entry of the chain (and in
  P6 neither must the DEVICE read's answer), so the writer's later read follows
  the unanswered write and must still see it.
* ``supersede_around_last_beat``: the older fill's four beats come back to
  back, and a DEVICE or SYSTEM read of the line is accepted from 7 cycles
  before to 3 cycles after its last beat, so the read's point of order meets
  that beat in the same cycle and on either side. The older targets get their
  own fill and the line ends fresh with the newer data. It passes on the
  release before the change too, and was seen to fail with
  ``+corrupt_every=7``.
* ``supersede_random_errors`` (seeds 1 to 5, 7, 8, 11 and 17): every requester sends reads,
  writes, acquires and releases at all three scopes to 12 write-back and
  write-through lines in two sets, with fills of 40 to 400 cycles out of
  order. At each AR the next AR of that line gets SLVERR with a chance of one
  in four, so errors fall on the older and on the newer of two overlapping
  fills. The run fails unless at least 20 overlapping fills and both kinds of
  error occurred, and the error counters and ERR_STATUS.RD_ERR must match the
  injected bursts. On the present release each seed gives about 87 overlapping
  fills and about 20 errors of each kind. The scoreboard accepts an error
  response on any line that has had a failed fill, so the precise error rules
  are checked by the directed tests, while the scoreboard's check of writes
  answered with an error (see Scoreboard of writes below) runs on every seed.

Scoreboard of writes. Every byte that a read returns must come from a
version that the visibility rule allows, and a write answered with an error
is no such version. It neither explains a read nor raises the lower bound of a
later read of its group. When a byte matches only writes that are not yet
answered, the scoreboard keeps the claim and fails the read once every one of
those writes has been answered with an error. A write answered OKAY raises the
lower bound of every read accepted after the answer, so such a read must
return it or a newer value until another write overwrites it. Reads answered
with an error are accepted on any line that has had a failed fill, so a write
answered OKAY whose bytes are later poisoned is caught only when a read after
the eviction returns older bytes. Each run prints the number of read bytes that
waited for the answer of their write and how many of them failed.

We checked that this check fails on the slice before the change, which
answers W with an error when only O's fill fails. A copy of that release's RTL
was built with the present testbench. ``supersede_wt_fill_error``,
``supersede_fill_error`` and ``supersede_wt_answer_follows_fill`` failed on it
with the scoreboard's own errors (a read that returned the bytes of a write
answered with an error) besides the tests' expected status, and of seeds 1 to
30 of ``supersede_random_errors`` seeds 4, 5, 7, 8, 11 and 17 failed on the
scoreboard alone. Those seeds joined the regression list. On the present RTL
all 30 seeds pass, and so do seeds 1 to 24 of ``rand_errors``.

The same check failed seed 8 of ``rand_errors``, where a write joined a
pending entry for one sector and wrote another, dirty sector at once, and a
read returned those bytes before the fill failed. A write now joins a pending
entry only when the entry fetches every sector the write touches and none of
them is valid, and otherwise waits, so seed 8 passes and joined the
regression list. ``write_target_spans_valid_sector`` runs that case directly:
the spanning write must wait for the held fill and a read of the valid sector
queues behind it. After the failed fill the spanning write covers part of a
poisoned sector, so it is answered with an error, and the queued and later
reads of the valid sector return the earlier write. On a copy of the RTL
without the join rule, both ``write_target_spans_valid_sector`` and seed 8 of
``rand_errors`` failed with the scoreboard's error for a read that returned
the bytes of a write answered with an error.

``write_error_on_valid_sector`` covers a write that must fetch one sector of
a present line and also touches a valid, dirty sector. Such a write used to
write the valid sector at T2, so with SLVERR on the fill it was answered with
an error while reads returned its bytes there. It now starts the fill with a
quiet head target, waits for that entry, and passes T2 again once the line
holds every sector it touches. The test passes and left the known-issue list.

``write_into_poisoned_sector`` fails a fill to poison a line, clears sector 1
with a whole-sector write, and then sends a write that covers part of the
poisoned sector 0 and part of sector 1. It checks the error answer, that no
AR or AW was issued for it, that sector 1 still holds the earlier write and
sector 0 still reads with an error, and that a whole-sector write of sector 0
then clears the poison. On a copy of the RTL before these two rules, both
``write_error_on_valid_sector`` and ``write_into_poisoned_sector`` fail (the
second because the write is answered OKAY and its bytes appear in sector 1),
while seeds 1 to 10 of ``rand_errors`` still pass there, so the random error
tests alone do not catch either case. On this tree, seeds 1 to 30 of both
``rand_errors`` and ``supersede_random_errors`` pass at 60,000 cycles.

``write_past_stream_copy`` leaves sector 0 of a line valid and clean with
sector 1 invalid (a whole-sector write in write-back, then the clean walk when
the region turns streaming). A streaming read of both sectors copies sector 0
into its entry and fetches sector 1, whose fill is held, and a streaming write
of sector 0 follows. A read accepted after the write's answer must return the
written bytes. On a copy of the RTL in which a write does not wait for copied
sectors, the write is answered while the fill is held, the later read merges
into the entry and returns the old copy, and the test fails on the scoreboard
and on its own check. It passes on this tree, where the write waits for the
entry.

The scoreboard knows which sectors a failed fill may have poisoned (every
sector of a burst with an error, until a whole-sector write answered OKAY
after it). It allows an error answer for a write on such a line, and it
treats every write answered OKAY as binding for later reads in every sector,
so a partial write into a poisoned sector that was answered OKAY and then
dropped at eviction fails the next read of the refetched line.

Request port (``dv/tb/tests_port.cpp``). While the harness holds
``i_req_valid`` high, the cycles in which a request is accepted are exactly the
cycles in which ``o_req_ready`` is high, so the tests read the ready rule from
the acceptance cycles.

* ``port_back_to_back``: all-hit reads and whole-chunk writes on 128 dirty
  lines are offered in every cycle for 20,000 cycles, and every cycle must
  accept one. After a reset, 64 misses waiting at the port must be accepted in
  64 consecutive cycles from the first ready cycle.
* ``port_ready_held``: the response port is held not ready for 600 cycles
  under hit traffic, and later 188 misses meet 128 held fills. Acceptance must
  stop in both cases, and every request must be answered once.
* ``port_first_cycle_after_reset``: counting the first cycle after reset as
  cycle 0, ready must first rise in cycle 257, a waiting acquire must be
  accepted then and answered in cycle 262, and seven reads behind it must be
  accepted one per cycle.
* ``port_release_stage``: a fourth release and the request behind it are
  accepted in consecutive cycles and then nothing is accepted for 300 cycles.
  An acquire right behind the release leaves the stage first and is answered
  within 8 cycles. A write that waits in the stage while its region turns from
  write-through to write-back keeps the policy of its acceptance and reaches
  memory.
* ``port_reset_after_accept``: a read, two writes and an acquire accepted 0 to
  3 cycles before reset must leave no answer, AXI transfer or cache data behind.

Acquires around set visits and an APB access across reset
(``dv/tb/tests_port_review.cpp``):

* ``port_acquire_in_visit_hold``: every write buffer entry is held by a
  write-through write whose B memory holds back, and region 6 leaves
  write-back with a dirty line in set 0, so the walk waits for an entry. A read
  hit offered then must stay unanswered while the Bs are held, and a DIE, a
  DEVICE and a SYSTEM acquire offered behind it must each be answered within 8
  cycles of acceptance. CLEAN_BUSY must read 1 during the wait and clear after
  the Bs are released.
* ``port_acquire_scrub_and_clean_visit``: in each of 48 rounds a walk is
  restarted, wide acquires bring the acquire epoch to one short of a multiple
  of 128, and the acquire that makes a scrubber visit due is followed after 0
  to 7 idle cycles by a DIE acquire. No fill is pending, so each of the 6,192
  acquires must be answered within 8 cycles of acceptance. Which visit stood
  in S0 ahead of an acquire cannot be seen at the ports, so the offsets are
  swept. The test fails unless CLEAN_BUSY reads 1 after at least half of the
  rounds.
* ``apb_setup_in_reset``: the setup phase of an access is driven in the last 1
  to 4 reset cycles and its access phase from cycle 0. PREADY must be low in
  cycle 0 and high in cycle 1, with PSLVERR low. Reads of ID and FAIR_PERIOD
  must return zero, and writes of IRQ_ENABLE, CTRL and REGION_CTRL(5) must
  leave the register at its reset value.

On the tree before fences passed the clean walk's hold, seed 1 of
``port_acquire_in_visit_hold`` fails with its first acquire answered 372 cycles
after acceptance and the other two not accepted while the Bs are held. Seed 1
of ``port_acquire_scrub_and_clean_visit`` fails there with acquires answered up
to 11 cycles after acceptance, and ``apb_setup_in_reset`` stops on the APB
assertion in cycle 1. All three pass on this tree with seeds 1 to 3, where the
slowest acquire of the second test is answered after 8 cycles.

The harness drives ``i_req_valid`` low during reset, so a request held valid
through reset is not tested.

Clean walk bound (``clean_walk_bound``, ``dv/tb/tests_walk.cpp``, seeds 1 and
2). Every set holds twelve dirty lines of a write-back region and four clean
lines of another. The region becomes write-through with no write in flight, so
the drain ends in the fifth cycle after the access phase. Reads and
whole-chunk writes of the other region are then aimed at the set whose line the
walk last wrote back, so ways the walk has looked up are replaced before its
second visit in every set. Whether a given replacement fell between the two
visits of its way cannot be seen at the ports. The test keeps out acquires,
response stalls and more misses than MSHR entries, takes the write buffer's
entry lifetime L as the B latency (40 cycles) plus 16, and adds L + 3 cycles for
each run of 14 or more writes in flight. CTRL.CLEAN_BUSY must clear within
32,768 cycles plus L of the drain's end, and memory must hold every dirty line
of the region by the time it reads 0. Reads of the lines afterwards are judged
by the scoreboard. Bank and tag-write conflicts with the traffic's fills are
not counted out, because they cannot be seen at the ports.

On the release before these changes the directed superseding tests other than
``supersede_around_last_beat`` fail, because the wider read waits for the
started fill or the write targets. ``port_first_cycle_after_reset`` and
``port_release_stage`` fail there because ready first rises in cycle 256 and a
fourth release waits at the port, and ``clean_walk_bound`` fails because
CLEAN_BUSY clears before the B of an eviction of a dirty line made during the
walk. All of them pass on this tree. Seed 2 of
``supersede_random_errors`` and of ``clean_walk_bound`` runs on the simulator
build, the rest under Verilator.

``supersede_random_errors``, ``port_ready_held`` and ``port_reset_after_accept``
pass on that release as well. They were seen to fail with ``+corrupt_every=41``,
which flips a bit of every 41st R beat without telling the scoreboard. With
every 40th beat the flipped beats of ``port_ready_held`` all fell on a sector it
never reads, and it passed. ``port_back_to_back`` was seen to fail when fills
returned during the miss stream after reset, which is why those fills take 200
cycles. The bound check of ``clean_walk_bound`` was
seen to fail with the bound set to 4,000 cycles.

Drops, write answers and the port stage
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These directed tests are written from the interface specification's sections
"Drops", "Superseding", "Errors" and "Acquires and releases", and from the
design review's cases. They drive the ports only and check the answers, the AXI
traffic and memory themselves, besides the scoreboard.

===============================  ===============================================================
test                             check
===============================  ===============================================================
``drop_pending_fill``            a drop from another group waits for the pending fill that
                                 carries a write target into its sector, writes the sector back
                                 before its answer, and leaves no dirty copy that an eviction
                                 could write over a later remote write
``drop_write_through_b``         a drop of a valid write-through sector is not answered before
                                 the B of an earlier write of it, and a read behind the drop
                                 issues its AR only after that B and returns the write
``drop_read_behind_writeback``   reads of a dropped dirty sector, from the dropper's group and
                                 another, are not answered and read no memory before the B of
                                 the drop's write-back, then return the bytes from a new fill
``drop_poisoned_write``          a drop of a poisoned sector (after a partial write into it was
                                 refused, or after a write whose fill failed) sends no AW and
                                 has no error, the second case counts a poison drop, and a
                                 read after it returns memory without the written bytes
``drop_behind_read_target``      a drop waits for a read that takes the dropped sector from the
                                 array, which still returns the written sector
``werr_handover_status``         one or three write targets handed over to a superseding entry
                                 stay unanswered until its fill ends and take its status, with
                                 SLVERR on the older fill, the newer fill or both, and later
                                 reads and memory after an eviction agree with that status
``write_spans_valid_sector``     a write across a fetched and a valid sector whose fill fails
                                 is not answered before the fill, and its bytes in the valid
                                 sector are seen exactly when it is answered OKAY
``acquire_in_visit_hold``        an acquire accepted while the clean walk holds S0 for a write
                                 buffer entry is answered within 8 cycles, and likewise without
                                 the walk
``acquire_during_walk``          DEVICE and SYSTEM acquires 0 to 6 cycles apart, with no fill
                                 pending, are answered within 8 cycles of acceptance before and
                                 during a clean walk of 512 dirty lines with scrubber visits
===============================  ===============================================================

Each test was seen to fail on the slice without the change it covers. The drop
tests fail there because op 4 is an unknown op, and they are listed as known
issues until the drop is in the slice. ``werr_handover_status`` failed before
the write answer change in the rounds where only the older fill fails, and
``write_spans_valid_sector`` failed because the write joined the pending entry
and its bytes stayed in the valid sector although it was answered with error.
Both pass with the change on seeds 1 to 4. ``acquire_in_visit_hold`` failed
before fences passed the clean walk's hold, with the acquire unanswered 300
cycles after its acceptance. ``acquire_during_walk`` failed there too, with 137,
158 and 148 of 512 acquires late during the walk on seeds 1 to 3 (worst 84
cycles) against at most 5 cycles before it. Both pass with the change on seeds
1 to 4, and the slowest acquire during the walk is then answered after 6
cycles.

The replay service bound is counted in cycles in which S0 is open to a replay,
which the ports do not show, and whether T2 sends a request back cannot be
forced from them, so the bound has no test at the top level. The unit
testbench of the replay queue (``make unit-fair``) holds the test of requests
sent back with their wake condition true.

Acquires behind full queues, read-after-evict and counter timing
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These directed tests are written from the interface specification's sections
"Acquires and releases", "Epoch scrubber", "Leaving write-back", "Where
requests meet", "Errors" and "Registers". They time every check in cycles at
the ports. The AXI memory model takes a B latency of its own (``b_latency``)
for the read-after-evict cases.

===================================  ===============================================================
test                                 check
===================================  ===============================================================
``acquire_replay_full``              44 to 50 write-through writes, one per cycle with every B
                                     held, take the write buffer and fill the replay queue, and a
                                     DEVICE acquire right behind them, with no read sent and no AR
                                     issued, is answered within 8 cycles of its acceptance; behind
                                     up to 49 it must be accepted before any B returns
``acquire_walk_buffer_busy``         the same rounds of 48 writes during a clean walk of 1,024
                                     dirty lines, with DEVICE and SYSTEM acquires, each answered
                                     within 8 cycles of its acceptance
``acquire_fences_waiting``           a SYSTEM acquire, while 15, 16 or 20 DEVICE acquires wait on
                                     a held DEVICE fill, is answered within 8 cycles of acceptance
``acquire_fences_queue_full``        the same with 16 to 20 DEVICE acquires waiting and 48
                                     write-through writes held in the write buffer and the replay
                                     queue, for an acquire that the port takes while all this is
                                     held
``acquire_behind_queued_releases``   a DEVICE acquire, while two to five requesters each have a
                                     second release waiting for their first behind 45 held
                                     write-through writes, is answered within 8 cycles of
                                     acceptance when the port takes it while all this is held
``acquire_entries_full``             DEVICE and SYSTEM acquires, while every MSHR entry waits on a
                                     held DIE fill and 8 more reads wait for an entry, are answered
                                     within 8 cycles of acceptance
``acquire_past_release_limit``       DEVICE and DIE acquires pass a fourth release of another
                                     requester waiting in the port stage and are answered within 8
                                     cycles of acceptance
``read_after_evict_partial``         reads of the written first half of 16 lines whose sectors 0
                                     and 1 are dirty, right after a read of a 17th line of the set
                                     evicts one, are answered OKAY with the written bytes, and a
                                     read of an evicted line before the B of its write-back (B
                                     latency 1,000, R latency 40), also when that B is SLVERR
``read_after_evict_whole``           the same with all four sectors dirty
``read_after_evict_missing_sector``  a read of sectors 2 and 3 of the evicted line, which the
                                     eviction does not hold, returns memory's bytes before the
                                     eviction's B, from an AR that the AXI model checks against the
                                     eviction, and a read of sectors 0 and 1 then returns the
                                     written bytes
``counter_write_error_timing``       CNT_WR_ERR read with its setup phase one, two and three cycles
                                     after a B with SLVERR or DECERR leaves it out, then includes
                                     it, and a CNT_CTRL clear keeps a B error of its access phase
                                     and drops one of the cycle before
``counter_event_timing``             CNT_RD_BYTES_LO, CNT_WR_BYTES_LO and CNT_ACQ_STALL read one
                                     and two cycles after an R beat, a W beat or an acquire's
                                     answer, and during an acquire's wait, equal the port events
                                     up to the second cycle before the setup phase. CNT_RD_ERR,
                                     CNT_MERGE and CNT_ALLOC are checked only where their event
                                     cannot have happened yet (before the last R beat, before
                                     T2) and where it must have (by the answer, by the AR)
``poisoned_write_waits_for_drop``    with every write buffer entry held, a DROP of the poisoned
                                     first half of a line waits, a partial write-back SYSTEM write
                                     of another group to its poisoned second half waits behind
                                     it, and after the Bs the drop is answered OKAY without an AW,
                                     the write with error and no effect, the second half still
                                     reads with error and the first half returns memory
===================================  ===============================================================

The acquire tests make the wait empty by construction. Either no read is sent
and no AR is issued in the run, or every pending fill is narrower than the
acquire. The specification's bound also covers an acquire before whose answer a
request accepted after it allocates a fill of the acquire's scope or wider;
these tests leave that case out. They keep ``i_rsp_ready`` high and leave out of
the 8 cycles those in which another fence answer is taken, as the specification
counts them. The events of CNT_RD_ERR, CNT_MERGE and CNT_ALLOC lie inside the
slice, so the ports bound their cycle without fixing it.

``acquire_fences_queue_full`` passes every round, also the one with 20 waiting
acquires. There 16 DEVICE acquires take the fence slots, the next three are sent
back into the replay queue places kept for acquires, and the last waits in the
port stage for a place, because its wait is not empty. The SYSTEM acquire
accepted behind it leaves the stage ahead of it and enters S0 without a place.

The tests below take the case of acquires sent back for a fence slot further.
Memory answers every R 400 cycles after its AR and every B 400 cycles after the
last W beat, and the response port is always ready. An acquire is judged only
while no fill it would wait for can be pending at the ports, from the cycle
before its acceptance to the cycle after its 8-cycle deadline.

==================================  ================================================================
test                                case
==================================  ================================================================
``acquire_wait_sent_back``          a DEVICE read, 16 DEVICE acquires on its fill, 48 full-mask
                                    write-through writes, three more DEVICE acquires sent back for
                                    a slot, and ten cycles later a SYSTEM acquire with an empty
                                    wait, answered within 8 counted cycles
``acquire_wait_sent_back_held``     the same with every B held and the R 3,000 cycles after its AR
``acquire_wait_no_sent_back``       the same without the three sent-back acquires
``acquire_wait_sweep``              1 to 4 acquires sent back, 0 to 12 idle cycles, two or three
                                    empty-wait acquires back to back, DIE fill with DEVICE and
                                    SYSTEM acquires and DEVICE fill with SYSTEM acquires; every
                                    waiting acquire answered after the last R beat of its fill
``acquire_wait_port_full``          the same with 5 or 6 sent back, so two acquires wait in the
                                    port stage for a place; the empty-wait acquire must be accepted
                                    while the fill is pending (listed failure)
``acquire_wait_random``             writes behind held Bs near a full replay queue, fence slots
                                    kept busy by acquires on long fills and acquires of every
                                    scope at random, against the reference model
``acquire_mode_at_acceptance``      a DEVICE acquire held in the port stage behind a full
                                    acknowledgment queue while CTRL.MERGE_MODE is written waits by
                                    the mode of its acceptance
``acquire_mode_boundary``           a CTRL write between scoped and conservative with its access
                                    phase in cycle w, and a SYSTEM acquire accepted in w-2 to w+3
                                    with a DEVICE fill held: up to w it waits by the old mode,
                                    from w+1 by the new one
``acquire_mode_accepted_before``    an acquire sent back for a slot and ordered after a mode
                                    write waits by the mode of its acceptance, in both directions
                                    and between no merging and code 3
``rand_acquire_mode``               reads of random scopes on varied latency, acquires of every
                                    scope and mode writes of all four codes at random times
==================================  ================================================================

``acquire_wait_port_full`` fails and stands in the known-issues list. With five
or six acquires sent back, three wait in the kept places and two in the port
stage, so ready is low and the empty-wait acquires are accepted only once the
fill ends (260 of 260 judged acquires in ``make tb-test``). Once accepted, every
one is answered within 5 counted cycles.

Evicted-data, fence burst, register edge and poison variants
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests take the same rules into cases that the tests above leave out.
To evict one chosen line, a test reads 16 new lines of its set with their
fills held, so that they pin every way, and then returns the fills.

==============================  ====================================================================
test                            check
==============================  ====================================================================
``forward_write_before_read``   a write to the first half of an evicted line whose sectors 0 and 1
                                were dirty, of sector 0 whole or of a few bytes of sector 1, is
                                answered before the eviction's B, and a read of the first half then
                                returns the written bytes over the evicted ones, with one AR of the
                                line, for sectors 2 and 3
``forward_second_eviction``     with every B taking 3,000 cycles, a line evicted twice is read after
                                the second eviction. When that eviction holds sector 0 only, the
                                read waits for the first eviction's B, which holds sector 1, and
                                is then answered before the second B from an AR of sectors 1 to 3.
                                When it holds sectors 0 and 1, the read is answered before either B
``forward_after_drop``          a drop of an evicted line that writes nothing is answered only after
                                the eviction's B, and a read of another group ordered after it is
                                served from the eviction before that B, also when the drop has
                                waited in the replay queue for a forwarded read's entry
``forward_behind_drop_write``   a line evicted with sectors 0 and 1 dirty gets a way again by a write
                                of sector 0. A drop of the first half then writes sector 0 back
                                behind the eviction, and a read of the first half waits for both
                                Bs and reads downstream after the drop's B. A drop of sector 1
                                alone writes nothing, and a read of sector 1 is served from the
                                eviction before its B
``forward_many_groups``         six DIE reads of six groups, asking for dirty bytes, invalid bytes or
                                both of a line evicted with sectors 0 and 3 dirty, give one AR of
                                sectors 1 and 2, five merges and one allocation, and a later DEVICE
                                read of the line filled at DIE gives one more such AR, all answered
                                before the B
``acquire_mixed_queue``         27 to 30 writes, drops and reads behind queued writes wait in the
                                replay queue behind 16 held writes, a release waits in the port
                                stage, and eight acquires of mixed scope with releases between them
                                follow back to back; every acquire that the port takes while the
                                Bs are held is answered within 8 counted cycles
``acquire_burst_empty_wait``    48 acquires of mixed scope offered one per cycle, then again with
                                releases between them, each answered within 8 counted cycles
``acquire_walk_fence_burst``    during a clean walk whose write-backs find every write buffer entry
                                held, six acquires and six releases back to back in each round,
                                each acquire answered within 8 counted cycles
``counter_clear_edges``         CNT_CTRL clears swept across the beats of a fill, of a write and
                                across an acquire's answer; CNT_RD_BYTES, CNT_WR_BYTES and
                                CNT_ACQ_STALL then count exactly the events from the access phase
                                up to the second cycle before each read's setup phase
``write_error_registers``       CNT_WR_ERR takes the B errors of an eviction and of a drop's own
                                write one cycle after the B; an ERR_STATUS.WR_ERR clear swept
                                across a B error keeps it from the cycle before the access phase
                                on; FWT_CTRL returns the old count one cycle after a clear's access
                                phase and zero from two cycles after, and a read miss of a cleared
                                line accepted in the access phase goes downstream
``poison_behind_drop_cover``    behind a queued drop of the first half of a poisoned line, a write
                                covering sector 2 whole and sector 3 in part is refused and leaves
                                both poisoned, a partial write of the dropped half fetches it, and
                                a full-mask write of the second half clears its poison
``poison_behind_queued_write``  behind a queued full-mask write-through write of a poisoned line, a
                                partial write-back write of its second half from another group is
                                refused and a partial write of its first half lands on the
                                write-through data
==============================  ====================================================================

Forwarding corners and register rules
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests were written from the interface specification and the top-level
ports alone. The forwarding tests sweep a B, with and without an error, across
the start of a forward, and the register tests check each rule of "Registers" at
the cycles around its boundary.

================================  ===================================================================
test                              check
================================  ===================================================================
``forward_b_sweep``               the B of a partly dirty eviction (sectors 1, 0 and 1, 0 and 3, or
                                  all) placed at every offset from 6 cycles before a read of the line
                                  to 6 after its AR; every read returns the written and memory bytes,
                                  a forward reads only the sectors the eviction lacks, and a later read
                                  hits
``forward_b_error_sweep``         the same with SLVERR on the B; a read accepted with or after the B
                                  fails without an AR, a read whose AR left before the B keeps the
                                  evicted data
``forward_split_bresp_error``     four reads of four groups forwarded with the fill held and SLVERR
                                  on the B meanwhile stay OKAY with the right data, WR_ERR, the
                                  failed-write table and CNT_WR_ERR take the error; with an R error on
                                  a fetched or dropped beat every read fails and the sectors are
                                  poisoned, a partial write is refused, a whole-sector write clears
                                  its own sector only
``forward_waiting_bresp_error``   a read waiting for the forward engine whose B fails gets an error
                                  without an AR; a line evicted wholly dirty is served at once
``forward_engine_b_sweep``        OKAY and SLVERR Bs from 6 cycles before to 16 after a waiting read
                                  gets the forward engine
``forward_two_evictions``         ten patterns of an older and a newer eviction of one line, reads of
                                  every sector and both halves, with the older B after 0 to 1,500
                                  cycles; data is the newest, no AR leaves before the older B when the
                                  older eviction holds a sector the newer lacks, and memory ends with
                                  the newest bytes
``forward_two_evictions_error``   SLVERR on the older or the newer B; memory ends, per sector, with the
                                  newest write-back that succeeded
``forward_three_evictions``       three write buffer entries of one line, with the same checks
``forward_write_during_split``    a write of the reader's group that lands during a forward waits for
                                  the fill, and only the later read sees it, also when the B fails
``forward_scope``                 forwarded reads at DEVICE and SYSTEM and a DEVICE acquire; ARUSER
                                  carries the read's scope
``forward_fwt_full``              with the failed-write table full, a read forwarded before its B keeps
                                  its data, one after the B is issued as usual, and one waiting for the
                                  engine fails without an AR; FWT_FULL is set
``rand_evict_partial``            three sets of 20 write-back lines and write-through lines, 85% partial
                                  writes, partial reads, drops and fences, R and B latencies changed
                                  every 1,500 cycles and 8% BRESP and RRESP errors on a quarter of the
                                  lines, checked by the reference model; the run fails unless forwarded
                                  reads and both error kinds occurred
``reg_rules_reset_values``        every register reads its reset value after a reset from a random
                                  state and after a second reset that follows writes, errors and events
``reg_rules_unlisted_bits``       bits outside the fields read 0 and ignore writes, in every register
``reg_rules_counter_read``        reads with setup 1, 2 and 3 cycles after an R beat, a W beat, a B
                                  error and an acquire's answer return exactly the events up to the
                                  second cycle before the setup phase
``reg_rules_counter_clear``       CNT_CTRL clears one cycle before, in and after the cycle of each such
                                  event; a write of 0 clears nothing
``reg_rules_counter_internal``    CNT_ALLOC, CNT_MERGE, CNT_RD_ERR and CNT_POISON_DROP, whose events are
                                  not seen at the ports, obey the read and clear rules at one cycle,
                                  and each group's read miss counts in its own CNT_ALLOC only
``reg_rules_err_status``          a write of 1 to WR_ERR swept from 3 cycles before to 1 after a B
                                  error, per-bit clears, ``o_irq``, and RD_ERR, POISON_DROP and FWT_FULL
``reg_rules_fwt_clear``           FWT_CTRL reads around a clear; read misses of a failed line accepted
                                  from 2 cycles before to 1 after the access phase; B errors from 1
                                  cycle before to 1 after it
================================  ===================================================================

``reg_rules_fwt_clear`` first expected a read miss accepted in the cycle before
the clear's access phase to find the cleared line, and the slice issued it
downstream. The specification then said only that misses accepted from the
access phase on no longer find the lines. Because the table is looked up at the
downstream read issue, no earlier than the third cycle after acceptance, it now
states the boundary of the cycle before the access phase, and the test checks
that boundary. A miss accepted two cycles before the access phase still finds
the line in this test, whose pipeline is idle.

The forwarding tests accept either outcome for a B in the very cycle a forward
starts, which the ports do not show. In the sweeps that tie falls one cycle
apart for an OKAY and an SLVERR B (offset 5 against 6 in ``forward_b_sweep``
with every sector dirty). We have not traced this to the RTL.

The specification gives the cycle in which ERR_STATUS takes its event only for
WR_ERR, so the clear edges of RD_ERR, POISON_DROP and FWT_FULL are not tested,
and the snapshot rule of the byte counters' high halves, which needs 2^32 bytes
of traffic, is checked only as a high half of 0.

Fair admission
--------------

Use case 4 (``uc4_fairness``) runs the hot-spot load of the reference document
on fair contention resolution for input-buffered ATM switches (section 3.2):
even groups read eight hot lines at every scope and odd groups spread over 256
lines each, all in the streaming region. Every 4,096 cycles we read CNT_ALLOC of
each group and compute each group's share by water-filling as the interface
specification defines it (section "Fair admission"). The counters are read one
after another, so group g's window is shifted by 2g cycles, and the testbench
follows the counter lag exactly.

Each of the 64 requesters holds a queue of ready reads. A requester keeps six
reads either ready or accepted and unanswered, and makes a new read as soon as
one is answered, so 384 reads are live against 128 entries. The request port is
fed in a fixed round-robin order over the requesters. In a cycle with the port
free, it takes the oldest ready read of the first requester after the last one
served that has one.

The testbench decides in every cycle, for every group, whether the group has a
read waiting for an entry:

* A read is live from the cycle it can first be offered (the cycle after it is
  made) through the cycle of its answer.
* An AXI read is in flight from its AR handshake through its last R beat. The
  last beat is matched to the oldest burst in flight of the same ARID and line.
* A live read waits in a cycle unless an AXI read of its line is in flight whose
  ARUSER scope is its own or wider. A read served from the cache never waits.
  The load only reads, in the streaming region, so no line is allocated, no read
  is served from the cache and the testbench treats every live read as a miss.
* A group is backlogged in a window when it has a waiting read in each of the
  window's 4,096 cycles. Its demand is then unbounded, and any other group's
  demand is its own allocations.

The test prints one table per window (group, backlogged, cycles without a
waiting read, share, allocations, deviation, allowance) and fails if any group's
allocations differ from its share by more than a tenth of the share, rounded up
to a whole allocation. A window with no backlogged group also fails the test,
because there every share equals the group's own allocations and the check
cannot fail. So does a window end with no more than 128 reads live. Before the
load starts, the judgement is run on nine windows built by hand and must put
exactly the expected groups outside the allowance (for example, with every group
backlogged, 130 allocations against 70 puts both groups outside and 110 against
90 puts neither, and with three groups backlogged beside idle groups at 10, a
level of 50 puts 40 and 60 outside).

``make uc4`` runs the test on seeds 1 to 5 with a 60,000-cycle budget, eight
windows each, and then the second load below on the same seeds:

====  ===============  ==============  ===================
seed  worst deviation  windows judged  backlogged groups
      (of the share)                   per window
====  ===============  ==============  ===================
1     3.5%             8 of 8          8 (the odd groups)
2     2.6%             8 of 8          8 (the odd groups)
3     2.9%             8 of 8          8 (the odd groups)
4     3.0%             8 of 8          8 (the odd groups)
5     2.9%             8 of 8          8 (the odd groups)
====  ===============  ==============  ===================

These figures are from the replay queue of 35 places.

No group window lies outside its allowance, so the target of at most 10% is met
on all five seeds. In every window the odd groups, and only they, are
backlogged. Reads of the hot lines are mostly covered by an AXI read of their
line at their scope or wider, so an even group has no waiting read for 2,065 to
3,554 cycles of each window, its demand is its own allocations and its share
cannot differ from them. The check therefore judges the split of the entries
among the odd groups against the entries the even groups leave, and does not
judge whether the even groups are held below a fair level. The load line of the
test gives 0.65 reads accepted per cycle, about 122 AXI reads in flight and
about 120 reads waiting for an entry on average.

The definition of a group's demand was changed twice before this result, with
the 10% target unchanged. The first form added to a group's allocations its
reads outstanding at the window's end, which counted reads that already had an
entry and saw only a snapshot of the backlog. The second counted a read as
waiting only from the cycle it was offered at the request port, where the load
held one read at a time, so no group was ever backlogged and the test judged
nothing. The present form counts the reads ready at each requester, and the load
was given per-requester ready queues to match.

The counters are checked against the ARs of each group's own lines. Between
window ends, a group's count must lie between its ARs and its ARs plus its
reads outstanding, because every entry issues one AR after it is allocated. The
hot lines are shared by the even groups, so only their sum is checked. After the
drain the counts must equal the ARs exactly.

Four directed tests free one entry at a time while every other entry is held:

* ``fair_credit_lapse``: four groups wait, and frees are spaced so that a
  period ends between any two allocations and several periods end with credits
  unused. Under the scheme every run of four allocations takes each group once,
  for FAIR_PERIOD of 1, 3, 16 and 64.
* ``fair_credit_catch_up``: one group takes three entries in a period while a
  second starts to wait, so the second must hold three credits and take the
  next three freed entries, where rotation alone would alternate. The period
  phase is not visible at the ports, so of two repetitions one must show this.
  A credit is spent when an entry is promised, but the count rises only at the
  allocation, so a period end between the two earns a fourth credit. The second
  group may therefore take the first five freed entries (four credits and its
  rotation turn), and the test fails at six. Seeds 4, 5, 7 and 8 show five.
* ``fair_blocked_credit``: one group waits on a set whose 16 ways are pinned by
  held fills. Credits are capped by backlog, so at most that group's four
  waiters' worth of freed entries can be kept from a second waiting group.
* ``fair_queue_full``: 56 reads of four groups wait, more than the 32 places
  the replay queue gives port requests, and each run of four allocations must still take each
  group once. A write, a release and two acquires that wait at the port behind
  the reads must be answered.

Every group backlogged
~~~~~~~~~~~~~~~~~~~~~~

A second load (``uc4_fairness_all_groups``) keeps all 16 groups backlogged, so
the even groups are judged as well. It is the same test with one change: the
even groups share 64 hot lines instead of 8, still at every scope. These are 192
pairs of line and scope, more than the 128 entries can cover at once, so every
even group always holds a read with no AXI read of its line in flight at its
scope or wider, while reads of different groups still meet on the hot lines and
merge. The windows and the counters are checked by the same code as under the
first load. In addition, a window fails when any group in it is not
backlogged, because the load exists to judge all 16.

====  ===============  ==============  ==================  ======================
seed  worst deviation  windows judged  backlogged groups   group windows outside
      (of the share)                   per window          the allowance
====  ===============  ==============  ==================  ======================
1     12.2%            8 of 8          16                  3 of 128
2     12.9%            8 of 8          16                  4 of 128
3     12.6%            8 of 8          15 or 16            2 of 128
4     12.4%            8 of 8          16                  4 of 128
5     11.7%            8 of 8          16                  4 of 128
====  ===============  ==============  ==================  ======================

These are the figures of ``make uc4`` on the replay queue of 35 places. The
target is missed on every seed. On seed 3 one group is not backlogged in one of
the eight windows, which the load also counts as a failure. The load gives 0.59
to 0.60 reads accepted per cycle, about 122 AXI reads in flight and about 192
reads waiting for an entry on average. With the queue of 32 places the worst
deviations were 11.7% to 15.5%, and the even groups averaged 134 to 136
allocations a window against 151 to 153 for the odd groups.

The figures above are for the replay queue in which a re-armed slot becomes the
youngest. The same ten seeds run with the earlier order, in which a re-armed
slot kept its age, and with the new one, from the same tree, gave these worst
deviations (``uc4_fairness_all_groups``, seeds 1 to 10, 60,000 cycles each):

=========================  ==========================================================  =====================
order                      worst deviation by seed                                     group windows outside
=========================  ==========================================================  =====================
re-armed slot keeps age    12.5, 12.0, 12.7, 13.1, 12.3, 12.6, 13.5, 11.9, 14.4, 11.3  37 of 1,280
re-armed slot youngest     11.7, 11.9, 12.7, 13.1, 15.5, 14.4, 13.5, 11.9, 11.0, 11.3  34 of 1,280
=========================  ==========================================================  =====================

Six seeds give the same figure to within 0.5 points, and the spread is of the
same size either way. A window with a group that is not backlogged occurred on
one seed with the earlier order and on three with the new one. The earlier table
of this section, measured before later changes of the slice, gave 10.4% to
13.6%.

We traced the shortfall on seeds 1 and 4 with counters at the request port and
in the admission unit, in a build that is not part of the tree:

* The port accepts the same number of reads from every group (1,381 to 1,384
  on seed 1, 1,372 to 1,376 on seed 4), as the testbench serves the requesters
  in a fixed rotation and none of them runs out of ready reads.
* Of these, the even groups merge 135 to 191 (10 to 14%) into pending entries
  and the odd groups 9 to 18. Over the run each group's allocations equal its
  accepted reads less its merged reads, exactly.
* The replay queue almost never holds a request waiting for an entry (141 to
  257 of 37,697 cycles per group on seed 1). About 97% of the allocations are made
  directly in T2, in acceptance order, and in all 73 periods of seed 1 every
  backlog was zero at the capture, so no group received a credit.
* Promised entries that were not used (``resv_drop``) numbered 2 in the whole
  run on seed 1, so credits lost that way do not explain the gap.

Every accepted miss that does not merge allocates once, so the admission can
only move an allocation into a later window by holding the miss, and it holds
about 33 misses at most (32 in the replay queue and one in T2). To bring the even
groups to their share, about 68 allocations a window would have to move from the
odd groups to the even groups, and the misses held back would have to grow by
that number in every window. No order of admission within this queue can close
the gap. We tried two wider backlogs, each counted over the whole period, and
kept neither (``make uc4`` and ``make uc1`` on the changed RTL):

=====================================  ================================  ==================
backlog that caps the credits          worst deviation, seeds 1 to 5     use case 1, seed 1
=====================================  ================================  ==================
misses that began to wait for an       14.5%, 12.4%, 11.7%, 14.2%,       0.899
entry, and waiters at the period       11.2%
start
as above, and direct allocations       12.2%, 14.0%, 11.3%, 12.2%,       0.625
                                       12.1%
=====================================  ================================  ==================

Credits that a group cannot spend on misses of its own only hold the other
groups back, which lowered the allocations of the second form from about 2,200
to about 1,820 a window without helping the even groups. The admission is
therefore left as specified, and the test stays in
``dv/tests/known_issues.list``. The shortfall is set by the number of reads the
even groups get through the request port and by how many of them merge, and
neither is decided by the admission unit.

Mode changes and counters
-------------------------

Use case 6 (``uc6_mode_changes``) walks two regions through every ordered pair
of the four policies and CTRL through every ordered pair of the three merge
modes, under random traffic with acquires, releases and remote writes. Remote
agents keep out of a region while it is write-back and, after it leaves
write-back, until CTRL.CLEAN_BUSY reads 0. The lines they write are never written
through the slice. ``uc6_wb_exit_remote`` takes a region with dirty lines out of
write-back under traffic, checks that CLEAN_BUSY is set at once and that the
slice and memory agree once it clears, and then hands the lines to a remote
agent.
``mode_change_in_flight`` holds a write in the replay queue while its region
turns write-back, and an entry born closed in no-merge mode while the mode
returns to scoped.
``acquire_mode_at_acceptance`` holds a DIE fill and, with ``i_rsp_ready`` low,
fills the response port's output register and the fence engine's
acknowledgment queue with six releases, so that a DEVICE acquire accepted behind
them waits in the port stage while CTRL.MERGE_MODE is written. An acquire
accepted in conservative mode or with code 3 must not be answered while the
fill is held after the write to scoped. One accepted in scoped mode must be
answered with the fill still held after the write to conservative, within 8
counted cycles of ``i_rsp_ready`` rising. The reference model takes the mode of
every acquire from its acceptance cycle. In a copy of the tree whose fence
engine reads the live mode at T2, the test failed in all three rounds, and the
reference model flagged the two rounds accepted in conservative mode or with
code 3.
``clean_walk_way_replaced`` pins 15 ways of a set with held fills, so that every
allocation in the set replaces the sixteenth way, which holds a dirty line of a
region that then leaves write-back. During the walk a stream of full-sector
write-back writes to new lines of the set replaces that way again and again, in
sets 0, 131 and 255 in turn. Each walk must end within 32,768 cycles, and the
dirty line, written back by its eviction, must be in memory once CLEAN_BUSY
reads 0. In set 255 the B of that eviction is held, and CLEAN_BUSY must stay set
until it is released. The assertion ``a_walk_bounded`` checks the bound of the
walk in its own counted cycles in every run.

Every counter is compared with a count that the testbench forms itself:

==========================  ======================================================
counter                     test and reference
==========================  ======================================================
CNT_ALLOC, CNT_MERGE        ``counters_stream_exact``: streaming reads on lines
                            owned by one group each, so every read either merges
                            or allocates an entry with one AR;
                            ``counters_alloc_exact``: every request type on
                            write-back and write-through lines owned by one group
                            each, without evictions, so every entry issues one
                            AR; ``counters_alloc_merge`` (directed)
CNT_ACQ_STALL               ``counters_stream_exact``: at most the cycles the
                            acquires were outstanding, and for one acquire on a
                            held fill at least the hold less 8 cycles
CNT_RD_BYTES, CNT_WR_BYTES  32 bytes per R or W beat, at the end of every random
                            test and after each request in ``counters_exact``;
                            ``uc1_stream_bw`` and ``uc5_hit_rate`` compare them
                            over their windows cycle for cycle, and
                            ``counters_stream_exact`` across a CNT_CTRL clear
                            under traffic
CNT_RD_ERR, CNT_WR_ERR      error bursts seen at the AXI port, in the random and
                            error tests
CNT_POISON_DROP             ``err_poison_drop``, ``poison_dirty_sectors``
==========================  ======================================================

Scopes and epochs
-----------------

Directed tests hold fills in the AXI memory model and count its reads per line,
scope and epoch. The memory model can hold the R beats of a line or an id, stop
a burst after a given number of beats, and hold the B of a line. It also flags
an AR of a line while a write to that line awaits B, unless the AR's sectors lie
outside the write's burst and a read of the line accepted before the write's AW
is still unanswered. That is the interface specification's rule for evictions
and write-through writes seen from the ports.

================================  ==================================================  =============
test                              checks                                              status
================================  ==================================================  =============
``line_freshness_sectors``        Dirty sectors make a DIE fill partial, then DEVICE  passes
                                  and SYSTEM reads take the rest of the line. At
                                  most one AR per line, scope and epoch, and none
                                  once a scope has filled.
``acquire_stream_long_fill``      48 acquires pass a DIE fill held over 400 cycles,   passes
                                  then every entry is held with misses queued.
                                  DEVICE and SYSTEM acquires are answered within 8
                                  cycles and DIE acquires wait.
``acquire_around_fill_return``    An acquire is accepted from about 7 cycles before   passes
                                  to 7 cycles after the last R beat of the fill it
                                  orders, and a later read returns the released
                                  remote value.
``read_waits_on_failed_write``    Reads parked behind an eviction or a write-through  passes
                                  write that ends in SLVERR get errors and no AR.
                                  Later reads get errors until the table is cleared
                                  and the line written whole.
``read_merges_past_superseded``   A writer's DIE read next to a superseded entry      passes
                                  returns its write, and the DEVICE read allocates a
                                  second entry at once.
``superseded_mid_fill``           A read supersedes an entry stopped after 1 to 3 of  passes
                                  its 4 beats and is answered while that entry is
                                  stopped. Swept from 6 cycles before to 8 after the
                                  first beat, the read supersedes at every offset.
                                  The older entry's targets get its whole fill, and
                                  the newer data stays in the array.
``supersede_write_targets``       A partial write-back write allocates E0, held or    passes
                                  stopped after 0 to 3 beats. A DEVICE read
                                  allocates E1 at once and takes over the write
                                  target, and in half of the rounds a SYSTEM read
                                  supersedes E1 too. Every read returns the
                                  write's bytes, in both fill orders.
``scrub_under_full_rate``         65,536 DEVICE acquires under all-hit traffic. Each  passes
                                  acquire is answered within 8 cycles, no hit line
                                  is fetched, and lines left alone over the epoch
                                  wrap miss.
``epoch_wrap_stale``              Lines filled in five consecutive epochs and read    passes
                                  at DEVICE once the epoch has wrapped to the middle
                                  one return the remote value.
================================  ==================================================  =============

The first review's literal case 3, a DIE fill of sectors 0 and 1 followed by a
DEVICE fill of sectors 2 and 3, cannot be made on the slice, because an
allocating entry fetches the whole stale part of its line. The test reaches
partial fills through dirty sectors instead.

The order of two events within one cycle cannot be seen at the ports.
``acquire_around_fill_return`` moves the acquire's acceptance over about 15
cycles around the last R beat and fails unless offsets -2 to +2 were all reached. The
acquire's T2 then meets the fill's completion in the same cycle, and in the
cycles on either side, for any difference of up to five cycles between the two
paths.

Coverage
--------

``make coverage`` runs the regression list on a coverage build and fails below
90% of the lines or branches of ``rtl/``. The macro models in ``rtl/macros`` are
simulation models of ASAP7 macros, not design, and are excluded, as are the
constant functions of the RAM wrapper that run only at elaboration; the reasons
are in ``dv/tb/coverage.vlt``.

Mutants
-------

The table ``dv/mutants/mutants.tsv`` was drawn once with 30 one-line faults by
``dv/mutants/draw.sh`` with shuf over the eight units' logic, 15 in control logic
and 15 in data paths, each with its fault from a fixed operator list and the test
that must catch it. They are deliberate test bugs: ``dv/mutants/run.sh`` applies
each to a copy of the RTL and never to the product.

Rows are only added later. ``draw.sh --add N`` collects the candidate lines of
the present RTL, shuffles them with the same random stream, skips lines already
in the table, places each new row in the class with fewer rows and numbers it
after the highest id. Without ``--add`` the script refuses to touch an existing
table.

``make mutants`` runs every row of the eight units. Rows run in parallel, each in
its own copy of ``rtl/`` with its own build folder and one compile job
(``MUTANT_JOBS`` rows at once, ``JOBS`` by default, so every core in CI). A row
passes only when its test fails on the mutant (a cycle watchdog counts) or when
``dv/mutants/waivers.tsv`` gives its reason. A survivor, a wall-clock time-out, a
build error and a row whose line is gone all fail the run, and so do more than
two waivers.

The first run of the whole table gave 24 killed and 6 survivors. The six, all
deliberate test bugs, now end as follows:

=====  ======  =====================================  ==========================================
id     unit    deliberate test bug                    outcome
=====  ======  =====================================  ==========================================
M01    req     victim way selection in the PLRU tree  killed by ``unit-plru``
M20    req     PLRU touch of a tree node              killed by ``unit-plru``
M11    req     fence term of the rule that holds a    killed by ``held_miss_takes_freed_entry``
               miss in T2
M27    axi     error flag of fill beats served from   killed by ``forwarded_read_failed_write``
               evicted data                           and by ``read_forwarded_from_eviction``
M23    axi     reset value of the fill hold flag      waived
M24    data    reset value of a bank pipeline flag    waived
=====  ======  =====================================  ==========================================

Notes on them:

* M11 makes the held miss give way to any request waiting in the port stage, not
  only to a fence. A fence therefore still passes at once, and
  ``acquire_past_held_miss`` (a DEVICE acquire offered behind a miss that holds
  T2 for an entry and a second miss, answered within 8 cycles of its acceptance)
  passes on the mutant as on the design. It stays in the regression as a check
  of use case 2. The mutant is caught by ``held_miss_takes_freed_entry``. With
  every entry waiting on a held fill, a miss holds T2 with misses behind it in
  T1, S0, both places of the port stage and at the port, and the request at the
  port must not be accepted before the R beat that frees the entry the held miss
  takes. The same test checks that the held miss is issued first, within 10
  cycles of that beat (the entry-lifetime budget of use case 1), and that the
  misses behind follow in acceptance order. ``uc1_stream_bw`` on the mutant gave 0.927 of the read
  bandwidth against 0.950 on the design, still above its target, so the fault
  costs bandwidth but no stated figure.
* M27 is caught by a read of a dirty line whose write-back waits for B: in
  ``read_forwarded_from_eviction`` both halves must come from the eviction data
  without an AXI read and without error. The table names
  ``forwarded_read_failed_write``, which landed for the same row first.
* M23 and M24 survived the whole regression list as it then stood (83 runs,
  each mutant built alone), the reset and eviction tests above among them. After
  reset the request port stays closed for the 256-cycle tag walk and the downstream
  interconnect is reset with the slice, so neither unit receives work while the
  reset value could matter. They are waived with these reasons in
  ``dv/mutants/waivers.tsv``. They are not proved equivalent: a proof needs the
  whole slice, since each unit alone can see work right after reset. We ran
  the equivalence checker on each unit alone from reset, the design against
  the mutant after synthesis (``make mutant-equiv-M23`` and
  ``make mutant-equiv-M24``, outside CI). It found a difference for both, and
  both counterexamples use traffic that the slice never offers: for M24 an
  access during reset and in the first cycle after it, which changes
  ``o_rdata``, and for M23 R beats offered during reset, which change
  ``o_araddr`` three cycles later. A check of the whole slice was not tried. A random initial state does
  not reach them either, because the reset sets both registers, and both
  survived ``rand_mixed`` from a random initial state in the run below.

M10 (the condition under which the target slot count changes in
``bzm_mshr_slots``) left the table when a timing change replaced its line: the
count now moves between registers held one below and one above it. The rule of
the table lets a row leave only for that reason or a failed build, and a later
draw only adds rows, so M31 was drawn with ``draw.sh --add 1`` on the tree of
its commit, in control logic to keep the halves even. It changes the read
bypass of the target table in ``bzm_mshr`` to act when the read and write
addresses differ (``table_raddr == table_waddr`` becomes ``!=``). The MSHR unit
testbench kills it in cycle 67, where its reference sees a target walked out of
order.

Since the runs start from random initial states, the whole table was run again.
Every row but M06 ended as before. M06 sets the valid bit of the data unit's
head command at reset, and ``rand_mixed`` catches it only when the command that
the head holds from the initial state does visible harm. On the simulator's
build it survived from seed 470713116 in the table run. Of eight seeds we then
tried it was killed from six (not from 11 and 470713116), against six of six on
the Verilator build, whose random start differs for the same seed.
``reset_mid_traffic`` killed it from all eight seeds on the simulator's build and
all six on Verilator's. After a reset in mid-traffic the head holds the last
real command, which the mutant issues again and so frees a write data slot
twice. The row now names that test. For the other rows the kill was seen from
one random initial state each, and from the fixed one of the earlier run; we did
not measure whether it holds from every initial state.

Every row's top-level test now starts from one fixed random initial state
(``MUTANT_INIT_SEED``, default 1), so a kill repeats from run to run. From that
state ``rand_mixed`` no longer catches M02, which makes a request waiting for a
write buffer entry wake only while the buffer is full. ``rand_full_queues`` keeps
the buffer full under traffic and catches it, and the row now names that test.

Since three replay queue places are kept for acquires, the queue runs full only
when acquires take those places, and ``rand_mixed`` no longer catches M22, which
subtracts a freed slot from the reported free count instead of adding it. The
replay queue's unit testbench now checks the reported free count against its
model of the queue in every cycle, which catches M22 in cycle 70, and the row now
names ``unit-fair``.

With this, the run gives 28 killed and 2 waived of 30.

Run times
~~~~~~~~~

Measured on the shared 8-core machine with at most three cores, while other jobs
kept its load average between 5 and 16:

============================  ==================================================  ==========
run                           command                                             wall clock
============================  ==================================================  ==========
mutant table, 30 rows         ``make mutants JOBS=3``                             400 s
regression list, 83 runs      ``dv/tb/run_tests.sh ... --no-sim -j 3``            30 s
Verilator build of the slice  ``make tb-build JOBS=3``                            72 s
coverage build and its runs   ``make coverage JOBS=3``                            205 s
============================  ==================================================  ==========

The coverage run was timed before the split of the AXI master into read and
write sides was picked up, the regression and the build after it, and the mutant
run on the latest tree with the fairness tests. Of the 30 mutant rows, 25 build
the whole slice with the simulator and 5 run a unit testbench. The mutant run
used 20 CPU minutes in all, so on eight idle cores it should take a few minutes.
That was not measured.

A whole ``.ci/run`` on a clean clone of this release (commit 4d84324), with an
empty home folder, on the 8-core machine (``JOBS`` 8) took 3,280 s while a layout
run and the protocol models shared the cores: lint and elaboration check of both
tops, the eight formal proofs, coverage of the slice (99.4% of lines, 99.3% of
branches, 131 of 131 cover points) and of the atomic unit (98.9%, 98.9%), the 30
mutant rows (28 killed, 2 waived), and ``make test`` with 309 regression runs of
the slice (307 passed, two listed known failures), the atomic unit's 112 runs
alone (all passed) and 13 in front of the slice. The commits after it change
documents only. A run on an earlier tree with the same steps took 3,188 s with
no other heavy job, with 296 regression runs of the slice (292 passed, four
listed known failures), the atomic unit's 108 runs alone (106 passed, two listed
known failures) and 13
in front of the slice. An earlier run took 2,728 s while a layout run, two synthesis runs, the
protocol models and a proof shared the cores: lint and elaboration check of the
slice and the atomic unit, the eight formal proofs, coverage of the slice with
its 129 cover points and of the atomic unit, the 30 mutant rows, and
``make test`` with the unit testbenches, 273 regression runs of the slice (269
passed, four listed known failures) and the atomic unit's 83 runs alone and 13
in front of the slice. An earlier run with the atomic unit, with one layout run
beside it, took 1,025 s, one before the atomic unit 970 s, and an earlier run
of 29 mutant rows and 109 regression runs on the idle machine took 693 s.

With few build jobs Verilator concatenates its generated files into a few large
groups, and the compiler takes far longer on them: the Verilator build of the
slice took about 6 CPU minutes as one group and 4 as separate files. The builds therefore pass
``--output-groups 64``, which keeps every file its own compile.

Formal proofs
-------------

``make formal`` proves the invariants of the requirements and the progress of the
queues with SymbiYosys, each on one unit, or two units wired as in the slice, at the
smallest sizes at which requests meet on one line, entry or slot. Every proof reads
a copy of the slice package with some sizes set smaller
(``dv/formal/reduce_pkg.py``, sizes in the Makefile's ``FORMAL_SIZES_*``), and
``dv/formal`` holds one ``.sby`` file and one harness per proof. The harness drives
the unit's inputs as the rest of the slice may. Its assumptions are rules that
neighbouring units keep. Most of them are also asserted in the slice (for example
``a_alloc_line`` and ``a_one_command`` in ``bzm_mshr_cam``), so the top-level
regression checks them. The others follow from how the neighbouring unit forms its
outputs: a supersede only where the CAM reports a writer, a merge into the CAM's
candidate, and an acquire's marks that come with its close.

We keep the state small with two abstractions. The MSHR proofs watch one target,
which the harness marks with the low tag bit and which may be any target of the
run, and give all other targets the same record. Lines are two bits, ways and
sets one, so the solver can put any two requests on one line or one set.

Properties
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 30 13 20 11 14

   * - proof
     - property
     - unit
     - sizes
     - engine
     - result
   * - ``mshr_walk``
     - Each target is answered exactly once: the watched target leaves the walk
       at most once, whole and from the entry it was added to, and its entry is
       not freed while it is still in the list.
     - ``bzm_mshr``
     - 2 entries, 4 target slots, 4 lines
     - k-induction (smtbmc, k = 8)
     - unbounded, proved
   * - ``mshr_open``
     - At most one merge-open entry per line and scope, over allocations,
       merges, closes, supersedes and fills.
     - ``bzm_mshr``
     - 4 entries, 4 target slots, 4 lines
     - k-induction (smtbmc, k = 6)
     - unbounded, proved
   * - ``scope_fence``
     - No acquire is acknowledged, from a slot or at T2, while an entry it
       counted is unfilled, and no release while a write it counted is
       outstanding. A fence slot whose wait is over is answered within
       2 × FENCES + 2 cycles with ``i_rsp_ready`` high, and the head of the T2
       acknowledgment queue within 2.
     - ``bzm_scope``
     - 2 fence slots, 2 requesters, 3 entries
     - k-induction (smtbmc, k = 8)
     - unbounded, proved
   * - ``wb_order``
     - No fill overtakes the write-back of its line, per byte. A read loaded
       into the AR register never finds a write of its line that was live when
       it was loaded, except that a read whose forward took part of its
       sectors can find writes that hold none of the sectors left to its AR.
       The drop of R beats of the evicted sectors inside its burst is outside
       the proof, whose R beats are idle.
     - ``bzm_wb`` with ``bzm_axi_read``
     - 4 buffer entries, 2 MSHR entries, 4 lines
     - abc pdr
     - unbounded, proved
   * - ``wb_issue``
     - Every read from the MSHR file leaves the issue stage once, either on AR
       at the line it was pushed with or to the forward engine, and never
       ahead of an earlier read of its line. A read whose line was in the
       failed-write table at its push, or that saw an error B of its line
       before its forward started, never goes to AR, and only such a read gets
       error beats. A B in the cycle the forward starts counts as after it.
       A forward names a held, captured eviction of the read's line that holds
       a fetched sector and has no newer live entry of the line, takes exactly
       the fetched sectors it holds, leaves no other sector that a live entry
       of the line holds, and happens once per read. That entry is still
       allocated in the cycle after the forward starts, and the AR after a part
       forward runs from the first to the last sector left. No read is lost or
       duplicated, and with no live write, no allocation, ARREADY
       high and the forward engine free, a read leaves within 8 cycles. An AW
       goes only for a captured, live, unsent entry with no older live entry of
       its line and no other entry of its line sent. The ``wb_order`` property
       is proved again here, with reset in any cycle.
     - ``bzm_wb`` with ``bzm_axi_read``
     - 4 buffer entries, 2 table rows, 2 MSHR entries, 4 lines
     - abc pdr
     - unbounded, proved
   * - ``fair_replay``
     - A replay-queue slot that can be offered is taken within
       RQ_ENTRIES + 1 cycles with ``i_replay_ready`` high, whatever the other
       slots and T2 do.
     - ``bzm_fair``
     - 4 queue slots, 16 groups
     - abc pdr
     - unbounded, proved
   * - ``mshr_fifo``
     - Every word pushed into an MSHR queue leaves once and in push order.
     - ``bzm_mshr_fifo``
     - 4 words of 3 bits
     - abc pdr
     - unbounded, proved
   * - ``mshr_slots``
     - No target slot is handed out while owned, and the free count plus the
       owned slots is the slot count.
     - ``bzm_mshr_slots``
     - 4 slots
     - abc pdr
     - unbounded, proved

The k-induction proofs carry invariants that make their properties inductive,
each asserted and so proved with them:

* ``mshr_walk``: the invariants of ``mshr_open`` below, and the target lists.
  The slots of each valid entry form a chain from its head, or from the slot the
  walk shows, to its tail, through the target table as the registered merge will
  leave it. The chains and the free slots (staged, arriving from the store,
  waiting in the store, never used) share no slot and hold every slot, the free
  count equals the free slots, and the walk's registered record is the table's.
  The watched target sits exactly once in its entry's chain until it leaves, and
  no other record carries its mark.
* ``mshr_open``: the next free entry is the lowest free one and the free count
  matches the valid bits, the CAM's registered line match agrees with the entry
  lines, every entry in the read-issue or walk queue or presented on AR is valid
  and queued once, and the reads in flight are exactly the issued, unfilled
  entries. A held entry is superseded, out of the walk queue and waits for a
  valid, unfilled successor that is not held itself; a held entry that is filled
  is parked, and a parked entry is filled, superseded and not yet in the walk
  queue. The pick made a cycle ahead is one-hot and names a parked, released
  entry with that entry's error. A line has at most one unfilled, allocating
  entry that is not superseded, and T2's writer for its line is that entry.
* ``scope_fence``, acquires: every busy fence slot agrees with the reference
  check in state and kind, a waiting acquire slot's count equals the reference
  count of its unfilled entries, the counts of unfilled entries by scope agree
  with the entries, an entry carries a slot's wait bit only while that slot waits
  for it, and a locked response names a queued acknowledgment or a done slot.
* ``scope_fence``, releases: each write count of the engine, with its registered
  events, equals the reference count, and the reference count equals the
  harness's. The registered write events name modelled requesters, and a
  registered accept carries its requester's current colour. A requester has a
  release in a slot or in the T2 queue exactly when its pending bit is set, its
  outstanding releases are those still before T2 plus that one, and a release in
  a slot waits on the colour its requester had before the releases still before
  T2 were accepted. A done release slot has no counted write left, and the T2
  queue's tail is its head plus its count.
* ``scope_fence``, answer bound: a slot that is not done has waited no ready
  cycle. For a done slot, the ready cycles it has waited, plus two for every
  slot ahead of it in the rotation and one while the T2 queue may be sent first,
  are at most 2 × FENCES. A held offer counts as the send it will make. The head
  of the T2 queue has waited at most one ready cycle, and after one it is sent
  next.

Each property also runs as a concurrent assertion in the top-level regression,
under Verilator and under the simulator:

==========================  ====================================================
property                    concurrent assertion
==========================  ====================================================
targets answered once       ``a_walk_outstanding``, ``a_walk_last_count``,
                            ``a_slot_take_free``, ``a_slot_no_double_free``
                            (``bzm_mshr``), and the scoreboard's check that every
                            request has exactly one response
one merge-open entry        ``a_open_unique`` (``bzm_mshr``), checked for each
                            new open entry against every other entry
acquire after fills         ``a_acquire_at_t2``, ``a_acquire_after_fills`` and
                            ``a_pending_unfilled`` (``bzm_top``), against the
                            MSHR file's entries and wait masks
fill after write-back       ``a_fill_after_write`` (``bzm_top``), against the write
                            buffer's live entries
read issue (``wb_issue``)   ``a_push_entry_free``, ``a_leave_known``,
                            ``a_fail_no_ar``, ``a_fail_why``, ``a_line_order``,
                            ``a_no_loss`` (``bzm_axi_read``), against a record
                            of the reads by MSHR entry, ``a_forward_source``
                            (``bzm_top``), ``a_park_fwd_kept``, ``a_aw_entry``
                            and ``a_one_aw_per_line`` (``bzm_wb``), against an
                            allocation order kept apart from the buffer's own.
                            The progress bound has no assertion.
fence answer bound          ``a_slot_answer_bound``, ``a_queue_answer_bound``
                            (``bzm_scope``)
replay service bound        ``a_replay_service`` (``bzm_fair``)
==========================  ====================================================

The read issue assertions were run with the 21 regression rows that exercise
the read issue: the directed tests of reads behind failed writes, forwards from
eviction data, error B of evictions and reads after writes in flight, and the
``rand_evict``, ``rand_errors``, ``rand_mixed``, ``rand_wb`` and ``rand_drop``
rows. Every row ran on the Verilator build (``make tb-build``) and on the
simulator build (``make tb-build-sim``) through ``dv/tb/run_tests.sh``, and all
passed on both. On a copy of the tree with a deliberate test bug that keeps a
parked read in its issue slot, 17 of the 21 rows failed on both builds, on
``a_no_loss`` (the Verilator build stopped 2 of them earlier on
``a_line_order``). A copy in which a new read ignores the failed-write table
passed all 21 rows on the Verilator build, so these tests never push a read
while its line is in the table, and only the ``wb_issue`` proof covers that
case.

An assertion that checks several cases is written as one boolean expression,
not as properties joined by ``and``. The Verilator build evaluates the operands
of such an ``and`` at the first edge in reset, from the random start state,
although ``disable iff`` should hold them off. In that form ``a_line_order`` and
``a_leave_known`` failed at that edge in rows whose start seed happened to set
``ar_load`` or a forward start, although no read had left out of order. In the
single-expression form the whole regression list passed on the Verilator build
(``dv/tb/run_tests.sh --no-sim``), and a copy with a deliberate test bug in which
a new read no longer parks behind a slot of its line that parks stopped on
``a_line_order`` in 23 rows.

The checks in ``bzm_top`` reach into the units by name, because each compares
two units. The reference checks of the fence engine and the MSHR queues are also
bound into the unit testbenches (``dv/formal/scope_bind.sv``,
``dv/formal/mshr_bind.sv``).

Assumptions
~~~~~~~~~~~

* ``mshr_walk`` and ``mshr_open``: one T2 command a cycle, for a request looked
  up one cycle earlier, and an allocation on that line (``bzm_mshr_cam``
  asserts both). An allocation needs a free entry and a free target slot. A way
  allocation supersedes the line's writer exactly when the CAM reports one, at
  any point of the writer's fill, with any write-target sectors, so any supersede
  may hand write targets over. A merge goes to the CAM's
  candidate and adds sectors only to a no-allocate entry before its read is
  issued. Fill beats come only for reads in flight. The marks of an acquire come
  with its close. Lookups, ready signals and the AXI side are otherwise free.
* ``scope_fence``: requester ids below 2, one acceptance a cycle, completions
  only of accepted writes, releases at T2 in acceptance order with their colour,
  allocations into free entries, fills of valid entries, and marks and wait
  masks as the MSHR file sets them. ``i_rsp_ready`` is free. The completion of
  drops (``i_wr_done_drop_valid``) is held low, so the proof does not count
  drops for releases.
* ``wb_order``: allocations into a free entry with at least one sector, so
  drops with nothing to write are left out (drops with sectors are taken, and
  their answers are taken at any time),
  captures of held entries not yet captured, pins of held evictions, and a B
  only after the entry's AW. Write data, buffer reads and R beats carry no order
  and are left idle. Reads from the MSHR file are free apart from a non-empty
  fetch mask, and a read of an MSHR entry is not pushed again before its
  earlier read has left for AR or the forward engine.
* ``wb_issue``: those of ``wb_order``, and a read is pushed only for an MSHR
  entry whose earlier read has left (``a_push_entry_free`` in simulation).
  The harness keeps its own failed-write table by line, so it does not rely on
  the buffer's table. Reset may be asserted in any cycle after the first.
  Both proofs read one harness, whose read issue checks, covers and reset
  input are compiled only for ``wb_issue``.
* ``fair_replay``: T2 reports each replay once and pushes a new request only
  into a free slot. Admission is idle, so a waiter for an entry is ready only
  once granted. Wake levels and ``i_replay_ready`` are free.

Progress bounds
~~~~~~~~~~~~~~~

Both bounds count cycles in which the consumer takes work, because nothing can
leave while it does not. They are the fairness assumptions of the proofs.

* Fence acknowledgments. A fence slot whose wait is over is answered within
  2 × FENCES + 2 cycles with ``i_rsp_ready`` high, 6 in the proof and 34 at full
  size, and the oldest acknowledgment given at T2 within 2. The data unit's
  response stage takes a fence acknowledgment in every cycle the response port
  is ready or empty, and holds it one cycle, so at the ports an acquire or
  release whose wait is over is answered within 36 cycles with ``i_rsp_ready``
  high. The proof is unbounded at its reduced size, and its invariants hold a
  done slot to 2 × FENCES ready cycles before its send. The bound at full size
  is checked by ``a_slot_answer_bound`` in simulation.
* Replay queue. A slot that can be offered (valid, not in flight, its wake
  condition true, no slot of its ``ahead_r`` valid) is taken by S0 within
  RQ_ENTRIES + 1 cycles with ``i_replay_ready`` high: 5 in the proof, where 4
  fails, and 36 at full size. T2 may re-arm any slot in flight at any time,
  with any wake condition, so the proof covers older slots that keep failing
  T2 with their wake condition true. It holds because a re-armed slot becomes
  the youngest.

Reachability
~~~~~~~~~~~~

Every proof has a cover run, so the assumptions are known to leave the cases of
interest reachable within the depths used:

* ``mshr_walk``: every target slot in use with the watched target among them,
  and then the watched target answered, at step 7 of 12. ``mshr_open``: two
  open entries of one line at different scopes (step 4) and a supersede
  (step 3).
* ``scope_fence``: both fence slots busy with the T2 queue full (step 7 of 14),
  an acquire and a release that waited in a slot and were then answered
  (steps 3 and 5), and a done slot at its longest wait of 2 × FENCES ready
  cycles (step 9).
* ``wb_order``: a read parked behind a write of its line and sent once the
  buffer emptied, a read forwarded from an eviction with the buffer full, a
  read forwarded in part, and the AR of the other sectors of such a read
  issued while the eviction waits for its B.
* ``wb_issue`` (depth 16): the two ``wb_order`` cases (steps 7 and 6), a read
  that leaves after an earlier read of its line (step 5), an AW behind an
  acknowledged entry of its line that is still held (step 6), a read sent after
  a reset with reads in flight (step 6), error beats for a read that saw an
  error B with the table empty (step 7), both issue slots full (step 6),
  a read that leaves after three quiet cycles (step 9), a forward of part of
  the sectors (step 5) and the AR of the other sectors while the eviction
  waits for its B (step 9).
* ``fair_replay``: the watched slot at its longest wait of 5 with the queue
  full, reached at step 11 by a bounded run (depth 14), and at its longest wait
  after an older slot was re-armed during it, also at step 11 by a second
  bounded run (depth 16). Each must fail an assertion against its case, because
  the cover search took minutes per step in this unit.

Limits
~~~~~~

* ``mshr_walk`` needed its list invariants. Without them abc pdr left it open
  after 15 minutes, and a bounded check took over a minute for step 14 and six
  for step 15.
* ``scope_fence`` needed its release and answer-bound invariants. Without them
  abc pdr left the answer bound open after 600 s, and induction failed at every
  depth.
* The ``scope_fence`` invariants read the engine's write counts, registered
  write events, release colours, T2 queue pointers and response rotation by
  name, so a change of those registers must be carried into the harness.
* The replay bound counts only the cycles in which a slot may replay. A slot
  held back by an earlier slot of its line waits until that slot leaves the
  queue, and no bound is proved for that wait, because it depends on T2 taking
  the earlier request.
* The proofs hold at the reduced sizes. The bounds at full size are derived from
  the same argument and checked in simulation, not proved.
* ``wb_issue`` has 2 MSHR entries, so the parked queue never holds more than
  two reads and never fills. The same properties at 8 MSHR entries, where a
  cover run reaches a full parked queue with both slots full at step 8, were
  left undecided: abc pdr ran out 20 minutes (highest frame 18), and a bounded
  run stalled at step 8. The full parked queue therefore rests on reading the
  RTL. The fill of a victim's way after its capture lies in the data unit and is
  outside the harness.
* The prove task of ``wb_issue`` took 442 s in ``make formal-wb_issue`` once
  the part forwards were in, against 66 s for the harness and RTL before them.
  With drops that write nothing no longer holding reads back it took 750 s in a
  ``.ci/run`` on a lightly loaded machine and 784 s to 842 s beside other jobs,
  so the limit per proof is 1,800 s. It is the proof closest to the limit.
* One planted fault in ``bzm_wb`` leaves ``wb_issue`` proved: an entry may send
  its AW while it is the newest (``!fresh_r[i]`` dropped from ``aw_ready``).
  The data unit never captures an entry in its allocation cycle, so no entry is
  captured while it is the newest, and the term is redundant under that rule.

Checking the check
~~~~~~~~~~~~~~~~~~

A proof target passes only when sby exits 0 and every task in its ``.sby``
file logs a pass (a run that expects a failure passes when it fails). A failed
or undecided task, a missing log line and the wall-clock limit
(``FORMAL_TIMEOUT``, 1,800 s per proof) fail ``make formal``. We planted faults
in a copy of the tree and ran the proof's make target there, or for the last
four ``scope_fence`` rows and the ``wb_issue`` rows its prove task alone. These are deliberate test bugs
and none of them is in the tree:

==================  =======================================================  ===============================
proof               planted fault                                            outcome
==================  =======================================================  ===============================
``mshr_open``       an allocation no longer closes the open entry of its     fails at step 4, exit 2
                    line and scope
``mshr_walk``       a merge no longer moves the tail of its entry            the list invariant fails at
                                                                             step 4 (the merged slot is in
                                                                             no chain), exit 2, and with
                                                                             the earlier bounded check
                                                                             ``p_walk_kept`` at step 6
``scope_fence``     an acquire with one counted entry left is acknowledged   fails at step 2, exit 2
                    at T2
``scope_fence``     a release slot is done with one counted write left       ``p_slot_not_early`` fails at
                                                                             step 5, exit 2
``scope_fence``     a release is acknowledged at T2 with one counted write   ``p_queue_not_early`` fails at
                    left                                                     step 3, exit 2
``scope_fence``     the T2 queue is always sent ahead of done slots          ``i_slot_waits`` fails at step 7,
                                                                             exit 2
``scope_fence``     the response rotation no longer advances                 ``i_slot_waits`` fails at step 6,
                                                                             exit 2
``wb_order``        a new read ignores the write buffer's line check         ``p_fill_after_write`` fails at
                                                                             step 4, exit 2
``wb_order``        an issue slot ignores the entry allocated in the cycle   ``p_fill_after_write`` fails at
                    before                                                   step 3, exit 2
``wb_issue``        an issue slot no longer parks on the entry allocated in  ``p_fill_after_write`` fails at
                    the cycle before                                         step 4, exit 2
``wb_issue``        a slot that parks no longer carries an error B of its    ``p_fail_no_ar`` fails at step 9,
                    line seen in that cycle                                  exit 2
``wb_issue``        a new read ignores the failed-write table                ``p_fail_no_ar`` fails at step
                                                                             12, exit 2
``wb_issue``        a new read no longer parks behind a slot of its line     ``p_line_order`` fails at step 8,
                    that parks                                               exit 2
``wb_issue``        the parked head is forwarded although an entry of its    ``p_forward_source`` fails at
                    line was allocated in the cycle before                   step 5, exit 2
``wb_issue``        the entry named for a forward may be freed in the        ``p_forward_kept`` fails at
                    cycle after the check                                    step 7, exit 2
``wb_issue``        the same-line rows of a new entry compare the line       ``p_aw_order`` fails at step 5,
                    allocated now instead of the newest entry's line         exit 2
``wb_issue``        a slot that parks is not taken out of the slots          ``p_no_loss`` fails at step 4,
                                                                             exit 2
``wb_issue``        every forward returns error beats                        ``p_fail_why`` fails at step 7,
                                                                             exit 2
``wb_issue``        the forward engine is given the oldest slot's entry      ``p_forward_source`` fails at
                    instead of the parked head's                             step 5, exit 2
``wb_issue``        ARID is always 0                                         ``p_leave_known`` fails at
                                                                             step 4, exit 2
``wb_issue``        (harness) the progress bound is 3 cycles                 ``p_progress`` fails at step 9,
                                                                             exit 2, so the bound is reached
``fair_replay``     the youngest ready slot is offered first                 ``p_replay_served`` fails, exit 2
``fair_replay``     a re-armed slot keeps its age                            ``p_replay_served`` fails, exit 2
==================  =======================================================  ===============================

Run times
~~~~~~~~~

``make formal JOBS=2`` took 54 s of wall clock on the shared 8-core machine, with
its load average between 7 and 11 from other jobs. The tasks of one proof run in
parallel, two at a time. The times of the tasks in that run were:

==========================================  ==========
task                                        wall clock
==========================================  ==========
``mshr_fifo``                               1 s
``mshr_slots``                              15 s
``mshr_open``, prove and reach              5 s, 7 s
``mshr_walk``, prove and reach              12 s, 2 s
``scope_fence``, prove and reach            4 s, 1 s
``wb_order``, prove and reach               under 1 s each
``fair_replay``, prove and the two reaches  10 s, 5 s, 10 s
==========================================  ==========

The read issue has since moved to two stages. On that logic ``make
formal-wb_order JOBS=1`` took 16 s to prove and 18 s to reach.
``make formal-wb_issue JOBS=2`` took 63 s to prove and 4 s to reach.

An earlier run of the proofs, with the two fence checks still bounded, took
204 s with the load near 25 and 349 s with the load between 19 and 27, so the
figures vary by a factor of about two with the load.

Gate-level checks
-----------------

``make gates`` checks the netlist of ``make synth`` and runs outside the
per-landing CI, with ``make pnr``. It synthesizes first when the netlist is older
than the RTL. The netlist is simulated with the RVT cell models of the ASAP7
platform and the project's own macro models, with zero cell delays and the
timing checks off, so the runs check function, not timing.

* The top-level C++ testbench is built against the netlist and runs ``smoke``
  (seed 1). The harness sets every flop of the netlist to a random value before
  reset, as it does for the RTL.
* The simulator runs the netlist in four states from unknown values
  (``dv/gates/x_reset_tb.sv``). Reset is held for four cycles, and the control
  outputs (``o_req_ready``, ``o_rsp_valid``, ``o_pready``, ``o_pslverr``,
  ``o_irq``, ``o_awvalid``, ``o_wvalid``, ``o_wlast``, ``o_bready``,
  ``o_arvalid`` and ``o_rready``) must be known from the first edge in reset and
  in every cycle after it, with no ready or valid high in reset. The same run
  checks the reset rules of the interface specification (section "Reset"):
  ``o_req_ready`` first high in cycle 257, an ACQUIRE offered from cycle 0
  accepted then and answered within 8 cycles, and ID read in cycles 0 and 1.

After the acquire the run drives AXI traffic through a memory model of its own,
whose bytes read as a function of their address until they are written:

* CTRL.DEFAULT_POLICY is set to write-through, and four DIE reads of whole chunks
  miss in four lines. Their read bursts are answered 24 cycles after AR, the
  youngest due burst first, so ids return out of order. Every AR and AW must be
  an INCR burst of 32-byte beats within one line with the AxCACHE, AxPROT and
  AxUSER values of the interface specification, and no read id may be reused in
  flight.
* A write-through write of 32 bytes must strobe exactly those bytes with their
  data, and a RELEASE from its requester must be answered after the B response
  of that write.
* The written chunk is read back and must hold the written bytes over the
  memory's own, and the first chunk is read again, which must hit with no read
  burst and return the same data.

Every response must carry the expected op, id and tag with no error, and read
data is compared in four states, so an unknown bit fails. Address and data
outputs are checked only with their valid. In a copy of the testbench whose
memory model flipped one bit of every R beat of three lines, the run failed on
all four reads of those lines, the hit among them (run on the RTL). The run is short (419 cycles
after reset) and drives no error responses, backpressure or merges, which the
C++ test does.

=====================================  ====================  ==============
run                                    result                wall clock
=====================================  ====================  ==============
netlist testbench build                built                 47 s and 138 s
``smoke`` on the netlist               PASS                  2 s and 7 s
run from unknown values                PASS                  4 s and 5 s
``make gates`` on an existing netlist  PASS                  151 s
``make gates`` with synthesis          PASS                  609 s
=====================================  ====================  ==============

The times were measured in two runs on the shared 8-core machine with a load
average near 30, on a netlist of 330,949 cells. The second run synthesized the
netlist first and gave the same figures as the run recorded in the synthesis
notes. Those runs predate the AXI traffic of the run from unknown values. With
it, on a netlist of 341,178 cells, ``make gates`` passed with the netlist
testbench built in 88 s, ``smoke`` in 1 s and the run from unknown values in
3 s. The netlist testbench also passed ``rand_mixed`` (seed 1, 41,782 cycles,
7,732 responses checked) in 273 s, run by hand and not part of ``make gates``.
On a netlist of 347,163 cells, from the RTL before the read-after-evict forward of
partly dirty lines and the replay queue places kept for acquires, ``make gates``
passed again: 12 responses checked by ``smoke``, and 421 cycles with 5 read and
1 write bursts from unknown values, with the ready first high in cycle 257.
On the netlist of commit acfc71c (355,449 cells), ``make gates`` passed with the
same figures. On the netlist of this release (354,530 cells, ``make synth`` on
commit 829595c) it passed again with the same figures, the netlist testbench
built in 86 s, ``smoke`` in 2 s and the run from unknown values in 3 s.
