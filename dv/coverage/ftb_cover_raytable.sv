module ftb_cover_raytable
  import ftb_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic              acc_rd_valid_i,
    input logic [SLOT_W-1:0] acc_rd_slot_i,
    input logic              acc_wr_valid_i,
    input logic [SLOT_W-1:0] acc_wr_slot_i
);

  // compositor pick-up against the hand-back write of its slot
  event_pickup_same_cycle_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      acc_rd_valid_i && acc_wr_valid_i && acc_rd_slot_i == acc_wr_slot_i);
  event_pickup_after_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni) acc_rd_valid_i && $past(
      acc_wr_valid_i
  ) && acc_rd_slot_i == $past(
      acc_wr_slot_i
  ));

endmodule

// bound to the ray table, so the unit testbench measures these points as well as the top
bind ftb_raytable ftb_cover_raytable u_cover (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .acc_rd_valid_i(acc_rd_valid_i),
    .acc_rd_slot_i(acc_rd_slot_i),
    .acc_wr_valid_i(acc_wr_valid_i),
    .acc_wr_slot_i(acc_wr_i.slot)
);
