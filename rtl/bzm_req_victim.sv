// Victim way choice by tree-PLRU over the unpinned ways, invalid ways first.
module bzm_req_victim
  import bzm_pkg::*;
(
    input  logic              i_clk,         // assertions only
    input  logic              i_rst_n,
    input  logic              i_check,
    input  logic [PLRU_W-1:0] i_plru,
    input  logic [  WAYS-1:0] i_line_valid,
    input  logic [  WAYS-1:0] i_pinned,
    output logic              o_found,
    output logic [  WAYS-1:0] o_onehot,
    input  logic [ WAY_W-1:0] i_touch_way,
    output logic [PLRU_W-1:0] o_touched
);

  // PLRU HELPERS
  // Node n has children 2n+1 and 2n+2, and a set bit sends the victim search right.
  function automatic logic [PLRU_W-1:0] plru_touch(input logic [PLRU_W-1:0] bits,
                                                   input logic [WAY_W-1:0] way);
    logic [PLRU_W-1:0] result;
    logic [ WAY_W-1:0] node;
    result = bits;
    node   = '0;
    for (int level = 0; level < WAY_W; level++) begin
      result[node] = !way[WAY_W-1-level];
      node         = WAY_W'(2 * node + 1 + WAY_W'(way[WAY_W-1-level]));
    end
    return result;
  endfunction

  // The tree is walked towards the PLRU side unless that side holds no candidate.
  function automatic logic [WAYS-1:0] plru_victim(input logic [PLRU_W-1:0] bits,
                                                  input logic [WAYS-1:0] cand);
    logic [PLRU_W-1:0] go_right;
    logic [  WAYS-1:0] result;
    for (int level = 0; level < WAY_W; level++) begin
      for (int index = 0; index < (1 << level); index++) begin
        logic [WAY_W-1:0] node;
        int               span;
        logic             left_any;
        logic             right_any;
        node      = WAY_W'((1 << level) - 1 + index);
        span      = WAYS >> level;
        left_any  = 1'b0;
        right_any = 1'b0;
        for (int w = 0; w < WAYS; w++) begin
          if (w >= index * span && w < index * span + (span >> 1)) begin
            left_any |= cand[w];
          end
          if (w >= index * span + (span >> 1) && w < (index + 1) * span) begin
            right_any |= cand[w];
          end
        end
        go_right[node] = bits[node] ? right_any : !left_any;
      end
    end
    for (int w = 0; w < WAYS; w++) begin
      result[w] = |cand;
      for (int level = 0; level < WAY_W; level++) begin
        if (go_right[(1<<level)-1+(w>>(WAY_W-level))] != w[WAY_W-1-level]) begin
          result[w] = 1'b0;
        end
      end
    end
    return result;
  endfunction

  logic [WAYS-1:0] unpinned;
  logic [WAYS-1:0] cand;

  assign unpinned  = ~i_pinned;
  assign cand      = |(unpinned & ~i_line_valid) ? unpinned & ~i_line_valid : unpinned;
  assign o_found   = |unpinned;
  assign o_onehot  = plru_victim(i_plru, cand);
  assign o_touched = plru_touch(i_plru, i_touch_way);

  // ASSERTIONS
`ifndef SYNTHESIS
  a_victim_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_check && o_found |-> $onehot(
      o_onehot
  ) && (o_onehot & ~cand) == '0)
  else $error("bzm_req_victim: victim choice not one candidate way");
  a_victim_prefers_invalid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_check && |(~i_pinned & ~i_line_valid) |-> (o_onehot & i_line_valid) == '0)
  else $error("bzm_req_victim: valid way chosen while an unpinned invalid way exists");
`endif

endmodule
