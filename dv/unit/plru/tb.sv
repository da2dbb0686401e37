// Replacement testbench: the PLRU state flops and the victim picker against a tree-PLRU model.
module tb;
  import bzm_pkg::*;

  localparam int unsigned STEPS_DEFAULT = 20000;
  localparam int unsigned MIN_EXACT = 2000;  // victim checks with one allowed answer

  // DUT PORTS
  logic              clk;
  logic              rst_n;
  logic              clear_valid;
  logic [ SET_W-1:0] clear_set;
  logic [ SET_W-1:0] read_set;
  logic [PLRU_W-1:0] read_bits;
  logic              update_valid;
  logic [ SET_W-1:0] update_set;
  logic [PLRU_W-1:0] update_bits;
  logic              check;
  logic [  WAYS-1:0] line_valid;
  logic [  WAYS-1:0] pinned;
  logic              found;
  logic [  WAYS-1:0] onehot;
  logic [ WAY_W-1:0] touch_way;
  logic [PLRU_W-1:0] touched;

  bzm_req_plru u_state (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_clear_valid (clear_valid),
      .i_clear_set   (clear_set),
      .i_read_set    (read_set),
      .o_read_bits   (read_bits),
      .i_update_valid(update_valid),
      .i_update_set  (update_set),
      .i_update_bits (update_bits)
  );

  bzm_req_victim u_pick (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_check     (check),
      .i_plru      (read_bits),
      .i_line_valid(line_valid),
      .i_pinned    (pinned),
      .o_found     (found),
      .o_onehot    (onehot),
      .i_touch_way (touch_way),
      .o_touched   (touched)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // REFERENCE MODEL
  // Nodes are numbered as a heap over the ways in order (node n has children 2n+1 and 2n+2), and
  // each remembers which child was touched last: -1 unknown, 0 lower half, 1 upper half. The model
  // never looks at the state bits, so it holds whatever encoding the flops use. A set is unknown
  // after a clear until its ways have been touched.
  int m_node[SETS][PLRU_W];

  int errors;
  int exact_checks;
  int loose_checks;
  bit [WAYS-1:0] exact_ways;  // ways seen as the one allowed victim
  bit [PLRU_W-1:0] cleared_bits;
  bit cleared_seen;

  function automatic void fail(input string msg);
    errors++;
    if (errors <= 30) $display("ERROR @%0t: %s", $time, msg);
  endfunction

  function automatic bit [WAYS-1:0] span_mask(input int lo, input int size);
    bit [WAYS-1:0] mask = '0;
    for (int w = lo; w < lo + size; w++) mask[w] = 1'b1;
    return mask;
  endfunction

  function automatic void model_touch(input int set, input int way);
    int node = 0;
    int lo = 0;
    int size = WAYS;
    while (size > 1) begin
      int half = size / 2;
      int upper = int'(way >= lo + half);
      m_node[set][node] = upper;
      node = 2 * node + 1 + upper;
      if (upper != 0) lo += half;
      size = half;
    end
  endfunction

  function automatic void model_clear(input int set);
    for (int n = 0; n < PLRU_W; n++) m_node[set][n] = -1;
  endfunction

  // every way a tree-PLRU descent over `allowed` can end at
  function automatic bit [WAYS-1:0] model_victims(input int set, input bit [WAYS-1:0] allowed,
                                                  input int node, input int lo, input int size);
    int half;
    bit [WAYS-1:0] lower, upper;
    if (size == 1) return allowed & span_mask(lo, 1);
    half  = size / 2;
    lower = allowed & span_mask(lo, half);
    upper = allowed & span_mask(lo + half, half);
    case (m_node[set][node])
      0: begin
        if (upper != '0) return model_victims(set, allowed, 2 * node + 2, lo + half, half);
        return model_victims(set, allowed, 2 * node + 1, lo, half);
      end
      1: begin
        if (lower != '0) return model_victims(set, allowed, 2 * node + 1, lo, half);
        return model_victims(set, allowed, 2 * node + 2, lo + half, half);
      end
      default: begin
        bit [WAYS-1:0] ends = '0;
        if (lower != '0) ends |= model_victims(set, allowed, 2 * node + 1, lo, half);
        if (upper != '0) ends |= model_victims(set, allowed, 2 * node + 2, lo + half, half);
        return ends;
      end
    endcase
  endfunction

  // Unpinned invalid ways come first, then any unpinned way.
  function automatic bit [WAYS-1:0] expected_victims(input int set, input bit [WAYS-1:0] valid,
                                                     input bit [WAYS-1:0] pins);
    bit [WAYS-1:0] free = ~pins;
    bit [WAYS-1:0] empty = free & ~valid;
    if (free == '0) return '0;
    return model_victims(set, empty != '0 ? empty : free, 0, 0, WAYS);
  endfunction

  // STIMULUS
  task automatic idle_inputs();
    clear_valid  = 1'b0;
    clear_set    = '0;
    update_valid = 1'b0;
    update_set   = '0;
    update_bits  = '0;
    check        = 1'b0;
    line_valid   = '1;
    pinned       = '0;
    touch_way    = '0;
  endtask

  // Holds the set on the read port for two edges, so the read may be registered or not.
  task automatic read_state(input int set, output bit [PLRU_W-1:0] bits);
    read_set = SET_W'(set);
    repeat (2) @(posedge clk);
    #1;
    bits = read_bits;
  endtask

  task automatic clear_one(input int set);
    @(posedge clk);
    #1;
    clear_valid = 1'b1;
    clear_set   = SET_W'(set);
    @(posedge clk);
    #1;
    clear_valid = 1'b0;
    model_clear(set);
  endtask

  // Asks for a victim of the set, checks it and returns the way chosen or -1.
  task automatic pick(input int set, input bit [WAYS-1:0] valid, input bit [WAYS-1:0] pins,
                      output int way);
    bit [PLRU_W-1:0] bits;
    bit [WAYS-1:0] allowed;
    read_state(set, bits);
    line_valid = valid;
    pinned     = pins;
    check      = 1'b1;
    #1;
    allowed = expected_victims(set, valid, pins);
    way     = -1;
    if (allowed == '0) begin
      if (found) fail($sformatf("set %0d: victim found with every way pinned (pinned %h)", set, pins));
    end else if (!found) begin
      fail($sformatf("set %0d: no victim found, pinned %h valid %h", set, pins, valid));
    end else if (!$onehot(onehot)) begin
      fail($sformatf("set %0d: victim %h is not one-hot", set, onehot));
    end else begin
      way = $clog2(onehot);
      if ((onehot & allowed) == '0)
        fail($sformatf("set %0d: victim way %0d, model allows %h (valid %h pinned %h state %h)", set,
                       way, allowed, valid, pins, bits));
      if ($onehot(allowed)) begin
        exact_checks++;
        exact_ways[way] = 1'b1;
      end else begin
        loose_checks++;
      end
    end
    check = 1'b0;
  endtask

  // Touches one way of the set through the picker's touch output and the update port.
  task automatic touch(input int set, input int way);
    bit [PLRU_W-1:0] bits;
    read_state(set, bits);
    touch_way = WAY_W'(way);
    #1;
    update_valid = 1'b1;
    update_set   = SET_W'(set);
    update_bits  = touched;
    @(posedge clk);
    #1;
    update_valid = 1'b0;
    model_touch(set, way);
  endtask

  // The same touch twice leaves the state as one touch does.
  task automatic check_idempotent(input int set, input int way);
    bit [PLRU_W-1:0] once;
    touch(set, way);
    read_state(set, once);
    touch_way = WAY_W'(way);
    #1;
    if (touched !== once)
      fail($sformatf("set %0d: touching way %0d again changes the state %h to %h", set, way, once,
                     touched));
  endtask

  task automatic check_cleared(input int set);
    bit [PLRU_W-1:0] bits;
    read_state(set, bits);
    if (!cleared_seen) begin
      cleared_bits = bits;
      cleared_seen = 1'b1;
    end else if (bits !== cleared_bits) begin
      fail($sformatf("set %0d reads %h after a clear, other cleared sets read %h", set, bits,
                     cleared_bits));
    end
  endtask

  function automatic bit [WAYS-1:0] random_valid();
    case ($urandom_range(9))
      0, 1:    return WAYS'($urandom) | WAYS'($urandom);
      2:       return ~(WAYS'(1) << $urandom_range(WAYS - 1));
      3:       return WAYS'($urandom) & WAYS'($urandom);
      default: return '1;
    endcase
  endfunction

  function automatic bit [WAYS-1:0] random_pins();
    case ($urandom_range(9))
      0:       return ~(WAYS'(1) << $urandom_range(WAYS - 1));
      1:       return WAYS'($urandom) | WAYS'($urandom);
      2, 3:    return WAYS'($urandom) & WAYS'($urandom);
      4:       return '1;
      default: return '0;
    endcase
  endfunction

  function automatic int random_set();
    case ($urandom_range(7))
      0:       return 0;
      1:       return SETS - 1;
      2:       return SETS / 2;
      3:       return SETS / 2 - 1;
      4:       return 1;
      default: return $urandom_range(SETS - 1);
    endcase
  endfunction

  // DIRECTED AND RANDOM SEQUENCES
  initial begin
    int steps;
    int way;
    int order[WAYS];
    if (!$value$plusargs("steps=%d", steps)) steps = STEPS_DEFAULT;
    errors       = 0;
    exact_checks = 0;
    loose_checks = 0;
    exact_ways   = '0;
    cleared_seen = 1'b0;
    read_set     = '0;
    idle_inputs();
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;

    // clear every set, as the tag walk does
    for (int s = 0; s < SETS; s++) clear_one(s);
    for (int s = 0; s < SETS; s += 51) check_cleared(s);

    // ways touched in order: the least recent is the first
    for (int w = 0; w < WAYS; w++) touch(3, w);
    pick(3, '1, '0, way);
    if (way != 0) fail($sformatf("after touching ways 0 to 15 in order the victim is %0d, not 0", way));
    for (int w = WAYS - 1; w >= 0; w--) touch(4, w);
    pick(4, '1, '0, way);
    if (way != WAYS - 1) fail($sformatf("after touching ways 15 to 0 the victim is %0d, not 15", way));

    // each way in turn is the only one left unpinned, or the only invalid one
    for (int w = 0; w < WAYS; w++) begin
      pick(3, '1, ~(WAYS'(1) << w), way);
      if (way != w) fail($sformatf("only way %0d unpinned, victim %0d", w, way));
      touch(3, w);
      pick(3, ~(WAYS'(1) << w), '0, way);
      if (way != w) fail($sformatf("only way %0d invalid and just touched, victim %0d", w, way));
    end
    pick(3, '0, '1, way);
    if (way != -1) fail("a victim with every way pinned");

    // an invalid way that is pinned is passed over for a valid one
    pick(3, ~WAYS'(1), WAYS'(1), way);
    if (way == 0) fail("pinned invalid way 0 chosen");

    // random orders of all sixteen ways, each repeated touch of the victim walks the set
    for (int round = 0; round < 64; round++) begin
      int set;
      set = random_set();
      for (int w = 0; w < WAYS; w++) order[w] = w;
      order.shuffle();
      for (int w = 0; w < WAYS; w++) touch(set, order[w]);
      for (int k = 0; k < 2 * WAYS; k++) begin
        pick(set, '1, '0, way);
        if (way >= 0) touch(set, way);
      end
    end
    for (int w = 0; w < WAYS; w++) check_idempotent(7, w);

    // random hits, allocations, pins, invalid ways and clears
    for (int step = 0; step < steps && errors < 30; step++) begin
      int set;
      set = random_set();
      if ($urandom_range(199) == 0) begin
        clear_one(set);
        check_cleared(set);
      end
      pick(set, random_valid(), random_pins(), way);
      if (way >= 0 && $urandom_range(9) < 6) touch(set, way);
      else touch(set, $urandom_range(WAYS - 1));
    end

    $display("exact victim checks %0d, loose %0d, ways seen as exact victims %h", exact_checks,
             loose_checks, exact_ways);
    if (exact_checks < MIN_EXACT) fail($sformatf("only %0d exact victim checks", exact_checks));
    if (exact_ways != '1) fail($sformatf("not every way was an exact victim: %h", exact_ways));
    if (errors != 0) $fatal(1, "replacement testbench FAILED with %0d errors", errors);
    $display("replacement testbench PASSED");
    $finish;
  end

  // watchdog
  initial begin
    repeat (2000000) @(posedge clk);
    $fatal(1, "replacement testbench: cycle watchdog expired");
  end

endmodule
