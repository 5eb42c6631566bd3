// SECDED checks at one data width
module tb_secded_case #(
    parameter int DATA_W  = 64,
    parameter int CASE_ID = 0
) (
    input  logic            i_start,
    input  int unsigned     i_seed,
    output logic            o_done,
    output int unsigned     o_errors,
    output longint unsigned o_checks
);

  localparam int PAR_W = iw_pkg::secded_par_w(DATA_W);
  localparam int HAM_W = PAR_W - 1;
  localparam int CODE_W = DATA_W + PAR_W;
  localparam int PAIR_WORDS = 8;
  localparam int RANDOM_WORDS = 200;
  localparam int TRIPLES = 2000;

  logic [DATA_W-1:0] enc_data;
  logic [CODE_W-1:0] enc_code;
  logic [CODE_W-1:0] dec_code;
  logic [DATA_W-1:0] dec_data;
  logic dec_single;
  logic dec_double;
  logic [PAR_W-1:0] dec_syndrome;

  iw_secded_enc #(
      .DATA_W(DATA_W)
  ) encoder (
      .i_data(enc_data),
      .o_code(enc_code)
  );

  iw_secded_dec #(
      .DATA_W(DATA_W)
  ) decoder (
      .i_code    (dec_code),
      .o_data    (dec_data),
      .o_single  (dec_single),
      .o_double  (dec_double),
      .o_syndrome(dec_syndrome)
  );

  // Reference layout: interleaved Hamming word, positions 1 upward, check bits at powers of two
  function automatic bit is_power_of_two(input int position);
    return (position > 0) && ((position & (position - 1)) == 0);
  endfunction

  // Give the Hamming position of a code bit in the design's layout
  function automatic int code_position(input int k);
    int d;
    if (k >= DATA_W + HAM_W) begin
      return 0;
    end
    if (k >= DATA_W) begin
      return 1 << (k - DATA_W);
    end
    d = -1;
    for (int position = 1;; position++) begin
      if (!is_power_of_two(position)) begin
        d++;
        if (d == k) begin
          return position;
        end
      end
    end
  endfunction

  // Encode by building the interleaved word and reading it back in the design's layout
  function automatic logic [CODE_W-1:0] reference_encode(input logic [DATA_W-1:0] data);
    bit word[int];
    bit check;
    bit overall;
    logic [CODE_W-1:0] code;
    int d;
    d = 0;
    for (int position = 1; position <= DATA_W + HAM_W; position++) begin
      if (!is_power_of_two(position)) begin
        word[position] = data[d];
        d++;
      end else begin
        word[position] = 1'b0;
      end
    end
    for (int i = 0; i < HAM_W; i++) begin
      check = 1'b0;
      for (int position = 1; position <= DATA_W + HAM_W; position++) begin
        if ((position & (1 << i)) != 0) begin
          check ^= word[position];
        end
      end
      word[1<<i] = check;
    end
    overall = 1'b0;
    foreach (word[position]) begin
      overall ^= word[position];
    end
    code[DATA_W-1:0] = data;
    for (int i = 0; i < HAM_W; i++) begin
      code[DATA_W+i] = word[1<<i];
    end
    code[CODE_W-1] = overall;
    return code;
  endfunction

  // Random data word
  function automatic logic [DATA_W-1:0] random_data();
    logic [DATA_W-1:0] data;
    for (int b = 0; b < DATA_W; b++) begin
      data[b] = 1'($urandom());
    end
    return data;
  endfunction

  // Pick a data word: corner patterns first, then random
  function automatic logic [DATA_W-1:0] pick_data(input int index);
    case (index)
      0: return '0;
      1: return '1;
      2: return DATA_W'({(DATA_W + 1) / 2{2'b01}});
      3: return DATA_W'(1) << (DATA_W - 1);
      default: return random_data();
    endcase
  endfunction

  // Check the encoder against the reference
  task automatic check_encode(input logic [DATA_W-1:0] data);
    logic [CODE_W-1:0] expected;
    expected = reference_encode(data);
    enc_data = data;
    #1;
    o_checks++;
    if (enc_code !== expected) begin
      o_errors++;
      $error("width %0d: data %h encodes to %h, expected %h", DATA_W, data, enc_code, expected);
    end
  endtask

  // Decode a reference code word with the given bits flipped
  task automatic check_decode(input logic [DATA_W-1:0] data, input logic [CODE_W-1:0] flips);
    int flipped;
    logic expect_single;
    logic expect_double;
    logic [PAR_W-1:0] expect_syndrome;
    flipped  = $countones(flips);
    dec_code = reference_encode(data) ^ flips;
    #1;
    o_checks++;
    expect_single = (flipped == 1);
    expect_double = (flipped == 2);
    if (flipped == 3) begin
      // An odd count is always flagged, though three flips can be taken for one
      if (dec_single === dec_double || $isunknown({dec_single, dec_double})) begin
        o_errors++;
        $error("width %0d: triple flip %h not flagged once (single %b double %b)", DATA_W, flips,
               dec_single, dec_double);
      end
      return;
    end
    if (dec_single !== expect_single || dec_double !== expect_double) begin
      o_errors++;
      $error("width %0d: %0d flips %h: single %b double %b", DATA_W, flipped, flips, dec_single,
             dec_double);
    end
    if (flipped <= 1 && dec_data !== data) begin
      o_errors++;
      $error("width %0d: %0d flips %h: data %h, expected %h", DATA_W, flipped, flips, dec_data,
             data);
    end
    if (flipped == 0 && dec_syndrome !== '0) begin
      o_errors++;
      $error("width %0d: clean word gives syndrome %h", DATA_W, dec_syndrome);
    end
    if (flipped == 1) begin
      for (int k = 0; k < CODE_W; k++) begin
        if (flips[k]) begin
          expect_syndrome = {1'b1, HAM_W'(code_position(k))};
        end
      end
      if (dec_syndrome !== expect_syndrome) begin
        o_errors++;
        $error("width %0d: flip %h gives syndrome %h, expected %h", DATA_W, flips, dec_syndrome,
               expect_syndrome);
      end
    end
  endtask

  // Flip every single bit and every pair of bits of one word
  task automatic check_all_flips(input logic [DATA_W-1:0] data, input bit pairs);
    check_encode(data);
    check_decode(data, '0);
    for (int k = 0; k < CODE_W; k++) begin
      check_decode(data, CODE_W'(1) << k);
      if (pairs) begin
        for (int m = k + 1; m < CODE_W; m++) begin
          check_decode(data, (CODE_W'(1) << k) | (CODE_W'(1) << m));
        end
      end
    end
  endtask

  // Pick distinct random bits
  function automatic logic [CODE_W-1:0] random_flips(input int count);
    logic [CODE_W-1:0] flips;
    flips = '0;
    while ($countones(
        flips
    ) < count) begin
      flips[$urandom_range(CODE_W-1)] = 1'b1;
    end
    return flips;
  endfunction

  initial begin
    logic [DATA_W-1:0] data;
    o_done   = 1'b0;
    o_errors = 0;
    o_checks = 0;
    enc_data = '0;
    dec_code = '0;
    wait (i_start === 1'b1);
    process::self().srandom(i_seed * 16 + CASE_ID);

    // Exhaustive single and double flips on a few words
    for (int w = 0; w < PAIR_WORDS; w++) begin
      check_all_flips(pick_data(w), 1'b1);
    end

    // Every single flip and random doubles on random words
    for (int w = 0; w < RANDOM_WORDS; w++) begin
      data = random_data();
      check_all_flips(data, 1'b0);
      for (int p = 0; p < CODE_W; p++) begin
        check_decode(data, random_flips(2));
      end
    end

    // Random triple flips
    for (int t = 0; t < TRIPLES; t++) begin
      check_decode(random_data(), random_flips(3));
    end

    $display("tb_secded: width %0d (code %0d): %0d checks, %0d errors", DATA_W, CODE_W, o_checks,
             o_errors);
    o_done = 1'b1;
  end

endmodule
