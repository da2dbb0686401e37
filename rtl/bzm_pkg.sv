// Widths, encodings and the records passed between the slice's units.
package bzm_pkg;

  // SIZES
  localparam int unsigned ADDR_W = 48;
  localparam int unsigned LINE_BYTES = 128;
  localparam int unsigned OFFSET_W = 7;
  localparam int unsigned SECTORS = 4;
  localparam int unsigned SECTOR_W = 2;
  localparam int unsigned SECTOR_BITS = 256;
  localparam int unsigned SECTOR_BYTES = 32;
  localparam int unsigned SETS = 256;
  localparam int unsigned SET_W = 8;
  localparam int unsigned WAYS = 16;
  localparam int unsigned WAY_W = 4;
  localparam int unsigned LINE_W = ADDR_W - OFFSET_W;  // line address, 41 bits
  localparam int unsigned TAG_W = LINE_W - SET_W;  // 33 bits
  localparam int unsigned PLRU_W = WAYS - 1;
  localparam int unsigned CHUNK_BITS = 512;
  localparam int unsigned MASK_W = 64;  // byte mask of one 64 B chunk
  localparam int unsigned LINE_MASK_W = 128;  // byte mask of one line
  localparam int unsigned REQ_ID_W = 6;
  localparam int unsigned REQUESTERS = 64;
  localparam int unsigned GROUP_W = 4;
  localparam int unsigned GROUPS = 16;
  localparam int unsigned TXN_TAG_W = 8;
  localparam int unsigned ENTRIES = 128;
  localparam int unsigned ENTRY_W = 7;
  localparam int unsigned ENTRY_CNT_W = 8;
  localparam int unsigned TARGETS = 512;
  localparam int unsigned TARGET_W = 9;
  localparam int unsigned TARGET_CNT_W = 10;
  localparam int unsigned FENCES = 16;
  localparam int unsigned FENCE_W = 4;
  localparam int unsigned WB_ENTRIES = 16;
  localparam int unsigned WB_W = 4;
  localparam int unsigned WB_CNT_W = 5;
  localparam int unsigned WDB_ENTRIES = 64;
  localparam int unsigned WDB_W = 6;
  localparam int unsigned RQ_ENTRIES = 35;  // 32 for port requests, 3 kept for acquires
  localparam int unsigned RQ_W = 6;
  localparam int unsigned RQ_CNT_W = 6;
  localparam int unsigned EPOCH_W = 16;
  localparam int unsigned FWT_ENTRIES = 16;
  localparam int unsigned FWT_CNT_W = 5;
  localparam int unsigned REGIONS = 8;
  localparam int unsigned REGION_W = 3;
  localparam int unsigned REGION_GRAIN_W = 12;  // regions are 4 KiB aligned
  localparam int unsigned HOLD_CYCLES = 8;
  localparam int unsigned WCOUNT_W = 8;  // writes per requester and colour
  localparam int unsigned COLOURS = 4;  // release colours per requester
  localparam int unsigned COLOUR_W = 2;
  localparam int unsigned REL_CNT_W = 2;  // releases outstanding per requester, at most COLOURS-1
  localparam int unsigned DCMD_ROOM_W = 4;
  localparam int unsigned PERIOD_W = 16;
  localparam int unsigned FAIR_PERIOD_RESET = 512;
  localparam int unsigned SCRUB_INTERVAL = 128;

  // AXI AND APB
  localparam int unsigned AXI_DATA_W = 256;
  localparam int unsigned AXI_STRB_W = 32;
  localparam int unsigned AXI_ID_W = 7;
  localparam int unsigned AXI_USER_W = 2;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;
  localparam logic [2:0] AXI_SIZE_32B = 3'd5;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;

  // ENCODINGS
  typedef enum logic [2:0] {
    OP_READ    = 3'd0,
    OP_WRITE   = 3'd1,
    OP_ACQUIRE = 3'd2,
    OP_RELEASE = 3'd3,
    OP_DROP    = 3'd4
  } op_e;  // codes 5 to 7 are unknown ops

  typedef enum logic [1:0] {
    SCOPE_DIE    = 2'd0,
    SCOPE_DEVICE = 2'd1,
    SCOPE_SYSTEM = 2'd2
  } scope_e;  // code 3 is reserved

  typedef enum logic [1:0] {
    RSP_READ_DATA   = 2'd0,
    RSP_WRITE_ACK   = 2'd1,
    RSP_ACQUIRE_ACK = 2'd2,
    RSP_RELEASE_ACK = 2'd3
  } rsp_op_e;

  typedef enum logic [1:0] {
    POLICY_WB     = 2'd0,
    POLICY_WT     = 2'd1,
    POLICY_STREAM = 2'd2,
    POLICY_UC     = 2'd3
  } policy_e;

  typedef logic [COLOUR_W-1:0] colour_t;  // release colour of a requester

  typedef enum logic [1:0] {
    MODE_SCOPED       = 2'd0,
    MODE_CONSERVATIVE = 2'd1,
    MODE_NO_MERGE     = 2'd2
  } merge_mode_e;  // code 3 behaves as conservative

  // REQUEST RECORDS
  typedef struct packed {
    logic [2:0]           op;  // raw code, unknown ops are kept for the error answer
    scope_e               scope;
    logic [LINE_W-1:0]    line;
    logic                 half;  // address bit 6
    logic [MASK_W-1:0]    mask;
    logic [WDB_W-1:0]     wdb;  // write data buffer slot, writes only
    logic [REQ_ID_W-1:0]  id;
    logic [TXN_TAG_W-1:0] tag;
    policy_e              policy;  // captured at acceptance, kept through replays
    colour_t              colour;  // colour a write counts against or a release waits on
    logic                 bad;  // unknown op, reserved scope or empty mask
    logic                 drain_gen;  // clean walk drain generation at acceptance
    logic                 wait_all;  // acquire: the mode at acceptance waits for every fill
  } req_t;

  typedef enum logic [3:0] {
    WAKE_ORDER   = 4'd0,  // only the group and line order
    WAKE_ENTRY   = 4'd1,  // a free MSHR entry, granted by admission
    WAKE_TARGET  = 4'd2,  // a free target slot
    WAKE_NAMED   = 4'd3,  // completion of the named entry
    WAKE_WB      = 4'd4,  // a free write buffer entry
    WAKE_FENCE   = 4'd5,  // a free fence slot
    WAKE_RELEASE = 4'd6,  // the requester's earlier release acknowledged
    WAKE_SCRUB   = 4'd7   // scrubber up to date
  } wake_e;

  typedef struct packed {
    wake_e               kind;
    logic [ENTRY_W-1:0]  entry;  // WAKE_NAMED only
  } wake_t;

  // one request as it leaves the replay queue
  typedef struct packed {
    req_t             req;
    logic [RQ_W-1:0]  slot;
    logic             reserved;  // carries an admission reservation
  } replay_t;

  // lookup of the request that occupies T2 in the next cycle
  typedef struct packed {
    logic               valid;
    logic [LINE_W-1:0]  line;
    scope_e             scope;
    logic [SECTORS-1:0] sectors;  // sectors the request touches
    logic [GROUP_W-1:0] group;
    logic               is_write;
    logic               is_read;
    logic               is_release;  // a release, ordered behind its requester's queued release
    logic [REQ_ID_W-1:0] id;
  } lookup_t;

  // T2 outcome reported to the replay queue
  typedef struct packed {
    logic             valid;
    logic             replay;  // the request came from the queue and holds slot
    logic [RQ_W-1:0]  slot;
    logic             requeue;  // 1: (re)queue with wake, 0: done
    wake_t            wake;
    req_t             req;
  } rq_update_t;

  // TARGETS AND ENTRIES
  typedef struct packed {
    logic                 is_write;
    logic [REQ_ID_W-1:0]  id;
    logic [TXN_TAG_W-1:0] tag;
    logic                 half;
  } target_t;

  typedef struct packed {
    logic [LINE_W-1:0]   line;
    logic                allocating;  // owns a way of the array
    logic [WAY_W-1:0]    way;
    scope_e              scope;
    logic [EPOCH_W-1:0]  epoch;
    logic                closed;  // born closed: uncached, or no-merge mode
    logic [SECTORS-1:0]  fetch;  // sectors the fill writes
    logic [SECTORS-1:0]  copied;  // no-allocate: sectors copied from the array at T2
    logic [SECTORS-1:0]  wt_sectors;  // sectors holding write-target bytes
    logic [GROUP_W-1:0]  group;
    logic                supersede;  // takes over older pending entries of the line
    logic                quiet;  // the first target is walked without an answer
    target_t             target;
  } mshr_alloc_t;

  typedef struct packed {
    logic [ENTRY_W-1:0]  entry;
    target_t             target;
    logic [SECTORS-1:0]  add_fetch;  // no-allocate entry not yet issued
    logic [SECTORS-1:0]  wt_sectors;
  } mshr_merge_t;

  // CAM stage 2 summary for the request in T2
  typedef struct packed {
    logic               merge_valid;  // an open entry of the line with scope at least the request's
    logic [ENTRY_W-1:0] merge_entry;
    logic               merge_allocating;
    logic               merge_issued;  // merge entry has its AXI read issued
    logic [SECTORS-1:0] merge_sectors;  // sectors the merge entry will hold
    logic               alloc_entry_valid;  // an open allocating entry of the line
    logic [ENTRY_W-1:0] alloc_entry;
    logic               line_pending;  // any valid entry on the line
    logic [ENTRY_W-1:0] line_entry;  // one such entry, for WAKE_NAMED
    logic [SECTORS-1:0] fill_sectors;  // sectors some pending entry will fill
    logic [SECTORS-1:0] read_sectors;  // sectors read targets will read from the array
    logic [SECTORS-1:0] wt_sectors;  // sectors with pending write targets
    logic [SECTORS-1:0] copied_sectors;  // sectors an open no-allocate entry holds as copies
    logic               alloc_pending;  // an allocating entry of the line is pending
    logic [WAY_W-1:0]   alloc_way;  // its way
    logic [WAYS-1:0]    pinned_ways;  // ways of the set pinned by pending entries
    logic [ENTRY_W-1:0] pin_entry;  // one pinning entry, for WAKE_NAMED
    logic               writer_valid;  // an unfilled allocating entry of the line, not superseded
    logic [ENTRY_W-1:0] writer_entry;
    logic               writer_started;  // a beat of its fill has arrived
    logic [SECTORS-1:0] writer_fetch;
  } mshr_lookup_t;

  typedef struct packed {
    logic [ENTRY_W-1:0]    entry;
    logic [SECTOR_W-1:0]   sector;
    logic                  last;
    logic                  error;
    logic [SECTOR_BITS-1:0] data;
  } fill_beat_t;

  // entry state the data unit needs for a fill beat, looked up by entry
  typedef struct packed {
    logic [SET_W-1:0]  set;
    logic [WAY_W-1:0]  way;
    logic              allocating;
    logic              in_fetch;  // the beat is written: fetched, and no error beat of an allocating entry
    logic              superseded;
  } fill_info_t;

  // TAG ARRAY
  typedef struct packed {
    logic               line_valid;
    logic [TAG_W-1:0]   tag;
    logic [SECTORS-1:0] valid;
    logic [SECTORS-1:0] dirty;
    logic [SECTORS-1:0] poison;
    scope_e             scope;
    logic [EPOCH_W-1:0] epoch;
  } tag_entry_t;  // 64 bits, one word of a way slice

  // bit-masked write of one tag entry
  typedef struct packed {
    logic             valid;
    logic [WAY_W-1:0] way;
    logic [SET_W-1:0] set;
    tag_entry_t       data;
    tag_entry_t       mask;
  } tag_write_t;

  // the same masked write applied to several ways of one set
  typedef struct packed {
    logic             valid;
    logic [WAYS-1:0]  ways;
    logic [SET_W-1:0] set;
    tag_entry_t       data;
    tag_entry_t       mask;
  } tag_ways_write_t;

  // set visit of the scrubber or the clean walk, taking one pipeline slot
  typedef struct packed {
    logic             clean;  // clean walk, else scrubber
    logic [SET_W-1:0] set;
    logic [WAY_W-1:0] way;  // clean walk: first way to look at
  } visit_t;

  typedef struct packed {
    logic [SET_W-1:0]   set;
    logic [WAY_W-1:0]   way;
    logic [SECTORS-1:0] valid;
    logic [SECTORS-1:0] dirty;
    logic [SECTORS-1:0] poison;
    scope_e             scope;
    logic [EPOCH_W-1:0] epoch;
  } tag_fill_t;

  typedef struct packed {
    logic [ENTRY_W-1:0] entry;
    scope_e             scope;
    logic [FENCES-1:0]  wait_mask;
    logic               error;
  } fill_done_t;

  typedef struct packed {
    target_t            target;
    logic [ENTRY_W-1:0] entry;  // fill buffer slot
    logic               from_array;  // allocating entry reads its way
    logic [SET_W-1:0]   set;
    logic [WAY_W-1:0]   way;
    logic               error;
    logic               last;
    logic               quiet;  // no answer for this target
  } walk_t;

  typedef struct packed {
    logic [LINE_W-1:0]   line;
    logic [SECTORS-1:0]  fetch;
    scope_e              scope;
    logic [ENTRY_W-1:0]  entry;
  } ar_req_t;

  // DATA COMMANDS FROM T2
  typedef enum logic [2:0] {
    DCMD_NONE    = 3'd0,
    DCMD_READ    = 3'd1,  // hit read of two sectors
    DCMD_WRITE   = 3'd2,  // write bytes into the way and/or the write buffer
    DCMD_NA_COPY = 3'd3,  // copy sectors of the way into a fill buffer slot
    DCMD_RESP    = 3'd4   // answer only
  } dcmd_kind_e;

  typedef struct packed {
    dcmd_kind_e           kind;
    logic [SET_W-1:0]     set;
    logic [WAY_W-1:0]     way;
    logic                 half;
    // victim capture, done ahead of the main operation
    logic                 victim;
    logic [SECTORS-1:0]   victim_sectors;
    logic [WB_W-1:0]      victim_wb;
    // write
    logic [WDB_W-1:0]     wdb;
    logic [MASK_W-1:0]    mask;
    logic                 array_write;
    logic                 wt;  // record the bytes in the entry's write-target mask
    logic [ENTRY_W-1:0]   entry;  // write-target entry or fill buffer slot
    logic                 to_wb;
    logic [WB_W-1:0]      wb;
    logic                 free_wdb;
    // no-allocate copy, and the supersede copy into the older entry's line
    logic [SECTORS-1:0]   copy_sectors;
    logic                 wt_handover;  // the write-target mask of entry moves to wt_heir
    logic [ENTRY_W-1:0]   wt_heir;
    // answer
    logic                 rsp;
    rsp_op_e              rsp_op;
    logic                 rsp_error;
    logic [REQ_ID_W-1:0]  id;
    logic [TXN_TAG_W-1:0] tag;
  } dcmd_t;

  typedef struct packed {
    logic [WDB_W-1:0]     idx;
    logic [CHUNK_BITS-1:0] data;
    logic [MASK_W-1:0]    mask;
  } wdb_write_t;

  // WRITE BUFFER
  typedef struct packed {
    logic                 evict;  // dirty sectors of a victim, else a write
    logic                 drop;  // a drop, answered by the write buffer
    logic [LINE_W-1:0]    line;
    scope_e               scope;
    logic [REQ_ID_W-1:0]  id;
    logic [TXN_TAG_W-1:0] tag;  // drops only
    colour_t              colour;
    logic [SECTORS-1:0]   sectors;  // none for a drop with nothing to write
  } wb_alloc_t;

  typedef struct packed {
    logic [WB_W-1:0]        idx;
    logic [SECTOR_W-1:0]    sector;
    logic [SECTOR_BITS-1:0] data;
    logic [SECTOR_BYTES-1:0] strobe;
  } wb_data_write_t;

  // FENCES AND RELEASES
  typedef struct packed {
    logic [2:0]           op;
    scope_e               scope;
    logic [REQ_ID_W-1:0]  id;
    logic [TXN_TAG_W-1:0] tag;
    colour_t              colour;  // release: colour taken at acceptance
    logic                 wait_all;  // acquire: waits for and closes every entry
  } fence_req_t;

  typedef struct packed {
    logic  accept;  // acknowledged now or given a slot
    wake_e wake;  // otherwise replay on this
  } fence_result_t;

  typedef struct packed {
    logic               valid;
    scope_e             scope;  // close or mark entries of this scope or wider
    logic               all;  // every entry, whatever its scope
    logic [FENCE_W-1:0] slot;
  } fence_mark_t;

  typedef struct packed {
    rsp_op_e              op;
    logic [REQ_ID_W-1:0]  id;
    logic [TXN_TAG_W-1:0] tag;
    logic                 error;
  } rsp_head_t;

  typedef struct packed {
    logic [REQ_ID_W-1:0] id;
    colour_t             colour;
    logic                error;
  } write_done_t;

  // REGISTERS
  typedef struct packed {
    logic                                enable;
    policy_e                             policy;
    logic [ADDR_W-REGION_GRAIN_W-1:0]    base;  // first 4 KiB page
    logic [ADDR_W-REGION_GRAIN_W-1:0]    limit;  // last 4 KiB page
  } region_t;

  typedef struct packed {
    logic               merge;
    logic               alloc;
    logic [GROUP_W-1:0] alloc_group;
    logic               rd_beat;
    logic               wr_beat;
    logic               rd_error;  // a fill ended in error
    logic               wr_error;  // a write ended with a BRESP error
    logic               poison_drop;  // an eviction dropped poisoned dirty sectors
    logic               fwt_full;  // a failed write found the failed-write table full
    logic               acq_accept;  // an acquire accepted at the request port
    logic               acq_answer;  // an ACQUIRE_ACK taken at the response port
  } events_t;

  // HELPERS
  function automatic logic [SET_W-1:0] line_set(input logic [LINE_W-1:0] line);
    return line[SET_W-1:0];
  endfunction

  function automatic logic [TAG_W-1:0] line_tag(input logic [LINE_W-1:0] line);
    return line[LINE_W-1:SET_W];
  endfunction

  function automatic logic [GROUP_W-1:0] id_group(input logic [REQ_ID_W-1:0] id);
    return id[REQ_ID_W-1:REQ_ID_W-GROUP_W];
  endfunction

  // sectors of the line touched by a 64 B chunk with this mask
  function automatic logic [SECTORS-1:0] chunk_sectors(input logic half, input logic [MASK_W-1:0] mask);
    logic [1:0] pair;
    pair[0] = |mask[SECTOR_BYTES-1:0];
    pair[1] = |mask[MASK_W-1:SECTOR_BYTES];
    return half ? {pair, 2'b00} : {2'b00, pair};
  endfunction

  // sectors of the chunk written whole
  function automatic logic [SECTORS-1:0] chunk_full_sectors(input logic half, input logic [MASK_W-1:0] mask);
    logic [1:0] pair;
    pair[0] = &mask[SECTOR_BYTES-1:0];
    pair[1] = &mask[MASK_W-1:SECTOR_BYTES];
    return half ? {pair, 2'b00} : {2'b00, pair};
  endfunction

  // policy of a 4 KiB page: the lowest-numbered enabled region holding it, else the default
  // The page compares are formed per part and then joined, where a higher part
  // decides unless it is equal. As one wide compare, synthesis built each as a chain
  // of about 17 cells behind the input delay of the address.
  localparam int unsigned PAGE_W = ADDR_W - REGION_GRAIN_W;
  localparam int unsigned PAGE_PARTS = 4;
  localparam int unsigned PAGE_PART_W = PAGE_W / PAGE_PARTS;

  function automatic logic page_at_least(input logic [PAGE_W-1:0] page,
                                         input logic [PAGE_W-1:0] bound);
    logic at_least;
    at_least = 1'b1;
    for (int p = 0; p < PAGE_PARTS; p++) begin
      logic [PAGE_PART_W-1:0] page_part;
      logic [PAGE_PART_W-1:0] bound_part;
      page_part  = page[p*PAGE_PART_W+:PAGE_PART_W];
      bound_part = bound[p*PAGE_PART_W+:PAGE_PART_W];
      at_least   = page_part > bound_part || (page_part == bound_part && at_least);
    end
    return at_least;
  endfunction

  function automatic policy_e region_policy(input region_t [REGIONS-1:0] regions,
                                            input policy_e default_policy,
                                            input logic [PAGE_W-1:0] page);
    policy_e result;
    result = default_policy;
    for (int r = REGIONS - 1; r >= 0; r--) begin
      if (regions[r].enable && page_at_least(page, regions[r].base) &&
          page_at_least(regions[r].limit, page)) begin
        result = regions[r].policy;
      end
    end
    return result;
  endfunction

  // drops take part in line order as writes do
  function automatic logic op_ordered_as_write(input logic [2:0] op);
    return op == OP_WRITE || op == OP_DROP;
  endfunction

  function automatic logic scope_covers(input scope_e have, input scope_e want);
    return have >= want;
  endfunction

endpackage
