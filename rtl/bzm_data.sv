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

  // FILL STAGE
  logic fill_keep;
  logic fill_valid;
  fill_beat_t fill_beat;
  fill_info_t fill_info;
  logic [PEND_W-1:0] fill_ahead;
  logic [SECTOR_BYTES-1:0] fill_kept;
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
  logic [SECTORS-1:0][SECTOR_BITS-1:0] bank_rdata;

  // ISSUE PIPELINE
  stage_t issue_stage;
  stage_t ps1_r;
  stage_t ps2_r;
  logic [SECTOR_BITS-1:0] ps1_wbd_data_r;
  logic [SECTOR_BITS-1:0] ps2_wbd_data_r;

  // OUTPUTS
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

  // FILL STAGE
  bzm_data_fill #(
    .PEND_W(PEND_W)
  ) u_fill (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_merge_valid   (i_dcmd_valid && i_dcmd.kind == DCMD_WRITE && i_dcmd.wt),
    .i_merge_entry   (i_dcmd.entry),
    .i_merge_half    (i_dcmd.half),
    .i_merge_mask    (i_dcmd.mask),
    .i_handover_valid(i_dcmd_valid && i_dcmd.kind == DCMD_NA_COPY && i_dcmd.wt_handover),
    .i_handover_from (i_dcmd.entry),
    .i_handover_to   (i_dcmd.wt_heir),
    .i_fill_valid    (i_fill_valid),
    .i_fill          (i_fill),
    .o_fill_ready    (o_fill_ready),
    .i_fill_info     (i_fill_info),
    .i_pending_nxt   (pending_nxt),
    .i_head_done     (d_done),
    .i_issue         (f_go),
    .o_keep          (fill_keep),
    .o_valid         (fill_valid),
    .o_beat          (fill_beat),
    .o_info          (fill_info),
    .o_ahead         (fill_ahead),
    .o_array         (f_array),
    .o_rmw           (f_rmw),
    .o_banks         (f_banks),
    .o_kept_bytes    (fill_kept)
  );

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
  assign probe[PROBE_F] = {fill_info.set, fill_info.way};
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
  // still queued behind the head stops the fill and walk stages. Every kept beat
  // writes the fill buffer, also when it writes the array. A copy into the fill
  // buffer lands two cycles after issue, so fill buffer beats and reads wait for
  // copies in flight.
  assign d_ok = dhead_valid_r && (d_banks & ~ready_d) == '0 && (!d_stage.rsp || rsp_credit);

  assign f_ok = fill_valid
             && (fill_ahead == '0 || (fill_ahead == PEND_W'(1) && dhead_valid_r))
             && (!f_array || ready_f[fill_beat.sector])
             && ps1_r.fb_copy == '0 && ps2_r.fb_copy == '0;

  assign w_ok = walk_valid_r
             && (walk_ahead_r == '0 || (walk_ahead_r == PEND_W'(1) && dhead_valid_r))
             && rsp_credit
             && (w_banks & ~ready_w) == '0
             && !(w_fb && (ps1_r.fb_copy != '0 || ps2_r.fb_copy != '0));

  assign conflict_df = (d_banks & f_banks) != '0 || d_stage.fb_copy != '0;
  assign conflict_dw = (d_banks & w_banks) != '0 || d_stage.rsp || (d_stage.fb_copy != '0 && w_fb);
  assign conflict_fw = (f_banks & w_banks) != '0
                    || (w_fb && fill_beat.entry == walk_r.entry
                        && fill_beat.sector[1] == walk_r.target.half);

  assign older_fd = fill_valid && dhead_valid_r && fill_ahead == '0;
  assign older_df = fill_valid && dhead_valid_r && fill_ahead != '0;
  assign older_wd = walk_valid_r && dhead_valid_r && walk_ahead_r == '0;
  assign older_dw = walk_valid_r && dhead_valid_r && walk_ahead_r != '0;
  assign older_fw = fill_valid && walk_valid_r && fill_older_r;
  assign older_wf = fill_valid && walk_valid_r && !fill_older_r;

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
      want_f       = fill_valid && f_banks[b];
      want_w       = walk_valid_r && w_banks[b];
      pick_f       = want_f && !(want_d && older_df) && !(want_w && older_wf);
      pick_w       = want_w && !(want_d && older_dw) && !(want_f && older_fw);
      acc_valid[b] = (d_go && d_banks[b]) || (f_go && f_banks[b]) || (w_go && w_banks[b]);
      acc_write[b] = pick_f ? !f_rmw : (!pick_w && d_write[b]);
      acc_rmw[b]   = pick_f ? f_rmw : (!pick_w && d_rmw[b]);
      acc_set[b]   = pick_f ? fill_info.set : (pick_w ? walk_r.set : dhead_r.set);
      acc_way[b]   = pick_f ? fill_info.way : (pick_w ? walk_r.way : dhead_r.way);
      acc_wdata[b] = pick_f ? fill_beat.data : wdb_data[b%PARTS];
      acc_take[b]  = pick_f ? ~fill_kept : wdb_mask[b%PARTS];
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
      issue_stage.rsp  = !walk_r.quiet;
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

  // FILL BUFFER AND RESPONSES
  bzm_data_out #(
    .RSPQ_DEPTH(RSPQ_DEPTH)
  ) u_out (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_walk_read       (walk_valid_r && w_fb),
    .i_walk_half       (walk_r.target.half),
    .i_walk_entry      (walk_r.entry),
    .i_fill_write      (f_go),
    .i_fill_kept       (fill_kept),
    .i_fill_sector     (fill_beat.sector),
    .i_fill_entry      (fill_beat.entry),
    .i_fill_data       (fill_beat.data),
    .i_copy            (ps2_r.fb_copy),
    .i_copy_entry      (ps2_r.fb_entry),
    .i_bank_rdata      (bank_rdata),
    .i_fb_catch        (ps1_r.rsp && ps1_r.src == SRC_FB),
    .i_fb_catch_half   (ps1_r.half),
    .i_push_valid      (ps2_r.rsp),
    .i_push_head       (ps2_r.head),
    .i_push_banks      (ps2_r.src == SRC_BANKS),
    .i_push_fb         (ps2_r.src == SRC_FB),
    .i_push_half       (ps2_r.half),
    .i_wbd_valid       (ps2_r.wbd),
    .i_wbd_victim      (ps2_r.wbd_victim),
    .i_wbd_idx         (ps2_r.wbd_idx),
    .i_wbd_sector      (ps2_r.wbd_sector),
    .i_wbd_strobe      (ps2_r.wbd_strobe),
    .i_wbd_data        (ps2_wbd_data_r),
    .i_capture_valid   (ps2_r.capture),
    .i_capture_idx     (ps2_r.capture_idx),
    .o_rspq_count      (rspq_count),
    .o_wbd_wr_valid    (o_wbd_wr_valid),
    .o_wbd_wr          (o_wbd_wr),
    .o_wb_capture_valid(o_wb_capture_valid),
    .o_wb_capture_idx  (o_wb_capture_idx),
    .i_fence_rsp_valid (i_fence_rsp_valid),
    .i_fence_rsp       (i_fence_rsp),
    .o_fence_rsp_ready (o_fence_rsp_ready),
    .o_rsp_valid       (o_rsp_valid),
    .i_rsp_ready       (i_rsp_ready),
    .o_rsp_op          (o_rsp_op),
    .o_rsp_id          (o_rsp_id),
    .o_rsp_tag         (o_rsp_tag),
    .o_rsp_data        (o_rsp_data),
    .o_rsp_error       (o_rsp_error)
  );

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
  assign unused_flags = fill_beat.error ^ fill_beat.last ^ fill_info.allocating ^ fill_info.in_fetch
                      ^ fill_info.superseded ^ walk_r.last ^ dhead_r.read_wdb;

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
    fill_ahead <= pending && walk_ahead_r <= pending)
  else $error("bzm_data: stage order count beyond the queued commands");
  a_quiet_walk_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    walk_valid_r && walk_r.quiet |-> walk_r.target.is_write && w_banks == '0)
  else $error("bzm_data: a walk without an answer reads the array");
  a_rsp_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(d_go && d_stage.rsp && w_go))
  else $error("bzm_data: two responses issued in one cycle");
  a_fb_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (ps2_r.fb_copy & (f_go && !f_array ? SECTORS'(1) << fill_beat.sector : '0)) == '0)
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
