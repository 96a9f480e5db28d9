`include "ftb_assert.svh"

module ftb_exp2
  import ftb_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [     21:0] x_i,
    output logic [FIX_W-1:0] a_o
);

  localparam int unsigned Segments = 64;
  localparam int unsigned FracW = 10;
  localparam int unsigned ShiftW = 6;
  localparam int unsigned DiffW = 17;
  localparam int unsigned ProdW = DiffW + FracW;

  // 2^(-k/64) in Q1.23, rounded to nearest
  localparam logic [Segments:0][FIX_W-1:0] Exp2Table = {
    24'd4194304,
    24'd4239977,
    24'd4286147,
    24'd4332820,
    24'd4380002,
    24'd4427697,
    24'd4475911,
    24'd4524651,
    24'd4573921,
    24'd4623728,
    24'd4674077,
    24'd4724974,
    24'd4776426,
    24'd4828438,
    24'd4881016,
    24'd4934167,
    24'd4987896,
    24'd5042211,
    24'd5097117,
    24'd5152621,
    24'd5208729,
    24'd5265449,
    24'd5322786,
    24'd5380747,
    24'd5439339,
    24'd5498570,
    24'd5558445,
    24'd5618973,
    24'd5680159,
    24'd5742012,
    24'd5804539,
    24'd5867746,
    24'd5931642,
    24'd5996233,
    24'd6061528,
    24'd6127533,
    24'd6194258,
    24'd6261709,
    24'd6329894,
    24'd6398822,
    24'd6468501,
    24'd6538938,
    24'd6610143,
    24'd6682122,
    24'd6754886,
    24'd6828442,
    24'd6902799,
    24'd6977965,
    24'd7053950,
    24'd7130763,
    24'd7208412,
    24'd7286906,
    24'd7366255,
    24'd7446469,
    24'd7527555,
    24'd7609525,
    24'd7692387,
    24'd7776152,
    24'd7860829,
    24'd7946428,
    24'd8032959,
    24'd8120432,
    24'd8208857,
    24'd8298246,
    24'd8388608
  };

  // drop to the next segment, a constant table so that no subtract sits before the product
  typedef logic [Segments-1:0][DiffW-1:0] diff_table_t;

  function automatic diff_table_t diff_table();
    for (int k = 0; k < Segments; k++) begin
      diff_table[k] = DiffW'(Exp2Table[k] - Exp2Table[k+1]);
    end
  endfunction

  localparam diff_table_t DiffTable = diff_table();

  logic [ShiftW-1:0] segment;
  logic [ FracW-1:0] frac;
  logic [ FIX_W-1:0] base;
  logic [ DiffW-1:0] diff;
  logic [ FIX_W-1:0] base_q;
  logic [ ProdW-1:0] prod_q;
  logic [ShiftW-1:0] shift_q;
  logic [ FIX_W-1:0] interp;
  logic [ FIX_W-1:0] a_q;

  // table lookup and slope product
  assign segment = x_i[FracW+:ShiftW];
  assign frac    = x_i[FracW-1:0];
  assign base    = Exp2Table[segment];
  assign diff    = DiffTable[segment];

  always_ff @(posedge clk_i) begin
    base_q  <= base;
    prod_q  <= diff * frac;
    shift_q <= x_i[21-:ShiftW];
  end

  // interpolate and scale by the integer part
  assign interp = base_q - FIX_W'(prod_q >> FracW);

  always_ff @(posedge clk_i) begin
    a_q <= interp >> shift_q;
  end

  assign a_o = a_q;

  `FTB_ASSERT(a_at_most_one, !$isunknown(a_o) -> a_o <= ONE_Q1_23)

endmodule
