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
  localparam int POSITIONS = DATA_W + HAM_W;

  // Mark the data bits that each Hamming bit covers
  // Data bits take the Hamming positions from 1 upward that are not powers of two.
  function automatic logic [HAM_W-1:0][DATA_W-1:0] cover_masks();
    logic [HAM_W-1:0][DATA_W-1:0] masks;
    int d;
    masks = '0;
    d = 0;
    for (int position = 1; position <= POSITIONS; position++) begin
      if ((position & (position - 1)) != 0) begin
        for (int i = 0; i < HAM_W; i++) begin
          masks[i][d] = position[i];
        end
        d++;
      end
    end
    return masks;
  endfunction

  localparam logic [HAM_W-1:0][DATA_W-1:0] COVER = cover_masks();

  // Check the width
  if (DATA_W < 2) begin : g_width_check
    $error("iw_secded_enc needs DATA_W of 2 or more, not %0d", DATA_W);
  end

  logic [HAM_W-1:0] hamming;
  logic parity;

  // Compute Hamming bits
  always_comb begin
    for (int i = 0; i < HAM_W; i++) begin
      hamming[i] = ^(i_data & COVER[i]);
    end
  end

  // Add overall parity
  assign parity = ^{hamming, i_data};

  assign o_code = {parity, hamming, i_data};

endmodule
