// Far engine testbench with its own AXI atomic memory, slice drop and buffer eviction models.
module tb;
  import bzm_amo_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned CHUNKS = 8;
  localparam chunk_t BASE_CHUNK = CHUNK_W'(42'h0ab_cde0_0010);
  localparam int unsigned F32_CHUNK = 5;  // F32 ADD only, so its words stay small whole numbers
  localparam int unsigned LANE_ERROR_CHUNK = 6;  // word 3 answers SLVERR or DECERR
  localparam int unsigned DROP_ERROR_CHUNK = 7;  // every drop answered with error
  localparam int unsigned STALL_REQUESTS = 5;  // at least 40 lanes, more than 32
  localparam int unsigned SHORT_REQUESTS = 1500;
  localparam int unsigned LONG_REQUESTS = 600;
  localparam int unsigned SINGLE_REQUESTS = 600;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = ~clk;

  // DUT PORTS
  logic                        req_valid;
  logic                        req_ready;
  far_req_t                    req;
  far_tag_t   [ FAR_SLOTS-1:0] tags;
  logic       [ FAR_SLOTS-1:0] wake;
  logic       [REQUESTERS-1:0] busy_ids;
  logic                        evict_valid;
  logic                        evict_ready;
  logic       [     BUF_W-1:0] evict_entry;
  logic                        evict_done_valid;
  logic       [     BUF_W-1:0] evict_done_entry;
  logic                        drop_valid;
  logic                        drop_ready;
  drop_t                       drop;
  logic                        drop_done_valid;
  drop_done_t                  drop_done;
  logic                        rsp_valid;
  logic                        rsp_ready;
  amo_rsp_t                    rsp;
  logic                        awvalid;
  logic                        awready;
  logic       [  AXI_ID_W-1:0] awid;
  logic       [    ADDR_W-1:0] awaddr;
  logic       [ AXI_LEN_W-1:0] awlen;
  logic       [           2:0] awsize;
  logic       [           1:0] awburst;
  logic       [           3:0] awcache;
  logic       [           2:0] awprot;
  logic       [AXI_ATOP_W-1:0] awatop;
  logic       [AXI_USER_W-1:0] awuser;
  logic                        wvalid;
  logic                        wready;
  logic       [AXI_DATA_W-1:0] wdata;
  logic       [AXI_STRB_W-1:0] wstrb;
  logic                        wlast;
  logic                        bvalid;
  logic                        bready;
  logic       [  AXI_ID_W-1:0] bid;
  logic       [           1:0] bresp;
  logic                        rvalid;
  logic                        rready;
  logic       [  AXI_ID_W-1:0] rid;
  logic       [AXI_DATA_W-1:0] rdata;
  logic       [           1:0] rresp;
  logic                        rlast;
  logic                        evt_far;
  logic       [ FAR_CNT_W-1:0] evt_pending;
  logic       [ FAR_ERR_W-1:0] evt_far_error;
  logic                        evt_drop_error;

  bzm_amo_far u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_req_valid       (req_valid),
      .o_req_ready       (req_ready),
      .i_req             (req),
      .o_tags            (tags),
      .o_wake            (wake),
      .o_busy_ids        (busy_ids),
      .o_evict_valid     (evict_valid),
      .i_evict_ready     (evict_ready),
      .o_evict_entry     (evict_entry),
      .i_evict_done_valid(evict_done_valid),
      .i_evict_done_entry(evict_done_entry),
      .o_drop_valid      (drop_valid),
      .i_drop_ready      (drop_ready),
      .o_drop            (drop),
      .i_drop_done_valid (drop_done_valid),
      .i_drop_done       (drop_done),
      .o_rsp_valid       (rsp_valid),
      .i_rsp_ready       (rsp_ready),
      .o_rsp             (rsp),
      .o_awvalid         (awvalid),
      .i_awready         (awready),
      .o_awid            (awid),
      .o_awaddr          (awaddr),
      .o_awlen           (awlen),
      .o_awsize          (awsize),
      .o_awburst         (awburst),
      .o_awcache         (awcache),
      .o_awprot          (awprot),
      .o_awatop          (awatop),
      .o_awuser          (awuser),
      .o_wvalid          (wvalid),
      .i_wready          (wready),
      .o_wdata           (wdata),
      .o_wstrb           (wstrb),
      .o_wlast           (wlast),
      .i_bvalid          (bvalid),
      .o_bready          (bready),
      .i_bid             (bid),
      .i_bresp           (bresp),
      .i_rvalid          (rvalid),
      .o_rready          (rready),
      .i_rid             (rid),
      .i_rdata           (rdata),
      .i_rresp           (rresp),
      .i_rlast           (rlast),
      .o_evt_far         (evt_far),
      .o_evt_pending     (evt_pending),
      .o_evt_far_error   (evt_far_error),
      .o_evt_drop_error  (evt_drop_error)
  );

  // RANDOM NUMBERS
  // Own generator, so both simulators draw the same sequence from one seed.
  int unsigned seed;
  logic [63:0] rng_state;

  function automatic int unsigned rnd(input int unsigned range);
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return range == 0 ? 0 : int'(rng_state[62:31] % range);
  endfunction

  function automatic logic [31:0] rnd32();
    logic [31:0] high;
    logic [31:0] low;
    high = rnd(65536);
    low  = rnd(65536);
    return {high[15:0], low[15:0]};
  endfunction

  // F32 ON WHOLE NUMBERS
  // The F32 chunk only ever holds whole numbers below 2^24, which add exactly.
  function automatic logic [31:0] int_to_f32(input int unsigned value);
    int unsigned exponent;
    if (value == 0) return 32'h0;
    exponent = 0;
    while ((value >> exponent) > 1) exponent++;
    return {1'b0, 8'(127 + exponent), 23'((value << (23 - exponent)) & 32'h7F_FFFF)};
  endfunction

  function automatic int unsigned f32_to_int(input logic [31:0] bits);
    int exponent;
    if (bits[30:0] == 0) return 0;
    exponent = int'(bits[30:23]) - 127;
    return ({9'd1, bits[22:0]} >> (23 - exponent));
  endfunction

  // CHECKS
  int errors = 0;
  longint cycle = 0;

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  // WORD ADDRESSES
  function automatic chunk_t chunk_at(input int unsigned index);
    return BASE_CHUNK + chunk_t'(index);
  endfunction

  function automatic longint word_of(input chunk_t chunk, input int unsigned word);
    return (longint'(chunk) << 4) + longint'(word);
  endfunction

  // REFERENCE: THE OPERATIONS TABLE OF THE SPECIFICATION
  logic [31:0] ref_mem[longint];

  function automatic logic [63:0] spec_new(input logic [3:0] amo_op, input logic [2:0] amo_type,
                                           input logic [63:0] old, input logic [63:0] x,
                                           input logic [63:0] c);
    logic wide;
    logic signed_type;
    logic less;  // old < x in the type's ordering
    logic [63:0] result;
    wide        = is_wide_type(amo_type);
    signed_type = amo_type == TYPE_S32 || amo_type == TYPE_S64;
    if (wide) less = signed_type ? $signed(old) < $signed(x) : old < x;
    else less = signed_type ? $signed(old[31:0]) < $signed(x[31:0]) : old[31:0] < x[31:0];
    case (amo_op)
      AMO_ADD:
      result = amo_type == TYPE_F32 ? 64'(int_to_f32(f32_to_int(old[31:0]) + f32_to_int(x[31:0]))) :
          old + x;
      AMO_MIN: result = less ? old : x;
      AMO_MAX: result = less ? x : old;
      AMO_AND: result = old & x;
      AMO_OR: result = old | x;
      AMO_XOR: result = old ^ x;
      AMO_INC: result = !less ? 64'd0 : old + 1;
      AMO_DEC: begin
        logic zero;
        logic greater;
        zero = wide ? old == 0 : old[31:0] == 0;
        greater = !less && (wide ? old != x : old[31:0] != x[31:0]);
        result = zero || greater ? x : old - 1;
      end
      AMO_EXCH: result = x;
      AMO_CAS: result = (wide ? old == c : old[31:0] == c[31:0]) ? x : old;
      default: result = old;
    endcase
    return wide ? result : {32'h0, result[31:0]};
  endfunction

  typedef struct {
    logic [REQ_ID_W-1:0]   id;
    bzm_pkg::rsp_op_e      op;
    logic [CHUNK_BITS-1:0] data;
    logic                  error;
    logic                  acquire;
    bzm_pkg::scope_e       scope;
    longint                taken;
  } expect_t;

  expect_t expected[int];  // by tag
  longint aw_order[chunk_t][$];  // lane addresses of each chunk in the order they must issue

  // Atomics of one chunk reach memory in the order they were taken, so the reference
  // performs each in full when it is taken.
  task automatic reference_take(input far_req_t r);
    expect_t e;
    logic wide;
    int unsigned chunk_index;
    wide = is_wide_type(r.req.amo_type);
    chunk_index = int'(r.req.chunk - BASE_CHUNK);
    e.id = r.req.id;
    e.op = r.req.op == REQ_ATOMIC ? bzm_pkg::RSP_READ_DATA : bzm_pkg::RSP_WRITE_ACK;
    e.data = '0;
    e.error = chunk_index == DROP_ERROR_CHUNK;
    e.acquire = r.req.sem[0];
    e.scope = r.req.scope;
    e.taken = cycle;
    if (!e.error) begin
      for (int l = 0; l < LANES; l += (wide ? 2 : 1)) begin
        logic [63:0] old;
        logic [63:0] x;
        logic [63:0] c;
        logic [63:0] result;
        logic lane_error;
        if (!r.req.mask[4*l]) continue;
        aw_order[r.req.chunk].push_back((longint'(r.req.chunk) << 6) + 4 * l);
        old = {wide ? ref_mem[word_of(r.req.chunk, l+1)] : 32'h0, ref_mem[word_of(r.req.chunk, l)]};
        x = {wide ? r.req.data[32*(l+1)+:32] : 32'h0, r.req.data[32*l+:32]};
        c = {wide ? r.req.cmp[32*(l+1)+:32] : 32'h0, r.req.cmp[32*l+:32]};
        lane_error = chunk_index == LANE_ERROR_CHUNK && (l == 3 || (wide && l == 2));
        if (lane_error) begin
          e.error = 1'b1;
          continue;
        end
        result = spec_new(r.req.amo_op, r.req.amo_type, old, x, c);
        ref_mem[word_of(r.req.chunk, l)] = result[31:0];
        if (wide) ref_mem[word_of(r.req.chunk, l+1)] = result[63:32];
        if (r.req.op == REQ_ATOMIC) begin
          e.data[32*l+:32] = old[31:0];
          if (wide) e.data[32*(l+1)+:32] = old[63:32];
        end
      end
    end
    if (e.error) e.data = '0;
    if (expected.exists(int'(r.req.tag)))
      fail($sformatf("tag %0d reused while outstanding", r.req.tag));
    expected[int'(r.req.tag)] = e;
  endtask

  // REQUEST SOURCE
  // Offers change while not taken, as I2's decision can.
  int unsigned tag_next = 0;
  int unsigned taken_count = 0;
  int unsigned answered_count = 0;
  int unsigned error_answers = 0;
  int unsigned error_txns = 0;
  int unsigned drop_errors = 0;
  int unsigned evt_far_count = 0;
  int unsigned evt_far_error_count = 0;
  int unsigned evt_drop_error_count = 0;
  int unsigned evt_far_misses = 0;  // cycles whose AXI atomic event is not the first AWVALID
  int unsigned evt_error_misses = 0;  // cycles whose error event is not last cycle's first errors
  int unsigned error_pairs = 0;  // cycles with two error events
  int unsigned error_both = 0;  // AXI atomics with an error on B and R in one cycle
  bit source_on = 0;
  int unsigned take_limit = 0;
  bit took = 0;
  int unsigned source_chunks = CHUNKS;  // chunk indices below this are drawn
  bit full_lanes = 0;
  bit single_lane = 0;
  bit directed = 0;  // the sequence drives the request port itself

  function automatic far_req_t make_request(input int unsigned chunk_index);
    far_req_t r;
    logic wide;
    r = '0;
    r.req.cls = CLASS_FAR;
    r.req.policy = bzm_pkg::POLICY_WT;
    r.req.chunk = chunk_at(chunk_index);
    r.req.op = rnd(2) == 0 ? REQ_REDUCE : REQ_ATOMIC;
    if (chunk_index == F32_CHUNK) begin
      r.req.amo_type = TYPE_F32;
      r.req.amo_op   = AMO_ADD;
    end else begin
      r.req.amo_type = 3'(rnd(4));
      r.req.amo_op   = 4'(rnd(r.req.op == REQ_REDUCE ? 8 : 10));
    end
    wide = is_wide_type(r.req.amo_type);
    for (int l = 0; l < LANES; l += (wide ? 2 : 1)) begin
      if (full_lanes || rnd(3) == 0) r.req.mask[4*l+:4] = 4'hF;
      if (wide && r.req.mask[4*l]) r.req.mask[4*(l+1)+:4] = 4'hF;
    end
    if (single_lane) r.req.mask = '0;
    if (r.req.mask == '0) begin
      if (wide) r.req.mask[8*rnd(PAIRS)+:8] = 8'hFF;
      else r.req.mask[4*rnd(LANES)+:4] = 4'hF;
    end
    for (int l = 0; l < LANES; l++) begin
      if (chunk_index == F32_CHUNK) r.req.data[32*l+:32] = int_to_f32(rnd(40));
      else
        r.req.data[32*l+:32] = rnd(4) == 0 ? rnd32() : (rnd(2) == 0 ? 32'(rnd(8)) : -32'(rnd(4)));
      r.req.cmp[32*l+:32] = 32'(rnd(4));
    end
    r.req.sem = sem_e'(rnd(4));
    r.req.scope = bzm_pkg::scope_e'(rnd(3));
    r.req.id = REQ_ID_W'(rnd(REQUESTERS - 1));
    r.req.tag = TXN_TAG_W'(tag_next);
    // A chunk under a far slot has no buffer entry, since its local atomics are held.
    r.buf_hit = rnd(4) == 0;
    for (int s = 0; s < FAR_SLOTS; s++)
    if (tags[s].valid && tags[s].chunk == r.req.chunk) r.buf_hit = 0;
    r.buf_entry = BUF_W'(rnd(BUF_ENTRIES));
    return r;
  endfunction

  // AXI MEMORY
  // Performs each AXI atomic from its AW and W alone, with the operation its AWATOP and
  // AWUSER name, and answers each ID in order after a random latency.
  logic [31:0] axi_mem[longint];
  int unsigned lat_min = 2;
  int unsigned lat_max = 40;
  bit axi_stall = 0;

  typedef struct {
    logic [AXI_ID_W-1:0]   id;
    logic [ADDR_W-1:0]     addr;
    logic [2:0]            size;
    logic [AXI_ATOP_W-1:0] atop;
    logic [AXI_USER_W-1:0] user;
    longint                taken;  // cycle of the AW handshake
  } aw_t;

  typedef struct {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
  } w_t;

  typedef struct {
    longint                due;
    logic [1:0]            resp;
    logic [AXI_DATA_W-1:0] data;
    int                    txn;
  } beat_t;

  aw_t aw_queue[$];
  w_t w_queue[$];
  beat_t b_queue[FAR_SLOTS][$];
  beat_t r_queue[FAR_SLOTS][$];
  longint b_last[FAR_SLOTS];
  longint r_last[FAR_SLOTS];
  int outstanding = 0;  // AWs taken whose B and R (if any) have not both come
  int unsigned aw_count = 0;
  int txn_next = 0;
  int txn_owed[int];
  int max_outstanding = 0;
  longint pending_sum = 0;
  longint pending_cycles = 0;
  longint txn_aw_at[int];
  longint pending_total = 0;  // pending count summed over every cycle
  longint interval_total = 0;  // cycles from AW handshake to last response, summed
  int unsigned closed_total = 0;  // AXI atomics whose last response was taken
  int unsigned pending_peak = 0;
  int open_before = 0;  // outstanding at the start of the cycle
  int unsigned pending_misses = 0;  // cycles whose pending event differs from open_before
  longint txn_failed_at[int];  // cycle of the transaction's first error response
  int unsigned first_errors = 0;  // first error responses taken in this cycle
  int unsigned first_errors_before = 0;  // the same, in the cycle before

  function automatic logic [63:0] axi_apply(input aw_t aw, input logic [63:0] old,
                                            input logic [63:0] x, input logic [63:0] c,
                                            input int unsigned bytes);
    logic [63:0] mask;
    logic signed_compare;
    logic less;
    logic [63:0] result;
    mask = bytes == 8 ? '1 : 64'hFFFF_FFFF;
    signed_compare = aw.atop[2:0] == ATOP_SMAX || aw.atop[2:0] == ATOP_SMIN;
    if (aw.user[3:2] != USER_OP_NONE) signed_compare = aw.user[4];
    if (bytes == 8) less = signed_compare ? $signed(old) < $signed(x) : old < x;
    else less = signed_compare ? $signed(old[31:0]) < $signed(x[31:0]) : old[31:0] < x[31:0];
    if (aw.atop == ATOP_SWAP) return x;
    if (aw.atop == ATOP_COMPARE) return old == c ? x : old;
    case (aw.user[3:2])
      USER_OP_INC: return (!less ? 64'd0 : old + 1) & mask;
      USER_OP_DEC: return ((old == 0 || (!less && old != x)) ? x : old - 1) & mask;
      USER_OP_FADD: return 64'(int_to_f32(f32_to_int(old[31:0]) + f32_to_int(x[31:0])));
      default: ;
    endcase
    case (aw.atop[2:0])
      ATOP_ADD: result = old + x;
      ATOP_CLR: result = old & ~x;
      ATOP_EOR: result = old ^ x;
      ATOP_SET: result = old | x;
      ATOP_SMAX, ATOP_UMAX: result = less ? x : old;
      default: result = less ? old : x;
    endcase
    return result & mask;
  endfunction

  task automatic axi_perform(input aw_t aw, input w_t w);
    int unsigned bytes;
    int unsigned offset;
    int unsigned window;
    int unsigned swap_offset;
    logic [AXI_STRB_W-1:0] strb;
    logic [63:0] old;
    logic [63:0] x;
    logic [63:0] c;
    logic [63:0] result;
    logic error;
    longint word;
    beat_t beat;
    int unsigned chunk_index;
    logic [5:0] lane_offset;
    bit compare;
    compare = aw.atop == ATOP_COMPARE;
    bytes   = compare ? (1 << (aw.size - 1)) : (1 << aw.size);
    offset  = int'(aw.addr[4:0]);
    window  = compare ? 2 * bytes : bytes;
    if (offset % bytes != 0) fail($sformatf("AWADDR %h not aligned to %0d bytes", aw.addr, bytes));
    swap_offset = (offset & ~(window - 1)) + ((offset % window == 0) ? bytes : 0);
    strb = '0;
    for (int b = 0; b < int'(window); b++) strb[(offset&~(window-1))+b] = 1'b1;
    if (w.strb != strb)
      fail($sformatf("WSTRB %h for AWADDR %h size %0d", w.strb, aw.addr, aw.size));
    x = '0;
    c = '0;
    for (int b = 0; b < int'(bytes); b++) begin
      if (compare) begin
        c[8*b+:8] = w.data[8*(offset+b)+:8];
        x[8*b+:8] = w.data[8*(swap_offset+b)+:8];
      end else begin
        x[8*b+:8] = w.data[8*(offset+b)+:8];
      end
    end
    word = longint'(aw.addr >> 2);
    old = {bytes == 8 ? axi_mem[word+1] : 32'h0, axi_mem[word]};
    chunk_index = int'(chunk_of(aw.addr) - BASE_CHUNK);
    lane_offset = aw.addr[5:0];
    error = chunk_index == LANE_ERROR_CHUNK && lane_offset <= 6'd12 && lane_offset + 6'(bytes) > 6'd12;
    if (error) error_txns++;
    if (!error) begin
      result = axi_apply(aw, old, x, c, bytes);
      axi_mem[word] = result[31:0];
      if (bytes == 8) axi_mem[word+1] = result[63:32];
    end
    beat.resp = error ?
        (rnd(2) == 0 ? 2'b10 : 2'b11) : (rnd(4) == 0 ? AXI_RESP_EXOKAY : AXI_RESP_OKAY);
    beat.data = {8{rnd32()}};
    beat.txn = txn_next;
    txn_owed[txn_next] = aw.atop[5] ? 2 : 1;
    txn_aw_at[txn_next] = aw.taken;
    txn_next++;
    for (int b = 0; b < int'(bytes); b++) beat.data[8*(offset+b)+:8] = old[8*b+:8];
    beat.due = cycle + lat_min + rnd(lat_max - lat_min + 1);
    if (beat.due <= b_last[aw.id]) beat.due = b_last[aw.id] + 1;
    b_last[aw.id] = beat.due;
    b_queue[aw.id].push_back(beat);
    if (aw.atop[5]) begin
      beat.due = cycle + lat_min + rnd(lat_max - lat_min + 1);
      if (beat.due <= r_last[aw.id]) beat.due = r_last[aw.id] + 1;
      r_last[aw.id] = beat.due;
      r_queue[aw.id].push_back(beat);
    end
  endtask

  // SLICE DROP AND BUFFER EVICTION MODELS
  typedef struct {
    longint                due;
    logic [FAR_SLOT_W-1:0] slot;
    logic                  error;
  } drop_wait_t;

  drop_wait_t drop_waits[$];
  longint evict_due = -1;
  logic [BUF_W-1:0] evict_held;
  int evicts_done = 0;
  int drops_taken = 0;

  // per slot, from the ports: chunk, dropped without error, eviction owed before its drop
  chunk_t slot_chunk[FAR_SLOTS];
  bit slot_dropped[FAR_SLOTS];
  bit chunk_owes_evict[chunk_t];
  int unsigned evict_owed_entry[chunk_t];
  chunk_t evicting_chunk[$];

  task automatic beat_taken(input beat_t beat);
    if (beat.resp[1] && !txn_failed_at.exists(beat.txn)) begin
      txn_failed_at[beat.txn] = cycle;
      first_errors++;
    end else if (beat.resp[1] && txn_failed_at[beat.txn] == cycle) begin
      error_both++;
    end
    txn_owed[beat.txn]--;
    if (txn_owed[beat.txn] == 0) begin
      interval_total += cycle - txn_aw_at[beat.txn];
      closed_total++;
      txn_aw_at.delete(beat.txn);
      txn_owed.delete(beat.txn);
      txn_failed_at.delete(beat.txn);
      outstanding--;
    end
  endtask

  far_tag_t [FAR_SLOTS-1:0] tags_seen = '0;

  // OBSERVE AT THE CLOCK EDGE
  logic aw_wait_r = 0;
  logic w_wait_r = 0;
  logic [AXI_ID_W+ADDR_W+3+AXI_ATOP_W+AXI_USER_W-1:0] aw_seen_r;
  logic [AXI_DATA_W+AXI_STRB_W-1:0] w_seen_r;

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;

      // stability of AW and W
      if (aw_wait_r && (!awvalid || {awid, awaddr, awsize, awatop, awuser} != aw_seen_r))
        fail("AW changed before AWREADY");
      if (w_wait_r && (!wvalid || {wdata, wstrb} != w_seen_r)) fail("W changed before WREADY");
      // event of an AXI atomic in the first cycle of its AW
      if (evt_far != (awvalid && !aw_wait_r)) begin
        if (evt_far_misses == 0)
          $display("cycle %0d: far atomic event %0d, AWVALID %0d after %0d AW stall", cycle,
                   evt_far, awvalid, aw_wait_r);
        evt_far_misses++;
      end
      aw_wait_r <= awvalid && !awready;
      w_wait_r  <= wvalid && !wready;
      aw_seen_r <= {awid, awaddr, awsize, awatop, awuser};
      w_seen_r  <= {wdata, wstrb};

      // request taken
      took = req_valid && req_ready;
      if (took) begin
        bit slot_exists;
        slot_exists = 0;
        for (int s = 0; s < FAR_SLOTS; s++)
        if (tags[s].valid && tags[s].chunk == req.req.chunk) slot_exists = 1;
        if (!slot_exists && req.buf_hit) begin
          chunk_owes_evict[req.req.chunk] = 1;
          evict_owed_entry[req.req.chunk] = req.buf_entry;
          evicting_chunk.push_back(req.req.chunk);
        end
        reference_take(req);
        taken_count++;
        tag_next = (tag_next + 1) % 256;
      end

      // eviction
      if (evict_valid && evict_ready) begin
        if (evicting_chunk.size() == 0) fail("eviction nobody asked for");
        else begin
          chunk_t c;
          c = evicting_chunk.pop_front();
          if (evict_entry != BUF_W'(evict_owed_entry[c]))
            fail($sformatf("evicted entry %0d, expected %0d", evict_entry, evict_owed_entry[c]));
          evict_held = evict_entry;
          evict_due = cycle + 2 + rnd(12);
          chunk_owes_evict[c] = 0;
        end
      end
      if (evict_done_valid) evicts_done++;

      // drop
      if (drop_valid && drop_ready) begin
        drop_wait_t d;
        if (chunk_owes_evict.exists(drop.chunk) && chunk_owes_evict[drop.chunk])
          fail("drop before the chunk's eviction");
        d.due   = cycle + 3 + rnd(30);
        d.slot  = drop.slot;
        d.error = int'(drop.chunk - BASE_CHUNK) == DROP_ERROR_CHUNK;
        if (d.error) drop_errors++;
        drop_waits.push_back(d);
        slot_chunk[drop.slot] = drop.chunk;
        drops_taken++;
      end
      if (drop_done_valid && !drop_done.error) slot_dropped[drop_done.slot] = 1;
      for (int s = 0; s < FAR_SLOTS; s++) if (wake[s]) slot_dropped[s] = 0;

      // slots freed with their wake pulse
      for (int s = 0; s < FAR_SLOTS; s++) begin
        if (wake[s] != (tags_seen[s].valid && !tags[s].valid))
          fail($sformatf("slot %0d freed without its wake, or woken while held", s));
      end
      tags_seen = tags;

      // AW and W
      open_before = outstanding;
      if (awvalid && awready) begin
        aw_t aw;
        if (aw_order[chunk_of(awaddr)].size() == 0)
          fail($sformatf("AW %h that no request asked for", awaddr));
        else if (aw_order[chunk_of(awaddr)].pop_front() != longint'(awaddr))
          fail($sformatf("AW %h out of its chunk's order", awaddr));
        if (!slot_dropped[awid]) fail($sformatf("AW on ID %0d before its drop was answered", awid));
        if (chunk_of(awaddr) != slot_chunk[awid])
          fail($sformatf("AW of chunk %h on the ID of chunk %h", chunk_of(awaddr), slot_chunk[awid]
               ));
        if (awlen != 0 || awburst != AXI_BURST_INCR || awcache != AXI_CACHE || awprot != AXI_PROT)
          fail("AW attributes");
        aw.id   = awid;
        aw.addr = awaddr;
        aw.size = awsize;
        aw.atop = awatop;
        aw.user = awuser;
        aw.taken = cycle;
        aw_queue.push_back(aw);
        aw_count++;
        outstanding++;
        if (outstanding > max_outstanding) max_outstanding = outstanding;
      end
      if (wvalid && wready) begin
        w_t w;
        if (!wlast) fail("WLAST low");
        w.data = wdata;
        w.strb = wstrb;
        w_queue.push_back(w);
      end
      while (aw_queue.size() > 0 && w_queue.size() > 0)
      axi_perform(aw_queue.pop_front(), w_queue.pop_front());

      // B and R, and the error event one cycle after the first error response
      first_errors = 0;
      if (bvalid && bready) beat_taken(b_queue[bid].pop_front());
      if (rvalid && rready) beat_taken(r_queue[rid].pop_front());
      if (int'(evt_far_error) != first_errors_before) begin
        if (evt_error_misses == 0)
          $display("cycle %0d: far error event %0d, %0d first error responses the cycle before",
                   cycle, evt_far_error, first_errors_before);
        evt_error_misses++;
      end
      if (evt_far_error == FAR_ERR_W'(2)) error_pairs++;
      first_errors_before = first_errors;

      // responses
      if (rsp_valid && rsp_ready) begin
        int t;
        t = int'(rsp.rsp.tag);
        if (!expected.exists(t))
          fail($sformatf("response with tag %0d that is not outstanding", t));
        else begin
          expect_t e;
          e = expected[t];
          if (rsp.rsp.id != e.id || rsp.rsp.op != e.op || rsp.rsp.error != e.error
              || rsp.acquire != e.acquire || rsp.scope != e.scope)
            fail($sformatf(
                 "tag %0d: id %0d op %0d error %0d acquire %0d scope %0d, expected %0d %0d %0d %0d %0d",
                 t,
                 rsp.rsp.id,
                 rsp.rsp.op,
                 rsp.rsp.error,
                 rsp.acquire,
                 rsp.scope,
                 e.id,
                 e.op,
                 e.error,
                 e.acquire,
                 e.scope
                 ));
          if (rsp.rsp.data != e.data)
            fail($sformatf("tag %0d: data %h, expected %h", t, rsp.rsp.data, e.data));
          expected.delete(t);
          answered_count++;
          if (rsp.rsp.error) error_answers++;
        end
      end

      // requesters with far atomics queued or outstanding
      foreach (expected[t]) begin
        if (expected[t].taken < cycle && !busy_ids[expected[t].id])
          fail($sformatf("requester %0d not marked busy with tag %0d outstanding", expected[t].id, t
               ));
      end

      evt_far_count += evt_far;
      evt_far_error_count += evt_far_error;
      evt_drop_error_count += evt_drop_error;
      if (evt_pending != FAR_CNT_W'(0)) begin
        pending_sum += evt_pending;
      end
      pending_cycles++;
      pending_total += evt_pending;
      if (evt_pending > pending_peak) pending_peak = evt_pending;
      if (int'(evt_pending) != open_before) begin
        if (pending_misses == 0)
          $display("cycle %0d: pending event %0d, %0d AXI atomics outstanding", cycle, evt_pending,
                   open_before);
        pending_misses++;
      end

      if (cycle > WATCHDOG_CYCLES) $fatal(1, "FAIL amo_far: watchdog at %0d cycles", cycle);
    end
  end

  // DRIVE BETWEEN EDGES
  int unsigned ready_permille = 700;

  always @(negedge clk) begin
    if (!rst_n) begin
      req_valid <= 1'b0;
      req <= '0;
      evict_ready <= 1'b0;
      evict_done_valid <= 1'b0;
      drop_ready <= 1'b0;
      drop_done_valid <= 1'b0;
      rsp_ready <= 1'b0;
      awready <= 1'b0;
      wready <= 1'b0;
      bvalid <= 1'b0;
      rvalid <= 1'b0;
    end else begin
      // request offer, changed at random while not taken
      if (directed) begin
        if (took) req_valid <= 1'b0;
      end else if (!source_on || taken_count >= take_limit) begin
        req_valid <= 1'b0;
      end else if (!req_valid || took || rnd(4) == 0) begin
        req_valid <= rnd(10) < 8;
        req <= make_request(rnd(source_chunks));
      end

      evict_ready      <= rnd(1000) < ready_permille;
      drop_ready       <= rnd(1000) < ready_permille;
      rsp_ready        <= rnd(1000) < ready_permille;
      awready          <= rnd(1000) < ready_permille;
      wready           <= rnd(1000) < ready_permille;

      evict_done_valid <= evict_due == cycle;
      evict_done_entry <= evict_held;

      drop_done_valid  <= 1'b0;
      for (int i = 0; i < drop_waits.size(); i++) begin
        if (drop_waits[i].due <= cycle) begin
          drop_done_valid <= 1'b1;
          drop_done.slot  <= drop_waits[i].slot;
          drop_done.error <= drop_waits[i].error;
          drop_waits.delete(i);
          break;
        end
      end

      // B and R: keep an offer until taken, else pick a ready ID at random
      if (!(bvalid && !bready)) begin
        int start;
        bvalid <= 1'b0;
        start = rnd(FAR_SLOTS);
        for (int k = 0; k < FAR_SLOTS; k++) begin
          int s;
          s = (start + k) % FAR_SLOTS;
          if (!axi_stall && b_queue[s].size() > 0 && b_queue[s][0].due <= cycle) begin
            bvalid <= 1'b1;
            bid <= AXI_ID_W'(s);
            bresp <= b_queue[s][0].resp;
            break;
          end
        end
      end
      if (!(rvalid && !rready)) begin
        int start;
        rvalid <= 1'b0;
        start = rnd(FAR_SLOTS);
        for (int k = 0; k < FAR_SLOTS; k++) begin
          int s;
          s = (start + k) % FAR_SLOTS;
          if (!axi_stall && r_queue[s].size() > 0 && r_queue[s][0].due <= cycle) begin
            rvalid <= 1'b1;
            rid <= AXI_ID_W'(s);
            rdata <= r_queue[s][0].data;
            rresp <= r_queue[s][0].resp;
            break;
          end
        end
      end
      rlast <= 1'b1;
    end
  end

  // TEST SEQUENCE
  // One lane of a REDUCE on a new chunk, then a second one while the slot is active. Every
  // port is ready and memory answers in 10 cycles.
  function automatic far_req_t one_lane(input int unsigned lane);
    far_req_t r;
    r = '0;
    r.req.cls = CLASS_FAR;
    r.req.op = REQ_REDUCE;
    r.req.amo_op = AMO_ADD;
    r.req.amo_type = TYPE_U32;
    r.req.chunk = chunk_at(0);
    r.req.mask[4*lane+:4] = 4'hF;
    r.req.data[32*lane+:32] = 32'd1;
    r.req.id = 6'd9;
    r.req.tag = TXN_TAG_W'(tag_next);
    return r;
  endfunction

  task automatic directed_timing();
    int n;
    int t_take;
    int t_drop;
    int t_done;
    int t_aw;
    int t_take2;
    int t_aw2;
    int t_b;
    int t_rsp;
    int aws;
    int bs;
    directed = 1;
    ready_permille = 1000;
    lat_min = 10;
    lat_max = 10;
    {t_take, t_drop, t_done, t_aw, t_take2, t_aw2, t_b, t_rsp} = {8{-1}};
    aws = 0;
    bs = 0;
    @(negedge clk);
    req_valid <= 1'b1;
    req <= one_lane(0);
    for (n = 0; n < 200 && t_rsp < 0; n++) begin
      @(posedge clk);
      if (req_valid && req_ready) begin
        if (t_take < 0) t_take = n;
        else t_take2 = n;
      end
      if (drop_valid && t_drop < 0) t_drop = n;
      if (drop_done_valid && t_done < 0) t_done = n;
      if (awvalid && awready) begin
        aws++;
        if (aws == 1) t_aw = n;
        if (aws == 2) t_aw2 = n;
      end
      if (bvalid && bready) begin
        bs++;
        if (bs == 2) t_b = n;
      end
      if (rsp_valid && bs == 2 && t_rsp < 0) t_rsp = n;
      @(negedge clk);
      if (t_aw >= 0 && t_take2 < 0 && !req_valid) begin
        req_valid <= 1'b1;
        req <= one_lane(1);
      end
    end
    $display(
        "timing: take %0d, drop offered %0d, drop answered %0d, AW %0d; second take %0d, AW %0d; last B %0d, response %0d",
        t_take, t_drop, t_done, t_aw, t_take2, t_aw2, t_b, t_rsp);
    if (t_drop != t_take + 3)
      fail($sformatf("drop offered %0d cycles after the take, expected 3", t_drop - t_take));
    if (t_aw != t_done + 3)
      fail($sformatf("first AW %0d cycles after the drop's answer, expected 3", t_aw - t_done));
    if (t_aw2 != t_take2 + 4)
      fail($sformatf("AW %0d cycles after the take on an active slot, expected 4", t_aw2 - t_take2
           ));
    if (t_rsp != t_b + 4)
      fail($sformatf("response %0d cycles after the last B, expected 4", t_rsp - t_b));
    directed = 0;
    ready_permille = 700;
    lat_min = 2;
    lat_max = 40;
    wait_quiet(1000);
  endtask

  // TWO ERROR EVENTS IN ONE CYCLE
  // A REDUCE and then an ATOMIC on the failing word, with memory held until both are due.
  // On release the REDUCE's B and the ATOMIC's R come in one cycle, which must give two
  // error events, and the ATOMIC's B after them none.
  function automatic far_req_t failing_lane(input logic atomic);
    far_req_t r;
    r = one_lane(3);
    r.req.op = atomic ? REQ_ATOMIC : REQ_REDUCE;
    r.req.chunk = chunk_at(LANE_ERROR_CHUNK);
    return r;
  endfunction

  task automatic directed_error_pair();
    int unsigned pairs;
    int unsigned aws;
    directed = 1;
    ready_permille = 1000;
    lat_min = 10;
    lat_max = 10;
    axi_stall = 1;
    pairs = error_pairs;
    aws = aw_count;
    for (int k = 0; k < 2; k++) begin
      @(negedge clk);
      while (req_valid) @(negedge clk);
      req_valid <= 1'b1;
      req <= failing_lane(k == 1);
    end
    while (aw_count < aws + 2) @(posedge clk);
    repeat (20) @(posedge clk);
    axi_stall = 0;
    wait_quiet(1000);
    $display("error pair: %0d cycles with two error events", error_pairs - pairs);
    if (error_pairs != pairs + 1)
      fail($sformatf("%0d cycles with two error events after a B and an R with error in one cycle",
                     error_pairs - pairs));
    directed = 0;
    ready_permille = 700;
    lat_min = 2;
    lat_max = 40;
  endtask

  task automatic wait_quiet(input int unsigned limit);
    int unsigned waited;
    waited = 0;
    while ((expected.size() > 0 || req_valid) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (expected.size() > 0)
      fail($sformatf("%0d requests unanswered after %0d cycles", expected.size(), limit));
  endtask

  // EXACT PENDING COUNT
  // The sum is compared at quiet points only, where every AXI atomic counted so far has
  // closed. Each cycle's event must count the AXI atomics whose AW handshake came in an
  // earlier cycle and whose last response did not.
  longint pending_mark = 0;
  longint interval_mark = 0;
  int unsigned closed_mark = 0;
  int unsigned misses_mark = 0;

  task automatic check_pending(input string phase);
    int unsigned waited;
    longint pending;
    longint intervals;
    waited = 0;
    while ((outstanding != 0 || evt_pending != 0) && waited < 1000) begin
      @(posedge clk);
      waited++;
    end
    repeat (4) @(posedge clk);
    pending   = pending_total - pending_mark;
    intervals = interval_total - interval_mark;
    $display("pending count, %s: %0d AXI atomics, pending sum %0d, AW to last response %0d, peak %0d",
             phase, closed_total - closed_mark, pending, intervals, pending_peak);
    if (outstanding != 0) fail($sformatf("%s: %0d AXI atomics still open", phase, outstanding));
    if (evt_pending != 0) fail($sformatf("%s: %0d pending when idle", phase, evt_pending));
    if (pending != intervals)
      fail($sformatf("%s: pending count summed to %0d over %0d AXI atomics, expected %0d", phase,
                     pending, closed_total - closed_mark, intervals));
    if (pending_misses != misses_mark)
      fail($sformatf("%s: pending event differs from the AXI atomics outstanding in %0d cycles",
                     phase, pending_misses - misses_mark));
    if (pending_peak > FAR_OUTSTANDING)
      fail($sformatf("%s: %0d AXI atomics pending at once", phase, pending_peak));
    pending_mark  = pending_total;
    interval_mark = interval_total;
    closed_mark   = closed_total;
    misses_mark   = pending_misses;
  endtask

  int unsigned stall_aw;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 64'(seed) * 64'h9E37_79B9_7F4A_7C15 + 64'h1234_5678;
    $display("seed %0d", seed);

    // both memories start from the same random words
    for (int k = 0; k < int'(CHUNKS); k++) begin
      for (int w = 0; w < 16; w++) begin
        logic [31:0] value;
        value = k == int'(F32_CHUNK) ?
            int_to_f32(rnd(1000)) : (rnd(2) == 0 ? 32'(rnd(8)) : rnd32());
        ref_mem[word_of(chunk_at(k), w)] = value;
        axi_mem[word_of(chunk_at(k), w)] = value;
      end
    end
    for (int s = 0; s < int'(FAR_SLOTS); s++) begin
      b_last[s] = 0;
      r_last[s] = 0;
      slot_dropped[s] = 0;
    end

    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    @(posedge clk);
    if (req_ready) fail("ready in cycle 0");

    // DIRECTED TIMING
    directed_timing();
    check_pending("directed timing");
    directed_error_pair();
    check_pending("error pair");

    // OUTSTANDING LIMIT
    // Requests of every lane, more than 32 in all, with memory stalled: exactly 32 AWs go out.
    full_lanes = 1;
    source_chunks = 3;
    axi_stall = 1;
    take_limit = taken_count + STALL_REQUESTS;
    source_on = 1;
    while (taken_count < take_limit) @(posedge clk);
    source_on = 0;
    repeat (300) @(posedge clk);
    stall_aw = max_outstanding;
    $display("outstanding limit: %0d AXI atomics in flight with memory stalled", stall_aw);
    if (stall_aw != int'(FAR_OUTSTANDING))
      fail($sformatf("%0d AXI atomics in flight, expected %0d", stall_aw, FAR_OUTSTANDING));
    axi_stall  = 0;
    full_lanes = 0;
    wait_quiet(5000);
    check_pending("outstanding limit");

    // RANDOM TRAFFIC, SHORT LATENCY
    source_chunks = CHUNKS;
    take_limit += SHORT_REQUESTS;
    source_on = 1;
    while (taken_count < take_limit) @(posedge clk);
    source_on = 0;
    wait_quiet(20000);
    check_pending("short latency");

    // RANDOM TRAFFIC, 40 TO 400 CYCLES, MEMORY ALWAYS READY
    lat_min = 40;
    lat_max = 400;
    ready_permille = 1000;
    pending_sum = 0;
    pending_cycles = 0;
    source_chunks = 5;
    take_limit += LONG_REQUESTS;
    source_on = 1;
    while (taken_count < take_limit) @(posedge clk);
    $display("far pending: %0d.%02d AXI atomics in flight on average over %0d cycles",
             pending_sum / pending_cycles, (pending_sum * 100 / pending_cycles) % 100,
             pending_cycles);
    source_on = 0;
    wait_quiet(40000);
    check_pending("long latency");

    // SINGLE LANES, 40 TO 400 CYCLES
    // Each request holds one entry for one AXI atomic, so 32 outstanding need 32 entries.
    pending_sum = 0;
    pending_cycles = 0;
    single_lane = 1;
    take_limit += SINGLE_REQUESTS;
    source_on = 1;
    while (taken_count < take_limit) @(posedge clk);
    $display("far pending single lane: %0d.%02d AXI atomics in flight on average over %0d cycles",
             pending_sum / pending_cycles, (pending_sum * 100 / pending_cycles) % 100,
             pending_cycles);
    source_on   = 0;
    single_lane = 0;
    wait_quiet(40000);
    check_pending("single lanes");

    // FINAL MEMORY
    foreach (ref_mem[w]) begin
      if (axi_mem[w] !== ref_mem[w])
        fail($sformatf("word %h: memory %h, reference %h", w, axi_mem[w], ref_mem[w]));
    end
    repeat (5) @(posedge clk);
    for (int s = 0; s < int'(FAR_SLOTS); s++)
    if (tags[s].valid) fail($sformatf("slot %0d still held", s));

    $display("requests %0d answered %0d drops %0d evictions %0d max outstanding %0d", taken_count,
             answered_count, drops_taken, evicts_done, max_outstanding);
    $display("error answers %0d, AXI errors %0d, drop errors %0d", error_answers, error_txns,
             drop_errors);
    if (answered_count != taken_count) fail("not every request answered once");
    if (error_txns == 0 || drop_errors == 0) fail("no AXI error or no drop error was met");
    if (evt_far_count != aw_count)
      fail($sformatf("%0d far atomic events, expected one per AW (%0d)", evt_far_count, aw_count));
    if (evt_far_error_count != error_txns)
      fail($sformatf("%0d far error events, expected %0d", evt_far_error_count, error_txns));
    $display(
        "far events: %0d AXI atomics, %0d with error (%0d with B and R in one cycle), %0d cycles with two",
        evt_far_count, evt_far_error_count, error_both, error_pairs);
    if (evt_far_misses != 0)
      fail($sformatf("far atomic event not in the first cycle of its AW in %0d cycles",
                     evt_far_misses));
    if (evt_error_misses != 0)
      fail($sformatf("far error event not one cycle after the first error response in %0d cycles",
                     evt_error_misses));
    if (evt_drop_error_count != drop_errors)
      fail($sformatf("%0d drop error events, expected %0d", evt_drop_error_count, drop_errors));
    if (errors > 0) $fatal(1, "FAIL amo_far: %0d errors", errors);
    $display("PASS amo_far seed %0d", seed);
    $finish;
  end

endmodule
