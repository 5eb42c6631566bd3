// SECDED decoder
module iw_secded_dec #(
    parameter  int DATA_W = 64,
    localparam int PAR_W  = iw_pkg::secded_par_w(DATA_W),
    localparam int CODE_W = DATA_W + PAR_W
) (
    input  logic [CODE_W-1:0] i_code,
    output logic [DATA_W-1:0] o_data,
    output logic              o_single,
    output logic              o_double,
    output logic [ PAR_W-1:0] o_syndrome
);

  localparam int HAM_W = PAR_W - 1;
  localparam int POSITIONS = DATA_W + HAM_W;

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
  // End generated cover table

  // Check the width
  if (DATA_W < 2 || DATA_W > COVER_BITS) begin : g_width_check
    $error("iw_secded_dec needs DATA_W of 2 to %0d, not %0d", COVER_BITS, DATA_W);
  end

  logic [DATA_W-1:0] data;
  logic [HAM_W-1:0] hamming;
  logic [HAM_W-1:0] syndrome;
  logic parity_error;
  logic [POSITIONS:0] position_hit;
  logic in_range;
  logic [DATA_W-1:0] data_hit;

  assign data    = i_code[DATA_W-1:0];
  assign hamming = i_code[DATA_W+:HAM_W];

  // Compute the syndrome
  always_comb begin
    for (int i = 0; i < HAM_W; i++) begin
      syndrome[i] = hamming[i] ^ (^(data & COVER_TABLE[i][DATA_W-1:0]));
    end
  end

  assign parity_error = ^i_code;

  // Decode the syndrome to a code position
  // A syndrome past the last position decodes to no bit.
  assign position_hit = (POSITIONS + 1)'(1) << syndrome;
  assign in_range = |position_hit;

  // Classify the error
  // An odd error count whose syndrome names no bit is past correction, so it is flagged double.
  assign o_single = parity_error & in_range;
  assign o_double = parity_error ? !in_range : (syndrome != '0);
  assign o_syndrome = {parity_error, syndrome};

  // Gather the data positions
  // Data bits fill the positions between consecutive powers of two, so each run is one slice.
  for (genvar k = 1; k < HAM_W; k++) begin : g_run
    localparam int FIRST = 2 ** k - k - 1;
    localparam int FULL_LAST = 2 ** (k + 1) - k - 3;
    localparam int LAST = (FULL_LAST < DATA_W) ? FULL_LAST : DATA_W - 1;
    assign data_hit[LAST:FIRST] = position_hit[2**k+1+LAST-FIRST:2**k+1];
  end

  // Correct a single data bit
  assign o_data = data ^ (data_hit & {DATA_W{parity_error}});

  // Output checks
  always_comb begin
    a_flags_exclusive :
    assert final ($isunknown(i_code) || !(o_single && o_double))
    else $error("single and double error flags together");

    a_one_bit_corrected :
    assert final ($isunknown(i_code) || (o_data == data) || (o_single && $onehot(o_data ^ data)))
    else $error("data changed without a single error");
  end

endmodule
