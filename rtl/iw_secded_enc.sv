// SECDED encoder
module iw_secded_enc #(
    parameter  int DATA_W = 64,
    localparam int PAR_W  = iw_pkg::secded_par_w(DATA_W),
    localparam int CODE_W = DATA_W + PAR_W
) (
    input  logic [DATA_W-1:0] i_data,
    output logic [CODE_W-1:0] o_code
);

  localparam int HAM_W = PAR_W - 1;

  // Begin generated cover table
  // Written by scripts/secded_table, which rewrites this block. Bit d of row i is
  // set when the Hamming position of data bit d has bit i set.
  localparam int COVER_ROWS = 8;
  localparam int COVER_BITS = 247;
  localparam logic [COVER_ROWS-1:0][COVER_BITS-1:0] COVER_TABLE = {
    247'h7fffffffffffffffffffffffffffffff000000000000000000000000000000,
    247'h7fffffffffffffff8000000000000000fffffffffffffffe00000000000000,
    247'h7fffffff800000007fffffff80000000ffffffff00000001fffffffc000000,
    247'h7fff80007fff80007fff80007fff8000ffff0000ffff0001fffe0003fff800,
    247'h7f807f807f807f807f807f807f807f80ff00ff00ff00ff01fe01fe03fc07f0,
    247'h78787878787878787878787878787878f0f0f0f0f0f0f0f1e1e1e1e3c3c78e,
    247'h66666666666666666666666666666666cccccccccccccccd9999999b33366d,
    247'h55555555555555555555555555555555aaaaaaaaaaaaaaab55555556aaad5b
  };
  // The overall parity covers the data bits whose positions have an even
  // number of bits set, because each set bit adds a Hamming bit.
  localparam logic [COVER_BITS-1:0] PARITY_COVER =
      247'h4b34b4cb34cb4b34b4cb4b34cb34b4cb69969669966969972cd2d32da65cb7;
  // End generated cover table

  // Check the width
  if (DATA_W < 2 || DATA_W > COVER_BITS) begin : g_width_check
    $error("iw_secded_enc needs DATA_W of 2 to %0d, not %0d", COVER_BITS, DATA_W);
  end

  logic [HAM_W-1:0] hamming;
  logic parity;

  // Compute Hamming bits
  always_comb begin
    for (int i = 0; i < HAM_W; i++) begin
      hamming[i] = ^(i_data & COVER_TABLE[i][DATA_W-1:0]);
    end
  end

  // Compute overall parity from the data alone, so it does not wait for the Hamming bits
  assign parity = ^(i_data & PARITY_COVER[DATA_W-1:0]);

  assign o_code = {parity, hamming, i_data};

endmodule
