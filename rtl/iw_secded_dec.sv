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
  localparam int SYNDROMES = 2 ** HAM_W;

  // Give each data bit its Hamming position
  // Data bits take the positions from 1 upward that are not powers of two.
  function automatic logic [DATA_W-1:0][HAM_W-1:0] data_positions();
    logic [DATA_W-1:0][HAM_W-1:0] positions;
    int d;
    positions = '0;
    d = 0;
    for (int position = 1; position <= POSITIONS; position++) begin
      if ((position & (position - 1)) != 0) begin
        positions[d] = HAM_W'(position);
        d++;
      end
    end
    return positions;
  endfunction

  // Mark the data bits that each Hamming bit covers
  function automatic logic [HAM_W-1:0][DATA_W-1:0] cover_masks();
    logic [DATA_W-1:0][ HAM_W-1:0] positions;
    logic [ HAM_W-1:0][DATA_W-1:0] masks;
    positions = data_positions();
    for (int i = 0; i < HAM_W; i++) begin
      for (int d = 0; d < DATA_W; d++) begin
        masks[i][d] = positions[d][i];
      end
    end
    return masks;
  endfunction

  // Mark the syndromes that name a bit of the code
  function automatic logic [SYNDROMES-1:0] valid_syndromes();
    logic [SYNDROMES-1:0] valid;
    for (int s = 0; s < SYNDROMES; s++) begin
      valid[s] = (s <= POSITIONS);
    end
    return valid;
  endfunction

  localparam logic [DATA_W-1:0][HAM_W-1:0] POSITION = data_positions();
  localparam logic [HAM_W-1:0][DATA_W-1:0] COVER = cover_masks();
  localparam logic [SYNDROMES-1:0] VALID_SYNDROME = valid_syndromes();

  // Check the width
  if (DATA_W < 2) begin : g_width_check
    $error("iw_secded_dec needs DATA_W of 2 or more, not %0d", DATA_W);
  end

  logic [DATA_W-1:0] data;
  logic [HAM_W-1:0] hamming;
  logic [HAM_W-1:0] syndrome;
  logic parity_error;
  logic in_range;

  assign data    = i_code[DATA_W-1:0];
  assign hamming = i_code[DATA_W+:HAM_W];

  // Compute the syndrome
  always_comb begin
    for (int i = 0; i < HAM_W; i++) begin
      syndrome[i] = hamming[i] ^ (^(data & COVER[i]));
    end
  end

  assign parity_error = ^i_code;
  assign in_range = VALID_SYNDROME[syndrome];

  // Classify the error
  // An odd error count whose syndrome names no bit is past correction, so it is flagged double.
  assign o_single = parity_error & in_range;
  assign o_double = parity_error ? !in_range : (syndrome != '0);
  assign o_syndrome = {parity_error, syndrome};

  // Correct a single data bit
  always_comb begin
    for (int d = 0; d < DATA_W; d++) begin
      o_data[d] = data[d] ^ (parity_error && (syndrome == POSITION[d]));
    end
  end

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
