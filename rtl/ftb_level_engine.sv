`include "ftb_assert.svh"

module ftb_level_engine
  import ftb_pkg::*;
#(
    localparam int unsigned NumStages = 27
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  level_cfg_t                                  cfg_i,
    input  logic       [          2:0][     HASH_W-1:0] hash_k_i,
    input  logic       [  NumStages:0]                  stage_valid_i,
    input  logic       [          2:0][      FIX_W-1:0] pos_i,
    output logic       [NUM_BANKS-1:0][BANK_ADDR_W-1:0] rd_addr_o,
    input  logic       [NUM_BANKS-1:0][   2*FP16_W-1:0] rd_data_i,
    output logic       [          1:0][     FP16_W-1:0] feat_o
);

  localparam int unsigned NumAxes = 3;
  localparam int unsigned NumCorners = 8;
  localparam int unsigned FracW = 16;
  localparam int unsigned CellW = RES_W;
  localparam int unsigned HalfW = HASH_W;
  localparam int unsigned ScaledW = FIX_W + RES_W - 8;
  localparam int unsigned DenseMax = 23;
  localparam int unsigned SideW = 4;
  localparam int unsigned PlaneW = 2 * SideW;
  localparam int unsigned ProductW = FIX_W + RES_W;
  localparam int unsigned PieceW = 6;
  localparam int unsigned PosPieces = FIX_W / PieceW;
  localparam int unsigned ScalePieces = RES_W / PieceW;
  localparam int unsigned PartialW = 2 * PieceW;
  localparam int unsigned HalfPieces = PosPieces / 2;
  localparam int unsigned PosHalfW = HalfPieces * PieceW;

  // stage numbers, a register of stage n holds the sample in cycle n after the input handshake;
  // every FP16 multiply and add takes three stages
  localparam int unsigned StPartialLow = 2;
  localparam int unsigned StPartialHigh = 3;
  localparam int unsigned StScaled = 4;
  localparam int unsigned StHalf = 5;
  localparam int unsigned StWeight = 6;
  localparam int unsigned StAddr = 6;
  localparam int unsigned StPair = 9;
  localparam int unsigned StRead = 9;
  localparam int unsigned StData = 11;
  localparam int unsigned StCornerWeight = 12;
  localparam int unsigned StEntry = 12;
  localparam int unsigned StProduct = 15;
  localparam int unsigned StSumPair = 18;
  localparam int unsigned StSumQuad = 21;
  localparam int unsigned StSum = 24;
  localparam int unsigned StFeature = 27;
  localparam int ScaleOffset = -8;

  // level constants trail cfg_i by a cycle, which is safe because cfg_i only changes between frames
  logic [RES_W-1:0] scale_q;
  logic dense_q;
  logic [SideW-1:0] side_q;
  logic [PlaneW-1:0] plane_q;
  logic int8_q;
  logic [SCALE_W-1:0] level_scale_q;
  logic [RES_W-1:0] scale;
  logic [SideW-1:0] side;

  assign scale = (cfg_i.res == '0) ? RES_W'(1) : cfg_i.res;
  assign side  = SideW'((scale + RES_W'(2)) >> 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scale_q       <= RES_W'(1);
      dense_q       <= 1'b0;
      side_q        <= '0;
      plane_q       <= '0;
      int8_q        <= 1'b0;
      level_scale_q <= LEVEL_SCALE_RESET;
    end else begin
      scale_q       <= scale;
      dense_q       <= cfg_i.dense && (scale <= RES_W'(DenseMax));
      side_q        <= side;
      plane_q       <= PlaneW'(side) * PlaneW'(side);
      int8_q        <= cfg_i.int8;
      level_scale_q <= cfg_i.scale;
    end
  end

  // each engine takes its own copy of the position at the input handshake, so that the
  // resolution multiply starts from a local register
  logic [NumAxes-1:0][FIX_W-1:0] pos_q;

  always_ff @(posedge clk_i) begin
    if (stage_valid_i[0]) begin
      pos_q <= pos_i;
    end
  end

  // scale the position from products of 6-bit pieces of the position and the resolution, those
  // of the low half of the position in one stage and of the high half in the next, then their
  // sum; every resolution bit reaches all three axes, so its partial products are kept short and
  // spread over two stages
  typedef logic [HalfPieces-1:0][ScalePieces-1:0][PartialW-1:0] partials_t;

  function automatic partials_t partials(logic [PosHalfW-1:0] pos_half,
                                         logic [RES_W-1:0] resolution);
    for (int pos_piece = 0; pos_piece < HalfPieces; pos_piece++) begin
      for (int scale_piece = 0; scale_piece < ScalePieces; scale_piece++) begin
        partials[pos_piece][scale_piece] = PartialW'(pos_half[PieceW*pos_piece+:PieceW])
            * PartialW'(resolution[PieceW*scale_piece+:PieceW]);
      end
    end
  endfunction

  partials_t [NumAxes-1:0] partial_low_q;
  partials_t [NumAxes-1:0] partial_low_held_q;
  partials_t [NumAxes-1:0] partial_high_q;
  logic [NumAxes-1:0][PosHalfW-1:0] pos_high_q;
  logic [NumAxes-1:0][ScaledW-1:0] scaled_q;

  always_ff @(posedge clk_i) begin
    if (stage_valid_i[StPartialLow-1]) begin
      for (int axis = 0; axis < NumAxes; axis++) begin
        partial_low_q[axis] <= partials(pos_q[axis][PosHalfW-1:0], scale_q);
        pos_high_q[axis] <= pos_q[axis][FIX_W-1-:PosHalfW];
      end
    end
    if (stage_valid_i[StPartialHigh-1]) begin
      for (int axis = 0; axis < NumAxes; axis++) begin
        partial_low_held_q[axis] <= partial_low_q[axis];
        partial_high_q[axis] <= partials(pos_high_q[axis], scale_q);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_valid_i[StScaled-1]) begin
      for (int axis = 0; axis < NumAxes; axis++) begin
        logic [ProductW-1:0] product;
        product = '0;
        for (int pos_piece = 0; pos_piece < HalfPieces; pos_piece++) begin
          for (int scale_piece = 0; scale_piece < ScalePieces; scale_piece++) begin
            product += ProductW'(partial_low_held_q[axis][pos_piece][scale_piece])
                << (PieceW * (pos_piece + scale_piece));
            product += ProductW'(partial_high_q[axis][pos_piece][scale_piece])
                << (PieceW * (HalfPieces + pos_piece + scale_piece));
          end
        end
        scaled_q[axis] <= ScaledW'(product >> 8);
      end
    end
  end

  // vertex halves by parity, fractions; the lower weight's fraction is subtracted here to keep
  // its carry chain out of the conversion stage
  logic [NumAxes-1:0][CellW-1:0] cell_index;
  logic [NumAxes-1:0][1:0][HalfW-1:0] half_q;
  logic [NumAxes-1:0][FracW-1:0] frac_q;
  logic [NumAxes-1:0][FracW:0] frac_lower_q;
  logic [NumAxes-1:0] parity_q;

  always_comb begin
    for (int axis = 0; axis < NumAxes; axis++) begin
      cell_index[axis] = scaled_q[axis][ScaledW-1-:CellW];
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_valid_i[StHalf-1]) begin
      for (int axis = 0; axis < NumAxes; axis++) begin
        // the even vertex is the cell when the cell is even and the cell plus one otherwise
        half_q[axis][0] <= HalfW'(((CellW + 1)'(cell_index[axis]) + (CellW + 1)'(1)) >> 1);
        half_q[axis][1] <= HalfW'(cell_index[axis] >> 1);
        frac_q[axis]    <= scaled_q[axis][FracW-1:0];
        frac_lower_q[axis] <= (FracW + 1)'(1 << FracW) - (FracW + 1)'(scaled_q[axis][FracW-1:0]);
        parity_q[axis] <= cell_index[axis][0];
      end
    end
  end

  logic dense_fits;

  always_comb begin
    dense_fits = 1'b1;
    for (int axis = 0; axis < NumAxes; axis++) begin
      for (int p = 0; p < 2; p++) begin
        dense_fits &= half_q[axis][p] <= HalfW'(DenseMax / 2);
      end
    end
  end

  // corner index products and bank addresses in one stage, since only the low HASH_W bits of
  // each product are kept; bank bit i selects the vertex parity on axis i
  logic [NumAxes-1:0][1:0][HASH_W-1:0] hashed;
  logic [NUM_BANKS-1:0][HASH_W-1:0] hash_index;
  logic [1:0][SideW-1:0] dense_x;
  logic [1:0][PlaneW-1:0] dense_y;
  logic [1:0][BANK_ADDR_W-1:0] dense_z;
  logic [NUM_BANKS-1:0][BANK_ADDR_W-1:0] rd_addr_q;
  logic [NUM_BANKS-1:0] upper_q;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      for (int axis = 0; axis < NumAxes; axis++) begin
        hashed[axis][p] = HASH_W'(half_q[axis][p] * hash_k_i[axis]);
      end
      dense_x[p] = SideW'(half_q[0][p]);
      dense_y[p] = PlaneW'(side_q) * PlaneW'(SideW'(half_q[1][p]));
      dense_z[p] = BANK_ADDR_W'(plane_q) * BANK_ADDR_W'(SideW'(half_q[2][p]));
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      hash_index[bank] = hashed[0][bank&1] ^ hashed[1][(bank>>1)&1] ^ hashed[2][(bank>>2)&1];
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_valid_i[StAddr-1]) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (dense_q) begin
          rd_addr_q[bank] <= BANK_ADDR_W'(dense_x[bank&1]) + BANK_ADDR_W'(dense_y[(bank>>1)&1])
              + dense_z[(bank>>2)&1];
        end else begin
          rd_addr_q[bank] <= hash_index[bank][BANK_ADDR_W-1:0];
        end
        // index bit 11 of a hashed INT8 level picks the upper half of the word
        upper_q[bank] <= int8_q && !dense_q && hash_index[bank][HASH_W-1];
      end
    end
  end

  // the read is placed so that the entries, once converted, meet the corner weights; the half
  // selects travel beside the addresses and on past the read to the conversion
  logic [StRead-StAddr:1][NUM_BANKS-1:0][BANK_ADDR_W-1:0] rd_addr_line_q;
  logic [StData-StAddr:1][NUM_BANKS-1:0] upper_line_q;

  always_ff @(posedge clk_i) begin
    if (stage_valid_i[StAddr]) begin
      rd_addr_line_q[1] <= rd_addr_q;
      upper_line_q[1]   <= upper_q;
    end
  end

  for (genvar stage = 2; stage <= StRead - StAddr; stage++) begin : g_addr_line
    always_ff @(posedge clk_i) begin
      if (stage_valid_i[StAddr+stage-1]) begin
        rd_addr_line_q[stage] <= rd_addr_line_q[stage-1];
      end
    end
  end

  for (genvar stage = 2; stage <= StData - StAddr; stage++) begin : g_upper_line
    always_ff @(posedge clk_i) begin
      if (stage_valid_i[StAddr+stage-1]) begin
        upper_line_q[stage] <= upper_line_q[stage-1];
      end
    end
  end

  assign rd_addr_o = rd_addr_line_q[StRead-StAddr];

  // interpolation weights, index 0 for the lower vertex
  logic [NumAxes-1:0][1:0][FP16_W-1:0] weight;
  logic [NumAxes-1:0][1:0][FP16_W-1:0] weight_q;

  for (genvar axis = 0; axis < NumAxes; axis++) begin : g_weight
    ftb_fp16_from_fixed #(
        .InWidth(FracW + 1),
        .Frac   (FracW)
    ) u_lower (
        .x_i(frac_lower_q[axis]),
        .y_o(weight[axis][0])
    );

    ftb_fp16_from_fixed #(
        .InWidth(FracW + 1),
        .Frac   (FracW)
    ) u_upper (
        .x_i((FracW + 1)'(frac_q[axis])),
        .y_o(weight[axis][1])
    );
  end

  // weights are stored in bank order, so bank b meets the weight of corner b xor parity and the
  // read data needs no select; the sum tree then adds the same pairs, swapped, as in corner order
  always_ff @(posedge clk_i) begin
    if (stage_valid_i[StWeight-1]) begin
      for (int axis = 0; axis < NumAxes; axis++) begin
        for (int vertex = 0; vertex < 2; vertex++) begin
          weight_q[axis][vertex] <= weight[axis][vertex^int'(parity_q[axis])];
        end
      end
    end
  end

  // corner weights, mul(mul(wx, wy), wz)
  logic [3:0][FP16_W-1:0] pair_weight;
  logic [3:0][FP16_W-1:0] pair_weight_q;
  logic [StPair-StWeight-1:1][1:0][FP16_W-1:0] z_delay_q;
  logic [1:0][FP16_W-1:0] z_weight_q;
  logic [1:0][FP16_W-1:0] z_weight_copy_q;
  logic [NumCorners-1:0][FP16_W-1:0] corner_weight;
  logic [NumCorners-1:0][FP16_W-1:0] corner_weight_q;

  for (genvar pair = 0; pair < 4; pair++) begin : g_pair
    ftb_fp16_mul u_mul (
        .clk_i(clk_i),
        .en_i (stage_valid_i[StWeight+:2]),
        .a_i  (weight_q[0][pair&1]),
        .b_i  (weight_q[1][(pair>>1)&1]),
        .y_o  (pair_weight[pair])
    );
  end

  always_ff @(posedge clk_i) begin
    if (stage_valid_i[StWeight]) begin
      z_delay_q[1] <= weight_q[2];
    end
    if (stage_valid_i[StPair-1]) begin
      pair_weight_q <= pair_weight;
      z_weight_q    <= z_delay_q[StPair-StWeight-1];
    end
  end

  // each z weight feeds four multipliers, so half of them take a copy loaded in every cycle;
  // without an enable the copy differs from z_weight_q between samples and synthesis keeps both
  always_ff @(posedge clk_i) begin
    z_weight_copy_q <= z_delay_q[StPair-StWeight-1];
  end

  for (genvar stage = 2; stage < StPair - StWeight; stage++) begin : g_z_delay
    always_ff @(posedge clk_i) begin
      if (stage_valid_i[StWeight+stage-1]) begin
        z_delay_q[stage] <= z_delay_q[stage-1];
      end
    end
  end

  for (genvar corner = 0; corner < NumCorners; corner++) begin : g_corner_weight
    ftb_fp16_mul u_mul (
        .clk_i(clk_i),
        .en_i (stage_valid_i[StPair+:2]),
        .a_i  (pair_weight_q[corner&3]),
        .b_i  ((corner & 2) == 0 ? z_weight_q[(corner>>2)&1] : z_weight_copy_q[(corner>>2)&1]),
        .y_o  (corner_weight[corner])
    );
  end

  always_ff @(posedge clk_i) begin
    if (stage_valid_i[StCornerWeight-1]) begin
      corner_weight_q <= corner_weight;
    end
  end

  // feature words, registered at the engine so that the bank outputs meet no logic
  logic [NUM_BANKS-1:0][2*FP16_W-1:0] rd_data_q;

  always_ff @(posedge clk_i) begin
    if (stage_valid_i[StData-1]) begin
      rd_data_q <= rd_data_i;
    end
  end

  // half select and INT8 conversion, an FP16 entry passes as read
  function automatic logic [FP16_W-1:0] int8_to_fp16(logic [7:0] q);
    logic [7:0] magnitude;
    logic [2:0] lead;
    logic [FP16_W-1:0] value;
    magnitude = q[7] ? 8'(-q) : q;
    lead = '0;
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      if (magnitude[bit_index]) begin
        lead = 3'(bit_index);
      end
    end
    value = '0;
    if (magnitude != '0) begin
      value = {q[7], 5'(5'd15 + 5'(lead)), 10'((18'(magnitude) << 10) >> lead)};
    end
    return value;
  endfunction

  logic [NUM_BANKS-1:0][2*FP16_W-1:0] entry_q;

  always_ff @(posedge clk_i) begin
    if (stage_valid_i[StEntry-1]) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        logic [FP16_W-1:0] packed_pair;
        packed_pair = upper_line_q[StData-StAddr][bank] ? rd_data_q[bank][FP16_W+:FP16_W]
            : rd_data_q[bank][FP16_W-1:0];
        if (int8_q) begin
          entry_q[bank] <= {int8_to_fp16(packed_pair[15:8]), int8_to_fp16(packed_pair[7:0])};
        end else begin
          entry_q[bank] <= rd_data_q[bank];
        end
      end
    end
  end

  // products in bank order
  logic [NumCorners-1:0][1:0][FP16_W-1:0] product;
  logic [NumCorners-1:0][1:0][FP16_W-1:0] product_q;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_product
    logic [2*FP16_W-1:0] entry;

    assign entry = entry_q[bank];

    for (genvar feature = 0; feature < 2; feature++) begin : g_feature
      ftb_fp16_mul u_mul (
          .clk_i(clk_i),
          .en_i (stage_valid_i[StEntry+:2]),
          .a_i  (corner_weight_q[bank]),
          .b_i  (entry[feature*FP16_W+:FP16_W]),
          .y_o  (product[bank][feature])
      );
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_valid_i[StProduct-1]) begin
      product_q <= product;
    end
  end

  // sum tree ((p0 + p1) + (p2 + p3)) + ((p4 + p5) + (p6 + p7))
  logic [3:0][1:0][FP16_W-1:0] sum_pair;
  logic [3:0][1:0][FP16_W-1:0] sum_pair_q;
  logic [1:0][1:0][FP16_W-1:0] sum_quad;
  logic [1:0][1:0][FP16_W-1:0] sum_quad_q;
  logic [1:0][FP16_W-1:0] total;
  logic [1:0][FP16_W-1:0] total_q;

  for (genvar feature = 0; feature < 2; feature++) begin : g_tree
    for (genvar pair = 0; pair < 4; pair++) begin : g_pair_add
      ftb_fp16_add u_add (
          .clk_i(clk_i),
          .en_i (stage_valid_i[StProduct+:2]),
          .a_i  (product_q[2*pair][feature]),
          .b_i  (product_q[2*pair+1][feature]),
          .y_o  (sum_pair[pair][feature])
      );
    end

    for (genvar quad = 0; quad < 2; quad++) begin : g_quad_add
      ftb_fp16_add u_add (
          .clk_i(clk_i),
          .en_i (stage_valid_i[StSumPair+:2]),
          .a_i  (sum_pair_q[2*quad][feature]),
          .b_i  (sum_pair_q[2*quad+1][feature]),
          .y_o  (sum_quad[quad][feature])
      );
    end

    ftb_fp16_add u_add (
        .clk_i(clk_i),
        .en_i (stage_valid_i[StSumQuad+:2]),
        .a_i  (sum_quad_q[0][feature]),
        .b_i  (sum_quad_q[1][feature]),
        .y_o  (total[feature])
    );
  end

  always_ff @(posedge clk_i) begin
    if (stage_valid_i[StSumPair-1]) begin
      sum_pair_q <= sum_pair;
    end
    if (stage_valid_i[StSumQuad-1]) begin
      sum_quad_q <= sum_quad;
    end
    if (stage_valid_i[StSum-1]) begin
      total_q <= total;
    end
  end

  // level scale of INT8 levels, S times 2^-8 rounded once; FP16 sums take an equal delay
  logic [1:0][FP16_W-1:0] scaled_total;
  logic [StFeature-StSum-1:1][1:0][FP16_W-1:0] total_delay_q;
  logic [1:0][FP16_W-1:0] feat_q;

  for (genvar feature = 0; feature < 2; feature++) begin : g_scale
    ftb_fp16_mul #(
        .ExpOffset(ScaleOffset)
    ) u_mul (
        .clk_i(clk_i),
        .en_i (stage_valid_i[StSum+:2] & {2{int8_q}}),
        .a_i  (total_q[feature]),
        .b_i  ({1'b0, level_scale_q}),
        .y_o  (scaled_total[feature])
    );
  end

  always_ff @(posedge clk_i) begin
    if (stage_valid_i[StSum] && !int8_q) begin
      total_delay_q[1] <= total_q;
    end
  end

  for (genvar stage = 2; stage < StFeature - StSum; stage++) begin : g_total_delay
    always_ff @(posedge clk_i) begin
      if (stage_valid_i[StSum+stage-1] && !int8_q) begin
        total_delay_q[stage] <= total_delay_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_valid_i[StFeature-1]) begin
      feat_q <= int8_q ? scaled_total : total_delay_q[StFeature-StSum-1];
    end
  end

  assign feat_o = feat_q;

  `FTB_ASSERT(dense_in_range, stage_valid_i[StHalf] && dense_q |-> dense_fits)
  `FTB_ASSERT(known_feat, stage_valid_i[NumStages] |-> !$isunknown(feat_o))
  `FTB_ASSERT(known_addr, stage_valid_i[StRead] |-> !$isunknown(rd_addr_o))
  `FTB_ASSERT(known_data, stage_valid_i[StData-1] |-> !$isunknown(rd_data_i))

`ifndef FTB_NO_ASSERT
  // Each sample is tagged at the input handshake, and its format, half selects and unscaled sum
  // are kept under the tag, so that a select or scale that slips to a neighbor fails a check.
  localparam int unsigned TagW = $clog2(NumStages + 1) + 1;

  typedef struct packed {
    logic               int8;
    logic [SCALE_W-1:0] scale;
  } format_t;

  logic [TagW-1:0] next_tag_q;
  logic [NumStages:1][TagW-1:0] tag_q;
  format_t format_by_tag[1<<TagW];
  logic [NUM_BANKS-1:0] upper_by_tag[1<<TagW];
  logic [1:0][FP16_W-1:0] sum_by_tag[1<<TagW];
  logic [NUM_BANKS-1:0] upper_expected;
  logic address_int8;
  format_t sum_format;
  logic output_int8;

  assign address_int8 = format_by_tag[tag_q[StAddr-1]].int8;
  assign sum_format   = format_by_tag[tag_q[StSum]];
  assign output_int8  = format_by_tag[tag_q[NumStages]].int8;

  logic scale_matches;

  assign scale_matches = (int8_q == sum_format.int8)
      && (!int8_q || (level_scale_q == sum_format.scale));

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      logic [HASH_W-1:0] index;
      index = '0;
      for (int axis = 0; axis < NumAxes; axis++) begin
        index ^= HASH_W'(32'(half_q[axis][(bank>>axis)&1]) * 32'(hash_k_i[axis]));
      end
      upper_expected[bank] = address_int8 && !dense_q && index[HASH_W-1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_tag_q <= '0;
    end else if (stage_valid_i[0]) begin
      next_tag_q <= next_tag_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_valid_i[0]) begin
      tag_q[1] <= next_tag_q;
      format_by_tag[next_tag_q] <= '{int8: cfg_i.int8, scale: cfg_i.scale};
    end
    for (int stage = 2; stage <= NumStages; stage++) begin
      if (stage_valid_i[stage-1]) begin
        tag_q[stage] <= tag_q[stage-1];
      end
    end
    if (stage_valid_i[StAddr-1]) begin
      upper_by_tag[tag_q[StAddr-1]] <= upper_expected;
    end
    if (stage_valid_i[StSum]) begin
      sum_by_tag[tag_q[StSum]] <= total_q;
    end
  end

  `FTB_ASSERT(upper_with_sample,
              stage_valid_i[StData] |-> upper_line_q[StData-StAddr] == upper_by_tag[tag_q[StData]])
  `FTB_ASSERT(format_with_sample, stage_valid_i[StAddr-1] |-> int8_q == address_int8)
  `FTB_ASSERT(scale_with_sample, stage_valid_i[StSum] |-> scale_matches)
  `FTB_ASSERT(fp16_unscaled,
              stage_valid_i[NumStages] && !output_int8 |-> feat_o == sum_by_tag[tag_q[NumStages]])
`endif

endmodule
