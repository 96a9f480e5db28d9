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

  logic [NUM_LEVELS-1:0] level_writes;

  for (genvar level = 0; level < NUM_LEVELS; level++) begin : g_level
    logic level_hit;
    logic write_q;
    logic [BANK_ADDR_W-1:0] write_index_q;
    logic [AXI_DATA_W-1:0] write_data_q;

    assign level_hit = wr_valid_i && (wr_i.level == LEVEL_W'(level));

    // Each level loads its own copy of the write only for its own beats, so that no register
    // drives the write data of all 128 banks across the macro array. Copies loaded on every
    // beat would be identical, and synthesis merges them back into one.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        write_q <= 1'b0;
      end else begin
        write_q <= level_hit;
      end
    end

    always_ff @(posedge clk_i) begin
      if (level_hit) begin
        write_index_q <= wr_i.index;
        write_data_q  <= wr_i.data;
      end
    end

    assign level_writes[level] = write_q;

    for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
      logic [BANK_ADDR_W-1:0] addr;

      // writes come only while the engine is idle, so they take the port outright
      assign addr = write_q ? write_index_q : rd_addr_i[level][bank];

      // read data leaves unregistered, the level engines take it into their own register
      ftb_ram_sp #(
          .Depth    (BANK_ENTRIES),
          .Width    (EntryW),
          .OutputReg(0)
      ) u_bank (
          .clk_i  (clk_i),
          .req_i  (rd_en_i || write_q),
          .we_i   (write_q),
          .addr_i (addr),
          .wdata_i(write_data_q[bank*EntryW+:EntryW]),
          .rdata_o(rd_data_o[level][bank])
      );
    end
  end

  // The loader counts the cycle a write waits in the level copies and reports a load done only
  // after its last write has landed, so a frame started after the load never meets a write
  // still held here.
  `FTB_ASSERT(no_read_during_write, !(rd_en_i && (wr_valid_i || (|level_writes))))
  `FTB_ASSERT_KNOWN(rd_en_known, rd_en_i)
  `FTB_ASSERT_KNOWN(wr_valid_known, wr_valid_i)
  `FTB_ASSERT(wr_known, wr_valid_i |-> !$isunknown({wr_i.level, wr_i.index}))
  `FTB_ASSERT(rd_addr_known, rd_en_i |-> !$isunknown(rd_addr_i))
  `FTB_ASSERT(one_level_written, $onehot0(level_writes))

endmodule
