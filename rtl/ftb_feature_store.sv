`include "ftb_assert.svh"

module ftb_feature_store
  import ftb_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       rd_en_i,
    input  feat_addr_t rd_addr_i,
    output feat_data_t rd_data_o,
    input  logic       wr_valid_i,
    input  feat_wr_t   wr_i
);

  localparam int unsigned EntryW = 2 * FP16_W;

  for (genvar level = 0; level < NUM_LEVELS; level++) begin : g_level
    logic level_write;

    assign level_write = wr_valid_i && (wr_i.level == LEVEL_W'(level));

    for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
      logic [BANK_ADDR_W-1:0] addr;

      // writes come only while the engine is idle, so they take the port outright
      assign addr = level_write ? wr_i.index : rd_addr_i[level][bank];

      // read data leaves unregistered, the level engines take it into their own register
      ftb_ram_sp #(
          .Depth    (BANK_ENTRIES),
          .Width    (EntryW),
          .OutputReg(0)
      ) u_bank (
          .clk_i  (clk_i),
          .req_i  (rd_en_i || level_write),
          .we_i   (level_write),
          .addr_i (addr),
          .wdata_i(wr_i.data[bank*EntryW+:EntryW]),
          .rdata_o(rd_data_o[level][bank])
      );
    end
  end

  `FTB_ASSERT(no_read_during_write, !(rd_en_i && wr_valid_i))
  `FTB_ASSERT_KNOWN(rd_en_known, rd_en_i)
  `FTB_ASSERT_KNOWN(wr_valid_known, wr_valid_i)
  `FTB_ASSERT(wr_known, wr_valid_i |-> !$isunknown({wr_i.level, wr_i.index}))
  `FTB_ASSERT(rd_addr_known, rd_en_i |-> !$isunknown(rd_addr_i))

endmodule
