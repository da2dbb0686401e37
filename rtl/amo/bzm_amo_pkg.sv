// Sizes, encodings and the records passed between the atomic unit's blocks.
package bzm_amo_pkg;

  // SIZES
  localparam int unsigned ADDR_W = bzm_pkg::ADDR_W;
  localparam int unsigned LINE_W = bzm_pkg::LINE_W;  // 128 B line address
  localparam int unsigned CHUNK_W = LINE_W + 1;  // 64 B chunk address
  localparam int unsigned CHUNK_BITS = 512;
  localparam int unsigned MASK_W = 64;
  localparam int unsigned REQ_ID_W = 6;
  localparam int unsigned REQUESTERS = 64;
  localparam int unsigned TXN_TAG_W = 8;
  localparam int unsigned OWN_ID_DEFAULT = 63;

  localparam int unsigned LANES = 16;  // 32-bit lanes of a chunk
  localparam int unsigned LANE_BITS = 32;
  localparam int unsigned LANE_BYTES = 4;
  localparam int unsigned PAIRS = 8;  // 64-bit lanes of a chunk

  localparam int unsigned BUF_ENTRIES = 32;
  localparam int unsigned BUF_W = 5;
  localparam int unsigned BUF_CNT_W = 6;
  localparam int unsigned BUF_WRITES_W = 2;  // unit writes in flight per entry, at most 3
  localparam int unsigned BUF_WRITES = 3;
  localparam int unsigned HOLD_ENTRIES = 16;
  localparam int unsigned HOLD_W = 4;
  localparam int unsigned HOLD_CNT_W = 5;
  localparam int unsigned FAR_OUTSTANDING = 32;  // AXI atomics in flight
  localparam int unsigned FAR_CNT_W = 6;
  localparam int unsigned FAR_ERR_W = 2;  // AXI error events in one cycle, a B and an R
  localparam int unsigned FAR_SLOTS = 32;  // chunks in far hold, one AXI ID each
  localparam int unsigned FAR_SLOT_W = 5;
  localparam int unsigned FAR_REQS = 40;  // far requests gathering lane results
  localparam int unsigned FAR_REQ_W = 6;
  localparam int unsigned FENCE_ENTRIES = 8;  // acquire parts parked in the router
  localparam int unsigned FENCE_W = 3;
  localparam int unsigned PASS_SLOTS = 256;  // downstream tags of requester-id requests
  localparam int unsigned PASS_W = 8;
  localparam int unsigned BUCKETS = 64;  // hashed lines of passed, unanswered requests
  localparam int unsigned BUCKET_W = 6;
  localparam int unsigned BUCKET_CNT_W = 9;
  localparam int unsigned REL_CNT_W = 2;  // releases outstanding at the slice per id
  localparam int unsigned REL_LIMIT = 3;
  localparam int unsigned AGE_W = 16;
  localparam int unsigned AGE_LIMIT_RESET = 512;
  localparam int unsigned CNT_W = 32;

  // AXI AND APB
  localparam int unsigned AXI_DATA_W = 256;
  localparam int unsigned AXI_STRB_W = 32;
  localparam int unsigned AXI_ID_W = FAR_SLOT_W;
  localparam int unsigned AXI_USER_W = 5;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned AXI_ATOP_W = 6;
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [3:0] AXI_CACHE = 4'b0010;
  localparam logic [2:0] AXI_PROT = 3'b010;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_EXOKAY = 2'b01;

  // UPSTREAM ENCODINGS
  typedef enum logic [2:0] {
    REQ_READ    = 3'd0,
    REQ_WRITE   = 3'd1,
    REQ_ACQUIRE = 3'd2,
    REQ_RELEASE = 3'd3,
    REQ_DROP    = 3'd4,
    REQ_ATOMIC  = 3'd5,
    REQ_REDUCE  = 3'd6,
    REQ_UNKNOWN = 3'd7
  } req_op_e;

  typedef enum logic [3:0] {
    AMO_ADD  = 4'd0,
    AMO_MIN  = 4'd1,
    AMO_MAX  = 4'd2,
    AMO_AND  = 4'd3,
    AMO_OR   = 4'd4,
    AMO_XOR  = 4'd5,
    AMO_INC  = 4'd6,
    AMO_DEC  = 4'd7,
    AMO_EXCH = 4'd8,
    AMO_CAS  = 4'd9
  } amo_op_e;  // codes 10 to 15 are malformed

  typedef enum logic [2:0] {
    TYPE_U32 = 3'd0,
    TYPE_S32 = 3'd1,
    TYPE_U64 = 3'd2,
    TYPE_S64 = 3'd3,
    TYPE_F32 = 3'd4
  } amo_type_e;  // codes 5 to 7 are malformed

  typedef enum logic [1:0] {
    SEM_RELAXED = 2'd0,
    SEM_ACQUIRE = 2'd1,
    SEM_RELEASE = 2'd2,
    SEM_ACQ_REL = 2'd3
  } sem_e;

  typedef enum logic [1:0] {
    CLASS_PASS  = 2'd0,  // plain request or fence, sent to the slice
    CLASS_LOCAL = 2'd1,  // atomic performed in the chunk buffer
    CLASS_FAR   = 2'd2,  // atomic performed by the AXI master
    CLASS_ERROR = 2'd3   // answered with error, no effect
  } class_e;

  // AXI ATOMICS
  localparam logic [5:0] ATOP_STORE = 6'b010000;  // plus the operation code
  localparam logic [5:0] ATOP_LOAD = 6'b100000;  // plus the operation code
  localparam logic [5:0] ATOP_SWAP = 6'b110000;
  localparam logic [5:0] ATOP_COMPARE = 6'b110001;
  localparam logic [2:0] ATOP_ADD = 3'd0;
  localparam logic [2:0] ATOP_CLR = 3'd1;
  localparam logic [2:0] ATOP_EOR = 3'd2;
  localparam logic [2:0] ATOP_SET = 3'd3;
  localparam logic [2:0] ATOP_SMAX = 3'd4;
  localparam logic [2:0] ATOP_SMIN = 3'd5;
  localparam logic [2:0] ATOP_UMAX = 3'd6;
  localparam logic [2:0] ATOP_UMIN = 3'd7;

  typedef enum logic [1:0] {
    USER_OP_NONE = 2'd0,  // AWATOP gives the operation
    USER_OP_INC  = 2'd1,
    USER_OP_DEC  = 2'd2,
    USER_OP_FADD = 2'd3
  } user_op_e;  // AWUSER[3:2]; AWUSER[1:0] is the scope, AWUSER[4] a signed compare

  // TAGS OF THE UNIT'S OWN REQUESTS
  typedef enum logic [2:0] {
    OWN_FETCH   = 3'd0,  // low bits: buffer entry
    OWN_WRITE   = 3'd1,  // low bits: buffer entry
    OWN_DROP    = 3'd2,  // low bits: far slot
    OWN_RELEASE = 3'd3,
    OWN_WRITE_SECOND = 3'd4,  // a second write of the entry in flight
    OWN_WRITE_THIRD  = 3'd5   // a third write of the entry in flight
  } own_kind_e;  // tag[7:5]

  typedef logic [CHUNK_W-1:0] chunk_t;

  // REQUEST RECORDS
  // one decoded upstream request
  typedef struct packed {
    req_op_e               op;
    class_e                cls;
    logic [3:0]            amo_op;     // raw, malformed codes kept for the checks
    logic [2:0]            amo_type;
    sem_e                  sem;
    bzm_pkg::scope_e       scope;
    chunk_t                chunk;
    logic [MASK_W-1:0]     mask;
    logic [CHUNK_BITS-1:0] data;
    logic [CHUNK_BITS-1:0] cmp;
    logic [REQ_ID_W-1:0]   id;
    logic [TXN_TAG_W-1:0]  tag;
    bzm_pkg::policy_e      policy;     // captured at acceptance
    logic                  rel_error;  // the own release of its release part failed
  } amo_req_t;

  // one response, upstream or parked
  typedef struct packed {
    bzm_pkg::rsp_op_e      op;
    logic [REQ_ID_W-1:0]   id;
    logic [TXN_TAG_W-1:0]  tag;
    logic [CHUNK_BITS-1:0] data;
    logic                  error;
  } rsp_t;

  // result of an atomic, with its acquire part still to run when acquire is set
  typedef struct packed {
    rsp_t            rsp;
    logic            acquire;
    bzm_pkg::scope_e scope;
  } amo_rsp_t;

  // one request at the slice port
  typedef struct packed {
    logic [2:0]            op;
    bzm_pkg::scope_e       scope;
    chunk_t                chunk;
    logic [MASK_W-1:0]     mask;
    logic [CHUNK_BITS-1:0] data;
    logic [REQ_ID_W-1:0]   id;
    logic [TXN_TAG_W-1:0]  tag;
  } dn_req_t;

  // fence of a release part, from the request stage
  typedef struct packed {
    bzm_pkg::scope_e     scope;
    logic                own;    // under the unit's own id
    logic [REQ_ID_W-1:0] id;     // requester id when own is clear
  } fence_t;

  // CHUNK BUFFER
  // state of one buffer entry, seen by the conflict check
  typedef struct packed {
    logic    valid;
    chunk_t  chunk;
    logic    fetching;
    logic    dirty;
    logic    busy;  // operations in the pipeline
    logic    writing;  // unit writes not yet answered
  } buf_tag_t;

  // atomic sent to the buffer, with the entry it hits
  typedef struct packed {
    amo_req_t         req;
    logic [BUF_W-1:0] entry;
  } local_op_t;

  // one operation entering the ALU
  typedef struct packed {
    logic [BUF_W-1:0]      entry;
    logic [MASK_W-1:0]     mask;
    amo_op_e               amo_op;
    amo_type_e             amo_type;
    logic                  reduce;
    logic [CHUNK_BITS-1:0] operand;
    logic [CHUNK_BITS-1:0] cmp;
    logic [CHUNK_BITS-1:0] old;       // chunk as read from the buffer RAM
    logic [REQ_ID_W-1:0]   id;
    logic [TXN_TAG_W-1:0]  tag;
    logic                  acquire;
    bzm_pkg::scope_e       scope;
  } alu_op_t;

  // result written back into the buffer
  typedef struct packed {
    logic [BUF_W-1:0]      entry;
    logic [MASK_W-1:0]     mask;
    logic [CHUNK_BITS-1:0] data;
  } alu_write_t;

  // fetch and write of a chunk through the slice
  typedef struct packed {
    logic [BUF_W-1:0] entry;
    chunk_t           chunk;
  } fetch_t;

  typedef struct packed {
    logic [BUF_W-1:0]      entry;
    logic [CHUNK_BITS-1:0] data;
    logic                  error;
  } fill_t;

  typedef struct packed {
    logic [BUF_W-1:0]      entry;
    chunk_t                chunk;
    logic [MASK_W-1:0]     mask;
    logic [CHUNK_BITS-1:0] data;
  } write_t;

  typedef struct packed {
    logic [BUF_W-1:0] entry;
    logic             error;
  } write_done_t;

  // FAR ENGINE
  typedef struct packed {
    logic   valid;
    chunk_t chunk;
  } far_tag_t;

  typedef struct packed {
    amo_req_t         req;
    logic             buf_hit;    // the chunk has a buffer entry
    logic [BUF_W-1:0] buf_entry;
  } far_req_t;

  typedef struct packed {
    logic [FAR_SLOT_W-1:0] slot;
    chunk_t                chunk;
  } drop_t;

  typedef struct packed {
    logic [FAR_SLOT_W-1:0] slot;
    logic                  error;
  } drop_done_t;

  // REGISTERS AND EVENTS
  typedef struct packed {
    logic local_atomic;  // an ATOMIC or REDUCE performed in the buffer
    logic far_atomic;  // an AXI atomic issued, one per lane
    logic reduce;  // a REDUCE accepted
    logic buf_hit;  // a local atomic found its chunk valid in the buffer
    logic buf_miss;  // a local atomic allocated an entry
    logic hold_cycle;  // the hold queue is not empty
    logic [FAR_CNT_W-1:0] far_pending;  // AXI atomics past their AW handshake and not past their last response
    logic refused;  // an upstream request answered with error at decode
    logic fetch_error;  // a fetch answered with error
    logic [FAR_ERR_W-1:0] far_error;  // AXI atomics with a first error response, one cycle late
    logic release_error;  // an own release answered with error
    logic drop_error;  // a drop answered with error
  } amo_events_t;

  // chunk address of a byte address
  function automatic chunk_t chunk_of(input logic [ADDR_W-1:0] addr);
    return addr[ADDR_W-1:6];
  endfunction

  // line address of a chunk
  function automatic logic [LINE_W-1:0] line_of(input chunk_t chunk);
    return chunk[CHUNK_W-1:1];
  endfunction

  // bucket of the per-line count of passed requests
  function automatic logic [BUCKET_W-1:0] bucket_of(input logic [LINE_W-1:0] line);
    return line[BUCKET_W-1:0] ^ line[2*BUCKET_W-1:BUCKET_W];
  endfunction

  function automatic logic is_wide_type(input logic [2:0] amo_type);
    return amo_type == TYPE_U64 || amo_type == TYPE_S64;
  endfunction

endpackage
