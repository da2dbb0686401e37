// Free list of target table slots, with two staged slots ahead of the store.
module bzm_mshr_slots
  import bzm_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_take,
    output logic [    TARGET_W-1:0] o_slot,
    output logic [TARGET_CNT_W-1:0] o_free_count,
    input  logic                    i_give,
    input  logic [    TARGET_W-1:0] i_give_slot
);

  localparam int unsigned STAGES = 2;

  // STATE
  logic [      STAGES-1:0] staged_valid_r;
  logic [    TARGET_W-1:0] staged_r                                                      [STAGES];
  logic                    arriving_r;  // a store read returns this cycle
  logic [TARGET_CNT_W-1:0] fresh_r;  // next slot never handed out, TARGETS once all were
  logic [TARGET_CNT_W-1:0] write_ptr_r;
  logic [TARGET_CNT_W-1:0] read_ptr_r;
  logic [TARGET_CNT_W-1:0] free_count_r;
  logic [TARGET_CNT_W-1:0] count_less_r;  // free_count_r - 1
  logic [TARGET_CNT_W-1:0] count_more_r;  // free_count_r + 1

  // STORE
  logic                    store_re;
  logic [    TARGET_W-1:0] store_rdata;
  logic                    store_we;

  bzm_ram_1r1w #(
      .DEPTH(TARGETS),
      .WIDTH(TARGET_W)
  ) u_store (
      .i_clk  (i_clk),
      .i_re   (store_re),
      .i_raddr(read_ptr_r[TARGET_W-1:0]),
      .o_rdata(store_rdata),
      .i_we   (store_we),
      .i_waddr(write_ptr_r[TARGET_W-1:0]),
      .i_wdata(i_give_slot),
      .i_wmask({TARGET_W{1'b1}})
  );

  // TAKE
  // Slots never handed out come from a counter, so the store needs no reset walk.
  logic                fresh_left;
  logic                store_backlog;
  logic [         2:0] candidate;
  logic [TARGET_W-1:0] candidate_slot[3];
  logic [         2:0] taken;

  assign fresh_left        = fresh_r < TARGET_CNT_W'(TARGETS);
  assign store_backlog     = write_ptr_r != read_ptr_r;
  assign candidate         = {arriving_r, staged_valid_r[1], staged_valid_r[0]};
  assign candidate_slot[0] = staged_r[0];
  assign candidate_slot[1] = staged_r[1];
  assign candidate_slot[2] = store_rdata;

  always_comb begin
    o_slot = fresh_r[TARGET_W-1:0];
    taken  = '0;
    if (candidate[0]) begin
      o_slot   = candidate_slot[0];
      taken[0] = i_take;
    end else if (candidate[1]) begin
      o_slot   = candidate_slot[1];
      taken[1] = i_take;
    end else if (candidate[2]) begin
      o_slot   = candidate_slot[2];
      taken[2] = i_take;
    end
  end

  // STAGING
  // At most two slots are staged or arriving, so a read is issued only when at most one stays.
  logic [         2:0] remaining;
  logic [  STAGES-1:0] staged_valid_nxt;
  logic [TARGET_W-1:0] staged_nxt       [STAGES];
  logic                push;

  logic [         1:0] remaining_count;
  logic [TARGET_W-1:0] first_slot;
  logic [TARGET_W-1:0] second_slot;

  assign remaining = candidate & ~taken;
  assign remaining_count = 2'($countones(remaining));
  assign first_slot      = remaining[0] ? candidate_slot[0]
                         : remaining[1] ? candidate_slot[1] : candidate_slot[2];
  assign second_slot = (remaining[0] && remaining[1]) ? candidate_slot[1] : candidate_slot[2];

  always_comb begin
    staged_valid_nxt = '0;
    staged_nxt[0]    = first_slot;
    staged_nxt[1]    = second_slot;
    push             = 1'b0;
    case (remaining_count)
      2'd0: begin
        staged_valid_nxt[0] = i_give;
        staged_nxt[0]       = i_give_slot;
      end
      2'd1: begin
        staged_valid_nxt = {i_give, 1'b1};
        staged_nxt[1]    = i_give_slot;
      end
      default: begin
        staged_valid_nxt = 2'b11;
        push             = i_give;
      end
    endcase
    store_re = store_backlog && !staged_valid_nxt[1];
  end

  assign store_we = push;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      staged_valid_r <= '0;
      staged_r[0]    <= '0;
      staged_r[1]    <= '0;
      arriving_r     <= 1'b0;
      fresh_r        <= '0;
      write_ptr_r    <= '0;
      read_ptr_r     <= '0;
      free_count_r   <= TARGET_CNT_W'(TARGETS);
      count_less_r   <= TARGET_CNT_W'(TARGETS - 1);
      count_more_r   <= TARGET_CNT_W'(TARGETS + 1);
    end else begin
      staged_valid_r <= staged_valid_nxt;
      staged_r[0]    <= staged_nxt[0];
      staged_r[1]    <= staged_nxt[1];
      arriving_r     <= store_re;
      if (i_take && candidate == '0) begin
        fresh_r <= fresh_r + 1'b1;
      end
      if (push) begin
        write_ptr_r <= write_ptr_r + 1'b1;
      end
      if (store_re) begin
        read_ptr_r <= read_ptr_r + 1'b1;
      end
      // The take decision comes late, so the next counts wait in registers and the
      // take only selects. Counts formed from free_count_r in the same cycle were
      // merged by synthesis into one adder behind the take.
      if (i_take && !i_give) begin
        free_count_r <= count_less_r;
        count_less_r <= count_less_r - 1'b1;
        count_more_r <= free_count_r;
      end else if (i_give && !i_take) begin
        free_count_r <= count_more_r;
        count_less_r <= free_count_r;
        count_more_r <= count_more_r + 1'b1;
      end
    end
  end

  assign o_free_count = free_count_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_take_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_take |-> (candidate != '0 || fresh_left))
  else $error("bzm_mshr_slots: take with no slot at hand");
  a_count_reachable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    free_count_r != '0 |-> (candidate != '0 || fresh_left))
  else $error("bzm_mshr_slots: free slots counted but none at hand");
  a_give_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_give |-> free_count_r < TARGET_CNT_W'(TARGETS))
  else $error("bzm_mshr_slots: more slots given back than exist");
  a_count_forms :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    count_less_r == free_count_r - 1'b1 && count_more_r == free_count_r + 1'b1)
  else $error("bzm_mshr_slots: staged counts out of step with the free count");
  a_staged_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(candidate) <= STAGES)
  else $error("bzm_mshr_slots: more than two slots staged");
`endif

endmodule
