// Reference checks of the MSHR queues and the target slot list, for the unit simulation.
bind bzm_mshr_fifo bzm_mshr_fifo_check #(
  .DEPTH(DEPTH),
  .WIDTH(WIDTH)
) u_check (
  .i_clk  (i_clk),
  .i_rst_n(i_rst_n),
  .i_write(i_write),
  .i_push (i_push),
  .i_data (i_data),
  .i_pop  (i_pop),
  .o_valid(o_valid),
  .o_data (o_data)
);

bind bzm_mshr_slots bzm_mshr_slots_check u_check (
  .i_clk       (i_clk),
  .i_rst_n     (i_rst_n),
  .i_take      (i_take),
  .o_slot      (o_slot),
  .o_free_count(o_free_count),
  .i_give      (i_give),
  .i_give_slot (i_give_slot)
);
