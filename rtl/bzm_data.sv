// Data array, fill buffer, bank scheduling and response assembly.
module bzm_data
  import bzm_pkg::*;
(
  input  logic                             i_clk,
  input  logic                             i_rst_n,
  input  logic                             i_wdb_wr_valid,
  input  wdb_write_t                       i_wdb_wr,
  output logic                             o_wdb_free_valid,
  output logic           [      WDB_W-1:0] o_wdb_free_idx,
  input  logic                             i_dcmd_valid,
  input  dcmd_t                            i_dcmd,
  output logic           [DCMD_ROOM_W-1:0] o_dcmd_room,
  input  logic                             i_fill_valid,
  input  fill_beat_t                       i_fill,
  output logic                             o_fill_ready,
  input  fill_info_t                       i_fill_info,
  input  logic                             i_walk_valid,
  input  walk_t                            i_walk,
  output logic                             o_walk_ready,
  output logic                             o_wbd_wr_valid,
  output wb_data_write_t                   o_wbd_wr,
  output logic                             o_wb_capture_valid,
  output logic           [       WB_W-1:0] o_wb_capture_idx,
  input  logic                             i_fence_rsp_valid,
  input  rsp_head_t                        i_fence_rsp,
  output logic                             o_fence_rsp_ready,
  output logic                             o_rsp_valid,
  input  logic                             i_rsp_ready,
  output logic           [            1:0] o_rsp_op,
  output logic           [   REQ_ID_W-1:0] o_rsp_id,
  output logic           [  TXN_TAG_W-1:0] o_rsp_tag,
  output logic           [ CHUNK_BITS-1:0] o_rsp_data,
  output logic                             o_rsp_error
);

  // SIZES
  localparam int unsigned CMDQ_DEPTH = 8;
  localparam int unsigned CMDQ_W = $clog2(CMDQ_DEPTH);
  localparam int unsigned CMDQ_CNT_W = CMDQ_W + 1;
  localparam int unsigned PEND_W = CMDQ_W + 1;  // commands queued or at the head, up to 9
  localparam int unsigned RSPQ_DEPTH = 4;
  localparam int unsigned RSPQ_CNT_W = $clog2(RSPQ_DEPTH) + 1;
  localparam int unsigned CREDIT_W = RSPQ_CNT_W + 1;
  localparam int unsigned PROBES = 3;
  localparam int unsigned PROBE_D = 0;
  localparam int unsigned PROBE_F = 1;
  localparam int unsigned PROBE_W = 2;
  localparam int unsigned LINE_ID_W = SET_W + WAY_W;
  localparam int unsigned PARTS = 2;  // sectors of a 64 B chunk
  localparam int unsigned WDB_BITS = CHUNK_BITS + MASK_W;

  typedef enum logic [1:0] {
    SRC_NONE  = 2'd0,
    SRC_BANKS = 2'd1,
    SRC_FB    = 2'd2
  } rsp_src_e;

  // data command as queued
  typedef struct packed {
    dcmd_kind_e         kind;
    logic [SET_W-1:0]   set;
    logic [WAY_W-1:0]   way;
    logic               half;
    logic               victim;
    logic [SECTORS-1:0] victim_sectors;
    logic [WB_W-1:0]    victim_wb;
    logic [WDB_W-1:0]   wdb;
    logic               read_wdb;        // the write data is used
    logic               array_write;
    logic               to_wb;
    logic [WB_W-1:0]    wb;
    logic               free_wdb;
    logic [SECTORS-1:0] copy_sectors;
    logic [ENTRY_W-1:0] entry;
    logic [PARTS-1:0]   need;            // parts of the chunk with bytes to write
    logic [PARTS-1:0]   full;            // parts written whole
    logic               rsp;
    rsp_head_t          head;
  } cmd_t;

  // side effects of one issue, carried to the read data
  typedef struct packed {
    logic                    rsp;
    rsp_head_t               head;
    rsp_src_e                src;
    logic                    half;
    logic                    wbd;
    logic                    wbd_victim;
    logic [WB_W-1:0]         wbd_idx;
    logic [SECTOR_W-1:0]     wbd_sector;
    logic [SECTOR_BYTES-1:0] wbd_strobe;
    logic                    capture;
    logic [WB_W-1:0]         capture_idx;
    logic [SECTORS-1:0]      fb_copy;
    logic [ENTRY_W-1:0]      fb_entry;
  } stage_t;

  typedef struct packed {
    logic               valid;
    logic [ENTRY_W-1:0] entry;
    logic               half;
    logic [MASK_W-1:0]  mask;
  } wt_write_t;

  function automatic logic [SECTORS-1:0] lowest4(input logic [SECTORS-1:0] bits);
    return bits & (~bits + 1'b1);
  endfunction

  function automatic logic [SECTOR_W-1:0] encode4(input logic [SECTORS-1:0] onehot);
    logic [SECTOR_W-1:0] index;
    index = '0;
    for (int i = 0; i < SECTORS; i++) begin
      if (onehot[i]) begin
        index = SECTOR_W'(i);
      end
    end
    return index;
  endfunction

  function automatic logic [SECTOR_BYTES-1:0] wt_bits(
    input wt_write_t wt_write, input logic [ENTRY_W-1:0] entry, input logic [SECTOR_W-1:0] sector);
    logic [SECTOR_BYTES-1:0] bits;
    bits = '0;
    if (wt_write.valid && wt_write.entry == entry && wt_write.half == sector[1]) begin
      bits = wt_write.mask[sector[0]*SECTOR_BYTES+:SECTOR_BYTES];
    end
    return bits;
  endfunction

  // COMMAND QUEUE
  cmd_t cmdq_r[CMDQ_DEPTH];
  logic [CMDQ_W-1:0] cmdq_rd_r;
  logic [CMDQ_W-1:0] cmdq_wr_r;
  logic [CMDQ_CNT_W-1:0] cmdq_count_r;
  cmd_t cmdq_head;
  cmd_t dcmd_in;
  logic head_load;

  // COMMAND AT THE HEAD
  logic dhead_valid_r;
  cmd_t dhead_r;
  logic [SECTORS-1:0] victim_done_r;
  logic victim_fin_r;
  logic main_done_r;
  logic [PARTS-1:0] wb_done_r;
  logic [PEND_W-1:0] pending;
  logic [PEND_W-1:0] pending_nxt;

  // WRITE DATA BUFFER
  logic wdb_re;
  logic [WDB_BITS-1:0] wdb_rdata;
  logic [SECTOR_BITS-1:0] wdb_data[PARTS];
  logic [SECTOR_BYTES-1:0] wdb_mask[PARTS];

  // WRITE-TARGET MASKS
  wt_write_t wt_wr_r;
  logic wt_clear_r;
  logic [ENTRY_W-1:0] wt_clear_entry_r;
  logic [ENTRIES-1:0] wt_valid_r;
  logic [LINE_MASK_W-1:0] wt_wdata;
  logic [LINE_MASK_W-1:0] wt_wmask;
  logic [LINE_MASK_W-1:0] wt_place;
  logic [LINE_MASK_W-1:0] wt_rdata;

  // FILL STAGE
  logic fill_take;
  logic fill_keep;
  logic fill_clear_hit;
  logic fill_valid_r;
  fill_beat_t fill_r;
  fill_info_t fill_info_r;
  logic [PEND_W-1:0] fill_ahead_r;
  logic fill_first_r;
  logic fill_wt_valid_r;
  logic [SECTOR_BYTES-1:0] fill_fwd_r;
  logic [SECTOR_BYTES-1:0] fill_wt_r;
  logic [SECTOR_BYTES-1:0] f_wt;
  logic fill_older_r;  // the fill came before the walk op

  // WALK STAGE
  logic walk_take;
  logic walk_valid_r;
  walk_t walk_r;
  logic [PEND_W-1:0] walk_ahead_r;

  // ISSUE CANDIDATES
  logic [SECTORS-1:0] d_read;
  logic [SECTORS-1:0] d_write;
  logic [SECTORS-1:0] d_rmw;
  logic [SECTORS-1:0] d_banks;
  stage_t d_stage;
  logic [SECTOR_BITS-1:0] d_wbd_data;
  logic d_last;
  logic [SECTORS-1:0] victim_left;
  logic [SECTORS-1:0] victim_pick;
  logic victim_active;
  logic victim_last;
  logic [PARTS-1:0] wb_left;
  logic wb_part;
  logic main_last;
  logic f_array;
  logic f_rmw;
  logic [SECTORS-1:0] f_banks;
  logic w_read;
  logic w_array;
  logic w_fb;
  logic [SECTORS-1:0] w_banks;
  rsp_head_t w_head;
  rsp_src_e w_src;

  // ISSUE DECISION
  logic [SECTORS-1:0] bank_avail;
  logic [PROBES-1:0][LINE_ID_W-1:0] probe;
  logic [SECTORS-1:0][PROBES-1:0] probe_block;
  logic [SECTORS-1:0] ready_d;
  logic [SECTORS-1:0] ready_f;
  logic [SECTORS-1:0] ready_w;
  logic [RSPQ_CNT_W-1:0] rspq_count;
  logic rsp_credit;
  logic d_ok;
  logic f_ok;
  logic w_ok;
  logic conflict_df;
  logic conflict_dw;
  logic conflict_fw;
  logic older_fd;
  logic older_df;
  logic older_wd;
  logic older_dw;
  logic older_fw;
  logic older_wf;
  logic d_go;
  logic f_go;
  logic w_go;
  logic d_done;

  // BANK ACCESS
  logic [SECTORS-1:0] acc_valid;
  logic [SECTORS-1:0] acc_write;
  logic [SECTORS-1:0] acc_rmw;
  logic [SET_W-1:0] acc_set[SECTORS];
  logic [WAY_W-1:0] acc_way[SECTORS];
  logic [SECTOR_BITS-1:0] acc_wdata[SECTORS];
  logic [SECTOR_BYTES-1:0] acc_take[SECTORS];
  logic [SECTOR_BITS-1:0] bank_rdata[SECTORS];

  // ISSUE PIPELINE
  stage_t issue_stage;
  stage_t ps1_r;
  stage_t ps2_r;
  logic [SECTOR_BITS-1:0] ps1_wbd_data_r;
  logic [SECTOR_BITS-1:0] ps2_wbd_data_r;

  // FILL BUFFER
  logic [SECTORS-1:0] fb_re;
  logic [SECTORS-1:0] fb_we;
  logic [ENTRY_W-1:0] fb_waddr[SECTORS];
  logic [SECTOR_BITS-1:0] fb_wdata[SECTORS];
  logic [SECTOR_BITS-1:0] fb_rdata[SECTORS];
  logic [CHUNK_BITS-1:0] fb_chunk_r;

  // OUTPUTS
  logic rsp_push;
  logic [CHUNK_BITS-1:0] rsp_push_data;
  logic wbd_valid_r;
  wb_data_write_t wbd_r;
  logic capture_valid_r;
  logic [WB_W-1:0] capture_idx_r;
  logic capture_out_valid_r;
  logic [WB_W-1:0] capture_out_idx_r;
  logic wdb_free_valid_r;
  logic [WDB_W-1:0] wdb_free_idx_r;

  // COMMAND QUEUE
  assign cmdq_head   = cmdq_r[cmdq_rd_r];
  assign head_load   = cmdq_count_r != '0 && (!dhead_valid_r || d_done);
  assign o_dcmd_room = DCMD_ROOM_W'(CMDQ_DEPTH - 32'(cmdq_count_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmdq_rd_r    <= '0;
      cmdq_wr_r    <= '0;
      cmdq_count_r <= '0;
    end else begin
      if (i_dcmd_valid) begin
        cmdq_wr_r <= CMDQ_W'(cmdq_wr_r + 1'b1);
      end
      if (head_load) begin
        cmdq_rd_r <= CMDQ_W'(cmdq_rd_r + 1'b1);
      end
      cmdq_count_r <= cmdq_count_r + CMDQ_CNT_W'(i_dcmd_valid) - CMDQ_CNT_W'(head_load);
    end
  end

  always_comb begin
    logic is_write;
    is_write               = i_dcmd.kind == DCMD_WRITE;
    dcmd_in.kind           = i_dcmd.kind;
    dcmd_in.set            = i_dcmd.set;
    dcmd_in.way            = i_dcmd.way;
    dcmd_in.half           = i_dcmd.half;
    dcmd_in.victim         = i_dcmd.victim;
    dcmd_in.victim_sectors = i_dcmd.victim_sectors;
    dcmd_in.victim_wb      = i_dcmd.victim_wb;
    dcmd_in.wdb            = i_dcmd.wdb;
    dcmd_in.read_wdb       = is_write && (i_dcmd.array_write || i_dcmd.to_wb);
    dcmd_in.array_write    = is_write && i_dcmd.array_write;
    dcmd_in.to_wb          = is_write && i_dcmd.to_wb;
    dcmd_in.wb             = i_dcmd.wb;
    dcmd_in.free_wdb       = i_dcmd.free_wdb;
    dcmd_in.copy_sectors   = i_dcmd.kind == DCMD_NA_COPY ? i_dcmd.copy_sectors : '0;
    dcmd_in.entry          = i_dcmd.entry;
    dcmd_in.need[0]        = |i_dcmd.mask[SECTOR_BYTES-1:0];
    dcmd_in.need[1]        = |i_dcmd.mask[MASK_W-1:SECTOR_BYTES];
    dcmd_in.full[0]        = &i_dcmd.mask[SECTOR_BYTES-1:0];
    dcmd_in.full[1]        = &i_dcmd.mask[MASK_W-1:SECTOR_BYTES];
    dcmd_in.rsp            = i_dcmd.rsp;
    dcmd_in.head.op        = i_dcmd.rsp_op;
    dcmd_in.head.id        = i_dcmd.id;
    dcmd_in.head.tag       = i_dcmd.tag;
    dcmd_in.head.error     = i_dcmd.rsp_error;
  end

  always_ff @(posedge i_clk) begin
    if (i_dcmd_valid) begin
      cmdq_r[cmdq_wr_r] <= dcmd_in;
    end
  end

  // COMMAND AT THE HEAD
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dhead_valid_r <= 1'b0;
      victim_done_r <= '0;
      victim_fin_r  <= 1'b0;
      main_done_r   <= 1'b0;
      wb_done_r     <= '0;
    end else if (head_load) begin
      dhead_valid_r <= 1'b1;
      victim_done_r <= '0;
      victim_fin_r  <= 1'b0;
      main_done_r   <= 1'b0;
      wb_done_r     <= '0;
    end else if (d_done) begin
      dhead_valid_r <= 1'b0;
    end else if (d_go) begin
      if (victim_active) begin
        victim_done_r <= victim_done_r | victim_pick;
        victim_fin_r  <= victim_last;
      end else begin
        main_done_r <= 1'b1;
        wb_done_r   <= wb_done_r | (wb_part ? 2'b10 : 2'b01);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (head_load) begin
      dhead_r <= cmdq_head;
    end
  end

  assign pending     = PEND_W'(cmdq_count_r) + PEND_W'(dhead_valid_r);
  assign pending_nxt = pending + PEND_W'(i_dcmd_valid) - PEND_W'(d_done);

  // WRITE DATA BUFFER
  // The slot is read while its command moves to the head and the data holds
  // until the next command with write data arrives there.
  assign wdb_re      = head_load && cmdq_head.read_wdb;

  bzm_ram_1r1w #(
    .DEPTH(WDB_ENTRIES),
    .WIDTH(WDB_BITS)
  ) u_wdb (
    .i_clk  (i_clk),
    .i_re   (wdb_re),
    .i_raddr(cmdq_head.wdb),
    .o_rdata(wdb_rdata),
    .i_we   (i_wdb_wr_valid),
    .i_waddr(i_wdb_wr.idx),
    .i_wdata({i_wdb_wr.mask, i_wdb_wr.data}),
    .i_wmask('1)
  );

  always_comb begin
    for (int p = 0; p < PARTS; p++) begin
      wdb_data[p] = wdb_rdata[p*SECTOR_BITS+:SECTOR_BITS];
      wdb_mask[p] = wdb_rdata[CHUNK_BITS+p*SECTOR_BYTES+:SECTOR_BYTES];
    end
  end

  // WRITE-TARGET MASKS
  // The mask is merged at the command's arrival, in T2 order. A clear valid bit
  // stands for an all-zero mask, so the first write of an entry overwrites the word.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wt_wr_r.valid <= 1'b0;
    end else begin
      wt_wr_r.valid <= i_dcmd_valid && i_dcmd.kind == DCMD_WRITE && i_dcmd.wt;
    end
  end

  always_ff @(posedge i_clk) begin
    wt_wr_r.entry <= i_dcmd.entry;
    wt_wr_r.half  <= i_dcmd.half;
    wt_wr_r.mask  <= i_dcmd.mask;
  end

  // The clear of the last beat waits one cycle, so that a merge decided in the
  // same cycle as that beat lands first.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wt_clear_r <= 1'b0;
    end else begin
      wt_clear_r <= fill_take && i_fill.last;
    end
  end

  always_ff @(posedge i_clk) begin
    wt_clear_entry_r <= i_fill.entry;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wt_valid_r <= '0;
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (wt_clear_r && wt_clear_entry_r == ENTRY_W'(e)) begin
          wt_valid_r[e] <= 1'b0;
        end else if (wt_wr_r.valid && wt_wr_r.entry == ENTRY_W'(e)) begin
          wt_valid_r[e] <= 1'b1;
        end
      end
    end
  end

  assign wt_place = wt_wr_r.half ? {wt_wr_r.mask, MASK_W'(0)} : {MASK_W'(0), wt_wr_r.mask};
  assign wt_wdata = wt_valid_r[wt_wr_r.entry] ? '1 : wt_place;
  assign wt_wmask = wt_valid_r[wt_wr_r.entry] ? wt_place : '1;

  bzm_ram_1r1w #(
    .DEPTH(ENTRIES),
    .WIDTH(LINE_MASK_W)
  ) u_wt (
    .i_clk  (i_clk),
    .i_re   (i_fill_valid),
    .i_raddr(i_fill.entry),
    .o_rdata(wt_rdata),
    .i_we   (wt_wr_r.valid),
    .i_waddr(wt_wr_r.entry),
    .i_wdata(wt_wdata),
    .i_wmask(wt_wmask)
  );

  // FILL STAGE
  // Beats outside the fetch mask are taken and dropped here.
  assign o_fill_ready = i_rst_n && (!fill_valid_r || f_go);
  assign fill_take    = i_fill_valid && o_fill_ready;
  assign fill_keep    = fill_take && i_fill_info.in_fetch;

  // The entry's clear still pending from the beat before counts as done.
  assign fill_clear_hit = wt_clear_r && wt_clear_entry_r == i_fill.entry;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_valid_r <= 1'b0;
      fill_ahead_r <= '0;
      fill_first_r <= 1'b0;
    end else begin
      fill_valid_r <= fill_keep || (fill_valid_r && !f_go);
      fill_first_r <= fill_keep;
      if (fill_keep) begin
        fill_ahead_r <= pending_nxt;
      end else if (d_done && fill_ahead_r != '0) begin
        fill_ahead_r <= fill_ahead_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (fill_keep) begin
      fill_r          <= i_fill;
      fill_info_r     <= i_fill_info;
      fill_wt_valid_r <= wt_valid_r[i_fill.entry] && !fill_clear_hit;
      fill_fwd_r      <= fill_clear_hit ? '0 : wt_bits(wt_wr_r, i_fill.entry, i_fill.sector);
    end
    fill_wt_r <= f_wt;
  end

  // Bytes under the write-target mask keep the array contents. The mask word is
  // read as the beat is taken. The merges of that cycle and the one before are
  // still in flight to the RAM, so both are forwarded, and later merges are younger.
  always_comb begin
    logic [SECTOR_BYTES-1:0] stored;
    stored = fill_wt_valid_r ? wt_rdata[fill_r.sector*SECTOR_BYTES+:SECTOR_BYTES] : '0;
    f_wt = fill_first_r ? stored | fill_fwd_r | wt_bits(wt_wr_r, fill_r.entry, fill_r.sector) :
      fill_wt_r;
  end

  assign f_array = fill_info_r.allocating && !fill_info_r.superseded;
  assign f_rmw   = f_wt != '0;
  assign f_banks = f_array ? SECTORS'(1) << fill_r.sector : '0;

  // WALK STAGE
  assign o_walk_ready = i_rst_n && (!walk_valid_r || w_go);
  assign walk_take    = i_walk_valid && o_walk_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_valid_r <= 1'b0;
      walk_ahead_r <= '0;
      fill_older_r <= 1'b0;
    end else begin
      walk_valid_r <= walk_take || (walk_valid_r && !w_go);
      if (walk_take) begin
        walk_ahead_r <= pending_nxt;
      end else if (d_done && walk_ahead_r != '0) begin
        walk_ahead_r <= walk_ahead_r - 1'b1;
      end
      if (walk_take) begin
        fill_older_r <= 1'b1;
      end else if (fill_keep) begin
        fill_older_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (walk_take) begin
      walk_r <= i_walk;
    end
  end

  assign w_read        = !walk_r.target.is_write;
  assign w_array       = w_read && walk_r.from_array;
  assign w_fb          = w_read && !walk_r.from_array;
  assign w_banks       = w_array ? (walk_r.target.half ? 4'b1100 : 4'b0011) : '0;

  assign w_head.op     = w_read ? RSP_READ_DATA : RSP_WRITE_ACK;
  assign w_head.id     = walk_r.target.id;
  assign w_head.tag    = walk_r.target.tag;
  assign w_head.error  = walk_r.error;
  assign w_src         = w_array ? SRC_BANKS : (w_fb ? SRC_FB : SRC_NONE);

  // HEAD COMMAND STEPS
  // Victim sectors leave one a cycle, because the write buffer takes one sector
  // a cycle, and the main operation on the same way follows them.
  assign victim_active = dhead_r.victim && !victim_fin_r;
  assign victim_left   = dhead_r.victim_sectors & ~victim_done_r;
  assign victim_pick   = lowest4(victim_left);
  assign victim_last   = (victim_left & (victim_left - 1'b1)) == '0;
  assign wb_left       = dhead_r.to_wb ? dhead_r.need & ~wb_done_r : '0;
  assign wb_part       = wb_left == 2'b10;
  assign main_last     = wb_left != 2'b11;
  assign d_last        = !victim_active && main_last;
  assign d_wbd_data    = wdb_data[wb_part];

  always_comb begin
    d_read  = '0;
    d_write = '0;
    d_rmw   = '0;
    d_stage = '0;
    if (victim_active) begin
      d_read              = victim_pick;
      d_stage.wbd         = victim_left != '0;
      d_stage.wbd_victim  = 1'b1;
      d_stage.wbd_idx     = dhead_r.victim_wb;
      d_stage.wbd_sector  = encode4(victim_pick);
      d_stage.wbd_strobe  = '1;
      d_stage.capture     = victim_last;
      d_stage.capture_idx = dhead_r.victim_wb;
    end else begin
      if (!main_done_r) begin
        case (dhead_r.kind)
          DCMD_READ: begin
            d_read = dhead_r.half ? 4'b1100 : 4'b0011;
          end
          DCMD_WRITE: begin
            for (int p = 0; p < PARTS; p++) begin
              if (dhead_r.array_write && dhead_r.need[p]) begin
                d_write[{dhead_r.half, p[0]}] = dhead_r.full[p];
                d_rmw[{dhead_r.half, p[0]}]   = !dhead_r.full[p];
              end
            end
          end
          DCMD_NA_COPY: begin
            d_read           = dhead_r.copy_sectors;
            d_stage.fb_copy  = dhead_r.copy_sectors;
            d_stage.fb_entry = dhead_r.entry;
          end
          default: begin
          end
        endcase
        d_stage.rsp  = dhead_r.rsp;
        d_stage.head = dhead_r.head;
        d_stage.src  = dhead_r.kind == DCMD_READ ? SRC_BANKS : SRC_NONE;
        d_stage.half = dhead_r.half;
      end
      d_stage.wbd         = wb_left != '0;
      d_stage.wbd_idx     = dhead_r.wb;
      d_stage.wbd_sector  = {dhead_r.half, wb_part};
      d_stage.wbd_strobe  = wdb_mask[wb_part];
      d_stage.capture     = dhead_r.to_wb && main_last;
      d_stage.capture_idx = dhead_r.wb;
    end
  end

  assign d_banks = d_read | d_write | d_rmw;

  // BANK READINESS
  assign probe[PROBE_D] = {dhead_r.set, dhead_r.way};
  assign probe[PROBE_F] = {fill_info_r.set, fill_info_r.way};
  assign probe[PROBE_W] = {walk_r.set, walk_r.way};

  always_comb begin
    for (int b = 0; b < SECTORS; b++) begin
      ready_d[b] = bank_avail[b] && !probe_block[b][PROBE_D];
      ready_f[b] = bank_avail[b] && !probe_block[b][PROBE_F];
      ready_w[b] = bank_avail[b] && !probe_block[b][PROBE_W];
    end
  end

  // Response queue slots are counted from issue, two cycles ahead of the push.
  assign rsp_credit = CREDIT_W'(rspq_count) + CREDIT_W'(ps1_r.rsp) + CREDIT_W'(ps2_r.rsp)
                    < CREDIT_W'(RSPQ_DEPTH);

  // ISSUE
  // Each source offers its oldest step. Steps issue in arrival order, and a step
  // issues only when every older step issues in the same cycle without sharing a
  // bank, the response slot or a fill buffer slot with it. An older command
  // still queued behind the head stops the fill and walk stages. A copy into the
  // fill buffer lands two cycles after issue, so fill buffer beats and reads wait
  // for copies in flight.
  assign d_ok = dhead_valid_r && (d_banks & ~ready_d) == '0 && (!d_stage.rsp || rsp_credit);

  assign f_ok = fill_valid_r
             && (fill_ahead_r == '0 || (fill_ahead_r == PEND_W'(1) && dhead_valid_r))
             && (f_array ? ready_f[fill_r.sector] : ps1_r.fb_copy == '0 && ps2_r.fb_copy == '0);

  assign w_ok = walk_valid_r
             && (walk_ahead_r == '0 || (walk_ahead_r == PEND_W'(1) && dhead_valid_r))
             && rsp_credit
             && (w_banks & ~ready_w) == '0
             && !(w_fb && (ps1_r.fb_copy != '0 || ps2_r.fb_copy != '0));

  assign conflict_df = (d_banks & f_banks) != '0 || (d_stage.fb_copy != '0 && !f_array);
  assign conflict_dw = (d_banks & w_banks) != '0 || d_stage.rsp || (d_stage.fb_copy != '0 && w_fb);
  assign conflict_fw = (f_banks & w_banks) != '0
                    || (!f_array && w_fb && fill_r.entry == walk_r.entry
                        && fill_r.sector[1] == walk_r.target.half);

  assign older_fd = fill_valid_r && dhead_valid_r && fill_ahead_r == '0;
  assign older_df = fill_valid_r && dhead_valid_r && fill_ahead_r != '0;
  assign older_wd = walk_valid_r && dhead_valid_r && walk_ahead_r == '0;
  assign older_dw = walk_valid_r && dhead_valid_r && walk_ahead_r != '0;
  assign older_fw = fill_valid_r && walk_valid_r && fill_older_r;
  assign older_wf = fill_valid_r && walk_valid_r && !fill_older_r;

  assign d_go = d_ok
             && (!older_fd || (f_ok && !conflict_df))
             && (!older_wd || (w_ok && !conflict_dw))
             && !(older_fd && older_wd && conflict_fw);

  assign f_go = f_ok
             && (!older_df || (d_ok && d_last && !conflict_df))
             && (!older_wf || (w_ok && !conflict_fw))
             && !(older_df && older_wf && conflict_dw);

  assign w_go = w_ok
             && (!older_dw || (d_ok && d_last && !conflict_dw))
             && (!older_fw || (f_ok && !conflict_fw))
             && !(older_dw && older_fw && conflict_df);

  assign d_done = d_go && d_last;

  // BANKS
  // A younger step never takes a bank that an older one wants, so the oldest
  // step wanting the bank selects its address and data, and only the enable
  // waits for the issue decision.
  always_comb begin
    for (int b = 0; b < SECTORS; b++) begin
      logic want_d;
      logic want_f;
      logic want_w;
      logic pick_f;
      logic pick_w;
      want_d       = dhead_valid_r && d_banks[b];
      want_f       = fill_valid_r && f_banks[b];
      want_w       = walk_valid_r && w_banks[b];
      pick_f       = want_f && !(want_d && older_df) && !(want_w && older_wf);
      pick_w       = want_w && !(want_d && older_dw) && !(want_f && older_fw);
      acc_valid[b] = (d_go && d_banks[b]) || (f_go && f_banks[b]) || (w_go && w_banks[b]);
      acc_write[b] = pick_f ? !f_rmw : (!pick_w && d_write[b]);
      acc_rmw[b]   = pick_f ? f_rmw : (!pick_w && d_rmw[b]);
      acc_set[b]   = pick_f ? fill_info_r.set : (pick_w ? walk_r.set : dhead_r.set);
      acc_way[b]   = pick_f ? fill_info_r.way : (pick_w ? walk_r.way : dhead_r.way);
      acc_wdata[b] = pick_f ? fill_r.data : wdb_data[b%PARTS];
      acc_take[b]  = pick_f ? ~f_wt : wdb_mask[b%PARTS];
    end
  end

  for (genvar b = 0; b < SECTORS; b++) begin : g_bank
    bzm_data_bank #(
      .PROBES(PROBES)
    ) u_bank (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_acc_valid  (acc_valid[b]),
      .i_acc_write  (acc_write[b]),
      .i_acc_rmw    (acc_rmw[b]),
      .i_acc_set    (acc_set[b]),
      .i_acc_way    (acc_way[b]),
      .i_acc_wdata  (acc_wdata[b]),
      .i_acc_take   (acc_take[b]),
      .i_probe      (probe),
      .o_probe_block(probe_block[b]),
      .o_avail      (bank_avail[b]),
      .o_rdata      (bank_rdata[b])
    );
  end

  // ISSUE PIPELINE
  always_comb begin
    issue_stage = '0;
    if (d_go) begin
      issue_stage = d_stage;
    end
    if (w_go) begin
      issue_stage.rsp  = 1'b1;
      issue_stage.head = w_head;
      issue_stage.src  = w_src;
      issue_stage.half = walk_r.target.half;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ps1_r <= '0;
      ps2_r <= '0;
    end else begin
      ps1_r <= issue_stage;
      ps2_r <= ps1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (d_go && d_stage.wbd && !d_stage.wbd_victim) begin
      ps1_wbd_data_r <= d_wbd_data;
    end
    if (ps1_r.wbd && !ps1_r.wbd_victim) begin
      ps2_wbd_data_r <= ps1_wbd_data_r;
    end
  end

  // FILL BUFFER
  // Walk reads are issued whenever a walk op waits, and the data of the issuing
  // one is caught in the next cycle.
  always_comb begin
    for (int s = 0; s < SECTORS; s++) begin
      logic fill_here;
      fill_here   = f_go && !f_array && fill_r.sector == SECTOR_W'(s);
      fb_re[s]    = walk_valid_r && w_fb && walk_r.target.half == s[1];
      fb_we[s]    = ps2_r.fb_copy[s] || fill_here;
      fb_waddr[s] = ps2_r.fb_copy[s] ? ps2_r.fb_entry : fill_r.entry;
      fb_wdata[s] = ps2_r.fb_copy[s] ? bank_rdata[s] : fill_r.data;
    end
  end

  for (genvar s = 0; s < SECTORS; s++) begin : g_fb
    bzm_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH(SECTOR_BITS)
    ) u_fb (
      .i_clk  (i_clk),
      .i_re   (fb_re[s]),
      .i_raddr(walk_r.entry),
      .o_rdata(fb_rdata[s]),
      .i_we   (fb_we[s]),
      .i_waddr(fb_waddr[s]),
      .i_wdata(fb_wdata[s]),
      .i_wmask('1)
    );
  end

  always_ff @(posedge i_clk) begin
    if (ps1_r.rsp && ps1_r.src == SRC_FB) begin
      fb_chunk_r <= ps1_r.half ? {fb_rdata[3], fb_rdata[2]} : {fb_rdata[1], fb_rdata[0]};
    end
  end

  // RESPONSES
  assign rsp_push = ps2_r.rsp;

  always_comb begin
    case (ps2_r.src)
      SRC_BANKS:
      rsp_push_data = ps2_r.half ? {bank_rdata[3], bank_rdata[2]} : {bank_rdata[1], bank_rdata[0]};
      SRC_FB: rsp_push_data = fb_chunk_r;
      default: rsp_push_data = '0;
    endcase
  end

  bzm_data_rsp #(
    .DEPTH(RSPQ_DEPTH)
  ) u_rsp (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_push_valid (rsp_push),
    .i_push_head  (ps2_r.head),
    .i_push_data  (rsp_push_data),
    .o_count      (rspq_count),
    .i_fence_valid(i_fence_rsp_valid),
    .i_fence      (i_fence_rsp),
    .o_fence_ready(o_fence_rsp_ready),
    .o_rsp_valid  (o_rsp_valid),
    .i_rsp_ready  (i_rsp_ready),
    .o_rsp_op     (o_rsp_op),
    .o_rsp_id     (o_rsp_id),
    .o_rsp_tag    (o_rsp_tag),
    .o_rsp_data   (o_rsp_data),
    .o_rsp_error  (o_rsp_error)
  );

  // WRITE BUFFER DATA
  // Capture follows the last data write of the entry by one cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wbd_valid_r         <= 1'b0;
      capture_valid_r     <= 1'b0;
      capture_out_valid_r <= 1'b0;
    end else begin
      wbd_valid_r         <= ps2_r.wbd;
      capture_valid_r     <= ps2_r.capture;
      capture_out_valid_r <= capture_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ps2_r.wbd) begin
      wbd_r.idx    <= ps2_r.wbd_idx;
      wbd_r.sector <= ps2_r.wbd_sector;
      wbd_r.data   <= ps2_r.wbd_victim ? bank_rdata[ps2_r.wbd_sector] : ps2_wbd_data_r;
      wbd_r.strobe <= ps2_r.wbd_strobe;
    end
    capture_idx_r     <= ps2_r.capture_idx;
    capture_out_idx_r <= capture_idx_r;
  end

  assign o_wbd_wr_valid     = wbd_valid_r;
  assign o_wbd_wr           = wbd_r;
  assign o_wb_capture_valid = capture_out_valid_r;
  assign o_wb_capture_idx   = capture_out_idx_r;

  // WRITE DATA BUFFER RELEASE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wdb_free_valid_r <= 1'b0;
    end else begin
      wdb_free_valid_r <= d_done && dhead_r.free_wdb;
    end
  end

  always_ff @(posedge i_clk) begin
    wdb_free_idx_r <= dhead_r.wdb;
  end

  assign o_wdb_free_valid = wdb_free_valid_r;
  assign o_wdb_free_idx   = wdb_free_idx_r;

  // Error and last flags act through the MSHR file and the tag array.
  logic unused_flags;
  assign unused_flags = fill_r.error ^ fill_r.last ^ fill_info_r.in_fetch ^ walk_r.last
                      ^ dhead_r.read_wdb;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [WDB_ENTRIES-1:0] wdb_written_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wdb_written_r <= '0;
    end else begin
      for (int i = 0; i < WDB_ENTRIES; i++) begin
        if (i_wdb_wr_valid && i_wdb_wr.idx == WDB_W'(i)) begin
          wdb_written_r[i] <= 1'b1;
        end else if (o_wdb_free_valid && o_wdb_free_idx == WDB_W'(i)) begin
          wdb_written_r[i] <= 1'b0;
        end
      end
    end
  end

  a_cmdq_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_dcmd_valid |-> cmdq_count_r < CMDQ_CNT_W'(CMDQ_DEPTH))
  else $error("bzm_data: data command beyond the room given");
  a_dcmd_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dcmd_valid |-> !$isunknown(i_dcmd))
  else $error("bzm_data: unknown data command");
  a_fill_info :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_take |-> !$isunknown(
    {i_fill.entry, i_fill.sector, i_fill.last, i_fill_info}
  ))
  else $error("bzm_data: fill beat taken without its entry state");
  a_walk_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) walk_take |-> !$isunknown(i_walk))
  else $error("bzm_data: unknown walk op");
  a_wdb_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wdb_re |-> wdb_written_r[cmdq_head.wdb])
  else $error("bzm_data: write data buffer slot %0d read before it was written", cmdq_head.wdb);
  a_wdb_free_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wdb_free_valid |-> wdb_written_r[o_wdb_free_idx])
  else $error("bzm_data: write data buffer slot %0d freed twice", o_wdb_free_idx);
  a_pending_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fill_ahead_r <= pending && walk_ahead_r <= pending)
  else $error("bzm_data: stage order count beyond the queued commands");
  a_rsp_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(d_go && d_stage.rsp && w_go))
  else $error("bzm_data: two responses issued in one cycle");
  a_fb_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (ps2_r.fb_copy & (f_go && !f_array ? SECTORS'(1) << fill_r.sector : '0)) == '0)
  else $error("bzm_data: two writes to one fill buffer port");
  a_wbd_after_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wbd_wr_valid |-> !$isunknown(
    o_wbd_wr.idx
  ))
  else $error("bzm_data: write buffer data without an entry");

  for (genvar b = 0; b < SECTORS; b++) begin : g_bank_check
    a_one_user :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {d_go && d_banks[b], f_go && f_banks[b], w_go && w_banks[b]}
    ))
    else $error("bzm_data: bank %0d given to two steps", b);
  end
`endif

endmodule
