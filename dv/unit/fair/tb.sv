// Replay queue testbench: service bound and line order against a model of the queue.
module tb;
  import bzm_pkg::*;

  localparam int unsigned SERVICE_BOUND = RQ_ENTRIES + 1;  // replay cycles, from the specification
  localparam int unsigned T2_DELAY = 2;  // S0 take to the T2 decision
  localparam int unsigned RANDOM_CYCLES_DEFAULT = 40000;
  localparam int unsigned STORM_CYCLES = 2000;
  localparam int unsigned LINES = 4;  // lines of the random phase, so line order meets often

  // DUT PORTS
  logic                          clk;
  logic                          rst_n;
  lookup_t                       lookup;
  logic                          order_block;
  rq_update_t                    update;
  logic                          replay_valid;
  replay_t                       replay;
  logic                          replay_ready;
  logic       [  RQ_CNT_W-1:0]   free;
  logic       [TARGET_CNT_W-1:0] target_free_count;
  logic       [  WB_CNT_W-1:0]   wb_free_count;
  logic                          fence_slot_free;
  logic       [REQUESTERS-1:0]   rel_pending;
  logic                          scrub_ok;
  logic                          alloc_grant;
  logic                          entry_waiters;

  // Admission stays idle: no entry is free, so no waiter is granted and no wake
  // condition of this bench depends on it.
  bzm_fair u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_fair_period      (PERIOD_W'(FAIR_PERIOD_RESET)),
      .i_lookup           (lookup),
      .o_t2_order_block   (order_block),
      .i_update           (update),
      .o_replay_valid     (replay_valid),
      .o_replay           (replay),
      .i_replay_ready     (replay_ready),
      .o_free             (free),
      .i_mshr_free_count  ('0),
      .i_target_free_count(target_free_count),
      .i_freed_valid      (1'b0),
      .i_freed            ('0),
      .i_wb_free_count    (wb_free_count),
      .i_fence_slot_free  (fence_slot_free),
      .i_rel_pending      (rel_pending),
      .i_scrub_ok         (scrub_ok),
      .o_alloc_grant      (alloc_grant),
      .o_entry_waiters    (entry_waiters),
      .i_alloc_valid      (1'b0),
      .i_alloc_group      ('0),
      .i_alloc_reserved   (1'b0),
      .i_resv_drop        (1'b0)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // QUEUE MODEL
  // A request is named by a serial number carried in its byte mask. It is in the
  // queue from the second cycle after its T2 update until the second cycle after
  // the update that frees it, as the queue applies updates one cycle late.
  typedef struct {
    int    serial;
    req_t  req;
    wake_e kind;
    int    joined;  // first cycle in the queue
    int    left;  // first cycle out of the queue, or -1
    int    back;  // first cycle back from T2 after a take, or -1
    bit    flight;
    int    slot;  // queue slot, known from the first offer
    int    wait_cycles;  // replay cycles while ready, this wait
    bit [RQ_ENTRIES-1:0] passed;  // slots taken by S0 during this wait
  } entry_t;

  entry_t queue[$];
  int     next_serial;
  int     errors;
  int     cycle_count;
  int     worst_wait;
  int     served;
  int     rearmed_ready;  // re-arms whose wake condition held at T2

  // T2 pipeline: serials taken by S0, decided T2_DELAY cycles later
  int     pipe[T2_DELAY];

  // STIMULUS OF THE CYCLE
  int     p_ready;
  int     p_done;
  int     p_push;
  int     p_level;
  bit     storm;  // T2 re-arms every replay that is not listed to finish
  bit     finish[int];  // serials that T2 completes during a storm
  int     rearms_left[int];  // re-arms before T2 completes a listed serial
  int     first_take[int];  // cycle of each serial's first take
  int     left_at[int];  // cycle each serial leaves the queue
  int     watched;
  bit     watched_served;
  int     watched_wait;


  // HELPERS
  function automatic void fail(input string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle_count, msg);
  endfunction

  function automatic int find(input int serial);
    foreach (queue[i]) begin
      if (queue[i].serial == serial) return i;
    end
    return -1;
  endfunction

  function automatic bit present(input int index);
    return queue[index].joined <= cycle_count
        && (queue[index].left < 0 || cycle_count < queue[index].left);
  endfunction

  function automatic bit in_flight(input int index);
    return queue[index].flight && (queue[index].back < 0 || cycle_count < queue[index].back);
  endfunction

  function automatic bit level(input wake_e kind, input req_t req);
    case (kind)
      WAKE_ORDER:   return 1'b1;
      WAKE_TARGET:  return target_free_count != '0;
      WAKE_WB:      return wb_free_count != '0;
      WAKE_FENCE:   return fence_slot_free;
      WAKE_RELEASE: return !rel_pending[req.id];
      WAKE_SCRUB:   return scrub_ok;
      default:      return 1'b0;
    endcase
  endfunction

  // An earlier request that holds a later one back, by the rules of Where requests meet
  function automatic bit holds_back(input req_t earlier, input req_t later);
    bit earlier_line_op;
    bit later_line_op;
    earlier_line_op = earlier.op == OP_READ || earlier.op == OP_WRITE;
    later_line_op   = later.op == OP_READ || later.op == OP_WRITE;
    if (earlier_line_op && later_line_op) begin
      return earlier.line == later.line
          && (id_group(earlier.id) == id_group(later.id) || earlier.op == OP_WRITE);
    end
    return earlier.op == OP_RELEASE && later.op == OP_RELEASE && earlier.id == later.id;
  endfunction

  // The model's queue is in push order, which re-arming does not change.
  function automatic bit held(input int index);
    for (int k = 0; k < index; k++) begin
      if (present(k) && holds_back(queue[k].req, queue[index].req)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit is_ready(input int index);
    return present(index) && !in_flight(index) && level(queue[index].kind, queue[index].req)
        && !held(index);
  endfunction

  function automatic int live_count();
    int n = 0;
    foreach (queue[i]) n += queue[i].left < 0 || cycle_count < queue[i].left;
    return n;
  endfunction

  function automatic wake_e random_kind(input req_t req);
    case ($urandom_range(req.op == OP_RELEASE ? 5 : 4))
      0:       return WAKE_ORDER;
      1:       return WAKE_TARGET;
      2:       return WAKE_WB;
      3:       return WAKE_FENCE;
      4:       return WAKE_SCRUB;
      default: return WAKE_RELEASE;
    endcase
  endfunction

  function automatic req_t new_request(input logic [2:0] op, input int line,
                                       input logic [REQ_ID_W-1:0] id);
    req_t req;
    req        = '0;
    req.op     = op;
    req.scope  = SCOPE_DIE;
    req.line   = LINE_W'(line);
    req.id     = id;
    req.tag    = TXN_TAG_W'(next_serial);
    req.mask   = MASK_W'(next_serial);
    req.policy = POLICY_WB;
    return req;
  endfunction

  // DRIVE
  task automatic idle_inputs();
    lookup            = '0;
    update            = '0;
    replay_ready      = 1'b0;
    target_free_count = '0;
    wb_free_count     = '0;
    fence_slot_free   = 1'b0;
    rel_pending       = '0;
    scrub_ok          = 1'b0;
  endtask

  task automatic model_reset();
    queue.delete();
    finish.delete();
    rearms_left.delete();
    for (int s = 0; s < T2_DELAY; s++) pipe[s] = -1;
    storm = 1'b0;
  endtask

  task automatic apply_reset(input int cycles);
    idle_inputs();
    rst_n = 0;
    repeat (cycles) @(posedge clk);
    #1;
    rst_n = 1;
    model_reset();
  endtask

  task automatic set_levels(input bit all_true);
    target_free_count = all_true || $urandom_range(99) < p_level ? TARGET_CNT_W'(1) : '0;
    wb_free_count     = all_true || $urandom_range(99) < p_level ? WB_CNT_W'(1) : '0;
    fence_slot_free   = all_true || $urandom_range(99) < p_level;
    scrub_ok          = all_true || $urandom_range(99) < p_level;
    for (int r = 0; r < REQUESTERS; r++) begin
      rel_pending[r] = !all_true && $urandom_range(99) >= p_level;
    end
  endtask

  // T2 of this cycle: the replay taken T2_DELAY cycles ago, or else a new request
  task automatic drive_t2(input bit push, input logic [2:0] op, input int line,
                          input logic [REQ_ID_W-1:0] id, input wake_e kind);
    int index;
    bit done;
    update = '0;
    if (pipe[T2_DELAY-1] >= 0) begin
      index = find(pipe[T2_DELAY-1]);
      if (storm) begin
        int serial = queue[index].serial;
        done = finish.exists(serial) && !(rearms_left.exists(serial) && rearms_left[serial] > 0);
        if (rearms_left.exists(serial) && rearms_left[serial] > 0) rearms_left[serial]--;
      end else begin
        done = $urandom_range(99) < p_done;
      end
      update.valid   = 1'b1;
      update.replay  = 1'b1;
      update.slot    = RQ_W'(queue[index].slot);
      update.requeue = !done;
      update.req     = queue[index].req;
      if (done) begin
        queue[index].left = cycle_count + 2;
        left_at[queue[index].serial] = cycle_count + 2;
      end else begin
        queue[index].kind = storm ? WAKE_ORDER : random_kind(queue[index].req);
        queue[index].back = cycle_count + 2;
        update.wake.kind  = queue[index].kind;
        rearmed_ready += int'(level(queue[index].kind, queue[index].req));
      end
    end else if (push && free != '0) begin
      entry_t entry;
      entry.serial      = next_serial;
      entry.req         = new_request(op, line, id);
      entry.kind        = kind;
      entry.joined      = cycle_count + 2;
      entry.left        = -1;
      entry.back        = -1;
      entry.flight      = 1'b0;
      entry.slot        = -1;
      entry.wait_cycles = 0;
      entry.passed      = '0;
      next_serial++;
      update.valid     = 1'b1;
      update.requeue   = 1'b1;
      update.wake.kind = kind;
      update.req       = entry.req;
      queue.push_back(entry);
    end
  endtask

  // CHECK AND ADVANCE
  // Run after the inputs of the cycle are driven, before the clock edge.
  task automatic check_cycle();
    int taken;
    bit take;
    int occupied;
    take  = replay_valid && replay_ready;
    taken = -1;

    // free places, with the update of the cycle before applied
    occupied = 0;
    foreach (queue[i]) begin
      if (queue[i].joined <= cycle_count + 1 && (queue[i].left < 0 || cycle_count + 1 < queue[i].left))
        occupied++;
    end
    if (free != RQ_CNT_W'(RQ_ENTRIES - occupied)) begin
      fail($sformatf("%0d free places reported, %0d expected", free, RQ_ENTRIES - occupied));
    end

    // offer
    if (replay_valid) begin
      taken = find(int'(replay.req.mask));
      if (taken < 0 || !present(taken) || in_flight(taken)) begin
        fail($sformatf("offer of slot %0d names no waiting request", replay.slot));
        taken = -1;
      end else if (replay.req != queue[taken].req) begin
        fail($sformatf("offer of request %0d carries another payload", queue[taken].serial));
      end else if (held(taken)) begin
        fail($sformatf("request %0d offered while an earlier request of its line holds it back",
                       queue[taken].serial));
      end else if (queue[taken].slot >= 0 && queue[taken].slot != int'(replay.slot)) begin
        fail($sformatf("request %0d moved from slot %0d to %0d", queue[taken].serial,
                       queue[taken].slot, replay.slot));
      end
    end

    // wait of every ready request, in cycles in which S0 takes a replay
    foreach (queue[i]) begin
      if (!is_ready(i)) begin
        queue[i].wait_cycles = 0;
        queue[i].passed      = '0;
      end else if (replay_ready) begin
        queue[i].wait_cycles++;
        if (queue[i].wait_cycles == SERVICE_BOUND + 1) begin
          fail($sformatf("request %0d ready for %0d replay cycles and not taken",
                         queue[i].serial, SERVICE_BOUND + 1));
        end
        if (take && taken >= 0 && i != taken) begin
          if (queue[i].passed[replay.slot]) begin
            fail($sformatf("slot %0d passed request %0d twice in one wait", replay.slot,
                           queue[i].serial));
          end
          queue[i].passed[replay.slot] = 1'b1;
        end
      end
    end

    // take
    for (int s = T2_DELAY - 1; s > 0; s--) pipe[s] = pipe[s-1];
    pipe[0] = -1;
    if (take && taken >= 0) begin
      if (queue[taken].wait_cycles > worst_wait) worst_wait = queue[taken].wait_cycles;
      if (queue[taken].serial == watched) begin
        watched_served = 1'b1;
        watched_wait   = queue[taken].wait_cycles;
      end
      served++;
      if (!first_take.exists(queue[taken].serial)) first_take[queue[taken].serial] = cycle_count;
      pipe[0]                  = queue[taken].serial;
      queue[taken].slot        = int'(replay.slot);
      queue[taken].flight      = 1'b1;
      queue[taken].back        = -1;
      queue[taken].wait_cycles = 0;
      queue[taken].passed      = '0;
    end

    // drop requests that have left
    for (int i = queue.size() - 1; i >= 0; i--) begin
      if (queue[i].left >= 0 && queue[i].left <= cycle_count + 1) queue.delete(i);
    end
  endtask

  task automatic run_cycle(input bit push, input logic [2:0] op, input int line,
                           input logic [REQ_ID_W-1:0] id, input wake_e kind);
    drive_t2(push, op, line, id, kind);
    #1;
    check_cycle();
    @(posedge clk);
    #1;
    cycle_count++;
  endtask

  task automatic idle_cycle();
    run_cycle(1'b0, OP_READ, 0, '0, WAKE_ORDER);
  endtask

  // Every queued request is completed at its next T2, with every level true.
  task automatic drain(input string name);
    int limit;
    storm   = 1'b0;
    p_done  = 100;
    limit   = 40 * RQ_ENTRIES;
    while (live_count() != 0 && limit > 0) begin
      set_levels(1'b1);
      replay_ready = 1'b1;
      idle_cycle();
      limit--;
    end
    if (live_count() != 0) fail($sformatf("%s: %0d requests left after the drain", name,
                                          live_count()));
    if (free != RQ_CNT_W'(RQ_ENTRIES)) fail($sformatf("%s: %0d free slots after the drain", name,
                                                      free));
    repeat (3) idle_cycle();
  endtask

  // CASES
  // Older requests wait with their level false, so no offer is registered when
  // every level rises together with the watched request's. T2 then re-arms each
  // older request on WAKE_ORDER, whose level is always true, as soon as it returns,
  // and completes only the watched request and the requests listed to finish.
  task automatic case_storm(input string name, input int ready_percent, input bit shared_line);
    int older;
    int limit;
    older         = RQ_ENTRIES - 1;
    rearmed_ready = 0;
    idle_inputs();
    for (int k = 0; k < older; k++) begin
      // With shared_line, the first older request shares the watched line and group.
      if (shared_line && k == 0) finish[next_serial] = 1'b1;
      run_cycle(1'b1, OP_READ, shared_line && k == 0 ? 1000 : 100 + k, 6'(4 * (k % GROUPS)),
                WAKE_TARGET);
    end
    watched        = next_serial;
    watched_served = 1'b0;
    finish[watched] = 1'b1;
    run_cycle(1'b1, OP_READ, 1000, '0, WAKE_TARGET);
    repeat (3) idle_cycle();
    if (free != '0) fail($sformatf("%s: %0d slots free with the queue filled", name, free));
    if (replay_valid) fail($sformatf("%s: offer made with every level false", name));

    storm = 1'b1;
    limit = STORM_CYCLES;
    while (limit > 0) begin
      set_levels(1'b1);
      replay_ready = $urandom_range(99) < ready_percent;
      idle_cycle();
      limit--;
    end
    if (!watched_served) fail($sformatf("%s: watched request never taken", name));
    else $display("%s: watched request taken after %0d replay cycles, %0d re-arms with the level true",
             name, watched_wait, rearmed_ready);
    finish.delete();
    drain(name);
  endtask

  // An earlier request whose wake level is true when it fails T2 again, and a
  // later one that it holds back: a write and a read of one line and group, or
  // two releases of one requester. T2 sends the earlier one back REARMS times,
  // and the later one must not be taken until the earlier one has left.
  task automatic case_order_kept(input string name, input logic [2:0] first_op,
                                 input logic [2:0] second_op);
    localparam int unsigned REARMS = 6;
    int first;
    int second;
    int limit;
    idle_inputs();
    set_levels(1'b1);
    first = next_serial;
    run_cycle(1'b1, first_op, 7, 6'd9, WAKE_ORDER);
    second = next_serial;
    run_cycle(1'b1, second_op, 7, 6'd9, WAKE_ORDER);
    finish[first]       = 1'b1;
    finish[second]      = 1'b1;
    rearms_left[first]  = REARMS;
    storm = 1'b1;
    limit = 40 * REARMS;
    while (limit > 0 && !left_at.exists(second)) begin
      set_levels(1'b1);
      replay_ready = 1'b1;
      idle_cycle();
      limit--;
    end
    if (left_at.exists(second) && !left_at.exists(first)) begin
      fail($sformatf("%s: later request completed while the earlier one was queued", name));
    end else if (!left_at.exists(second)) begin
      fail($sformatf("%s: later request never completed", name));
    end else if (first_take[second] < left_at[first]) begin
      fail($sformatf("%s: later request taken at %0d, before the earlier one left at %0d", name,
                     first_take[second], left_at[first]));
    end else begin
      $display("%s: earlier request sent back %0d times, later one taken %0d cycles after it left",
               name, REARMS, first_take[second] - left_at[first]);
    end
    finish.delete();
    rearms_left.delete();
    drain(name);
  endtask

  task automatic random_phase(input int cycles);
    for (int n = 0; n < cycles; n++) begin
      int line;
      logic [2:0] op;
      logic [REQ_ID_W-1:0] id;
      if (n % 1000 == 0) begin
        p_ready = $urandom_range(0, 3) == 0 ? $urandom_range(10, 50) : $urandom_range(70, 100);
        p_done  = $urandom_range(5, 60);
        p_push  = $urandom_range(20, 90);
        p_level = $urandom_range(0, 3) == 0 ? $urandom_range(20, 60) : $urandom_range(80, 100);
      end
      set_levels(1'b0);
      replay_ready = $urandom_range(99) < p_ready;
      line = $urandom_range(LINES - 1);
      case ($urandom_range(9))
        0, 1, 2, 3, 4: op = OP_READ;
        5, 6, 7:       op = OP_WRITE;
        default:       op = OP_RELEASE;
      endcase
      id = REQ_ID_W'($urandom_range(15) * 4 + $urandom_range(1));
      run_cycle($urandom_range(99) < p_push, op, line, id,
                random_kind(new_request(op, line, id)));
    end
  endtask

  // SEQUENCE
  initial begin
    int random_cycles;
    int reset_at;
    errors        = 0;
    cycle_count   = 0;
    next_serial   = 1;
    worst_wait    = 0;
    served        = 0;
    rearmed_ready = 0;
    p_ready       = 100;
    p_done        = 50;
    p_push        = 50;
    p_level       = 100;
    if (!$value$plusargs("cycles=%d", random_cycles)) random_cycles = RANDOM_CYCLES_DEFAULT;
    apply_reset(3);

    case_storm("storm, S0 always open", 100, 1'b0);
    case_storm("storm, S0 open half the time", 50, 1'b0);
    case_storm("storm behind an earlier request of the line", 100, 1'b1);
    case_order_kept("write then read of one line and group", OP_WRITE, OP_READ);
    case_order_kept("two releases of one requester", OP_RELEASE, OP_RELEASE);

    // random traffic with one reset in the middle, and a push in its first cycle
    reset_at = random_cycles / 2;
    random_phase(reset_at);
    apply_reset(2);
    set_levels(1'b1);
    run_cycle(1'b1, OP_WRITE, 1, '0, WAKE_ORDER);
    random_phase(random_cycles - reset_at);
    drain("random");

    if (errors != 0) begin
      $fatal(1, "bzm_fair testbench FAILED with %0d errors after %0d cycles", errors, cycle_count);
    end
    $display("bzm_fair testbench PASSED after %0d cycles, %0d replays, worst wait %0d of %0d",
             cycle_count, served, worst_wait, SERVICE_BOUND);
    $finish;
  end

  // watchdog
  initial begin
    int limit;
    if (!$value$plusargs("cycles=%d", limit)) limit = RANDOM_CYCLES_DEFAULT;
    repeat (limit + 20000) @(posedge clk);
    $fatal(1, "bzm_fair testbench: cycle watchdog expired");
  end

endmodule
