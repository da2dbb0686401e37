// Reference checks of the fence engine, for the unit simulation.
bind bzm_scope bzm_scope_check #(
  .MODEL_REQUESTERS(REQUESTER_COUNT)
) u_check (
  .i_clk             (i_clk),
  .i_rst_n           (i_rst_n),
  .i_wr_accept_valid (i_wr_accept_valid),
  .i_wr_accept_id    (i_wr_accept_id),
  .o_colours         (o_colours),
  .i_wr_done_t2_valid(i_wr_done_t2_valid),
  .i_wr_done_t2      (i_wr_done_t2),
  .i_wr_done_b_valid (i_wr_done_b_valid),
  .i_wr_done_b       (i_wr_done_b),
  .i_t2_fence_valid  (i_t2_fence_valid),
  .i_t2_fence        (i_t2_fence),
  .i_alloc_valid     (i_alloc_valid),
  .i_alloc_scope     (i_alloc_scope),
  .i_fill_done_valid (i_fill_done_valid),
  .i_fill_done       (i_fill_done),
  .o_mark            (o_mark),
  .o_rsp_valid       (o_rsp_valid),
  .o_rsp             (o_rsp),
  .i_rsp_ready       (i_rsp_ready),
  .take_slot         (take_slot),
  .take_ack          (take_ack),
  .free_slot         (free_slot),
  .send_queue        (send_queue),
  .send_slot         (send_slot)
);
