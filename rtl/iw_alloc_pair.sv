// One iteration of start pairing over the commit queues
module iw_alloc_pair
  import iw_pkg::*;
#(
    parameter  int NUM_PORTS = 32,
    parameter  int OUT_DEPTH = 6,
    localparam int NUM_OUTS  = NUM_PORTS + 1,
    localparam int OUT_W     = $clog2(NUM_OUTS)
) (
    // Outputs and inputs that may pair, and entries that may go
    input logic [ NUM_OUTS-1:0]                               i_out_ok,
    input logic [NUM_PORTS-1:0]                               i_in_ok,
    input logic [ NUM_OUTS-1:0][OUT_DEPTH-1:0]                i_entry_ok,
    input logic [ NUM_OUTS-1:0][OUT_DEPTH-1:0][   PORT_W-1:0] i_entry_src,
    input logic [ NUM_OUTS-1:0][OUT_DEPTH-1:0][OUT_DEPTH-1:0] i_older,
    input logic [NUM_PORTS-1:0][    OUT_W-1:0]                i_in_ptr,

    // Pairs: one output per input, and the entry each output gave
    output logic [NUM_PORTS-1:0][ NUM_OUTS-1:0] o_take,
    output logic [ NUM_OUTS-1:0][OUT_DEPTH-1:0] o_entry,
    output logic [ NUM_OUTS-1:0]                o_out_taken
);

  logic [ NUM_OUTS-1:0][OUT_DEPTH-1:0] can;
  logic [ NUM_OUTS-1:0][OUT_DEPTH-1:0] pick;
  logic [ NUM_OUTS-1:0][   PORT_W-1:0] pick_src;
  logic [ NUM_OUTS-1:0]                pick_any;
  logic [NUM_PORTS-1:0][ NUM_OUTS-1:0] offer;

  // Each output offers its oldest entry whose input may pair
  always_comb begin
    for (int o = 0; o < NUM_OUTS; o++) begin
      for (int e = 0; e < OUT_DEPTH; e++) begin
        logic src_ok;
        src_ok = 1'b0;
        for (int i = 0; i < NUM_PORTS; i++) begin
          if (i_entry_src[o][e] == PORT_W'(i)) begin
            src_ok = i_in_ok[i];
          end
        end
        can[o][e] = i_out_ok[o] && i_entry_ok[o][e] && src_ok;
      end
      for (int e = 0; e < OUT_DEPTH; e++) begin
        pick[o][e] = can[o][e];
        for (int f = 0; f < OUT_DEPTH; f++) begin
          if (can[o][f] && i_older[o][f][e]) begin
            pick[o][e] = 1'b0;
          end
        end
      end
      pick_any[o] = pick[o] != '0;
      pick_src[o] = '0;
      for (int e = 0; e < OUT_DEPTH; e++) begin
        if (pick[o][e]) begin
          pick_src[o] = i_entry_src[o][e];
        end
      end
    end
  end

  // Each input takes one offer, rotating over the outputs
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int o = 0; o < NUM_OUTS; o++) begin
        offer[i][o] = pick_any[o] && (pick_src[o] == PORT_W'(i));
      end
    end
  end

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_take
    iw_alloc_pick #(
        .N(NUM_OUTS)
    ) u_pick (
        .i_req  (offer[i]),
        .i_ptr  (i_in_ptr[i]),
        .o_grant(o_take[i])
    );
  end

  always_comb begin
    o_out_taken = '0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      o_out_taken = o_out_taken | o_take[i];
    end
    for (int o = 0; o < NUM_OUTS; o++) begin
      o_entry[o] = o_out_taken[o] ? pick[o] : '0;
    end
  end

  // Output checks
  for (genvar o = 0; o < NUM_OUTS; o++) begin : g_out_checks
    always_comb begin
      a_entry_onehot :
      assert final ($isunknown(
          {i_out_ok, i_in_ok, i_entry_ok, i_entry_src, i_older, i_in_ptr}
      ) || ($onehot0(
          o_entry[o]
      ) && ((o_entry[o] & ~i_entry_ok[o]) == '0)))
      else $error("output %0d pairs entries %b", o, o_entry[o]);
    end
  end

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_in_checks
    always_comb begin
      a_take_onehot :
      assert final ($isunknown(
          {i_out_ok, i_in_ok, i_entry_ok, i_entry_src, i_older, i_in_ptr}
      ) || ($onehot0(
          o_take[i]
      ) && (i_in_ok[i] || (o_take[i] == '0))))
      else $error("input %0d takes outputs %b", i, o_take[i]);
    end
  end

endmodule
