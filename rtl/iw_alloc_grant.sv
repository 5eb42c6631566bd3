// Allocator grant of one output
module iw_alloc_grant
  import iw_alloc_pkg::*;
#(
    parameter  int NUM_PORTS = 32,
    localparam int IN_W      = $clog2(NUM_PORTS)
) (
    input logic                                    i_rst_n,
    input logic [  NUM_PORTS-1:0]                  i_req,
    input logic [  NUM_PORTS-1:0][    CLASS_W-1:0] i_cls,
    input logic [NUM_CLASSES-1:0][NUM_CLASSES-1:0] i_before,
    input logic [       IN_W-1:0]                  i_ptr,

    output logic [  NUM_PORTS-1:0] o_grant,
    output logic [NUM_CLASSES-1:0] o_win,
    output logic [NUM_CLASSES-1:0] o_has
);

  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] cls_hot;
  logic [NUM_PORTS-1:0]                  elig;

  // Find the classes with requests
  always_comb begin
    o_has = '0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        cls_hot[i][c] = i_req[i] && (i_cls[i] == CLASS_W'(c));
      end
      o_has = o_has | cls_hot[i];
    end
  end

  // Take the class that no other requested class ranks before
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      o_win[c] = o_has[c];
      for (int u = 0; u < NUM_CLASSES; u++) begin
        if (o_has[u] && i_before[u][c]) begin
          o_win[c] = 1'b0;
        end
      end
    end
  end

  // Grant the first input of that class in rotating order
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      elig[i] = (cls_hot[i] & o_win) != '0;
    end
  end

  iw_alloc_pick #(
      .N(NUM_PORTS)
  ) u_pick (
      .i_req  (elig),
      .i_ptr  (i_ptr),
      .o_grant(o_grant)
  );

  // Output checks
  // The class order holds random values until the first reset edge, and an
  // order with a cycle can leave no class to win, so the checks wait for reset.
  always_comb begin
    a_grant_requested :
    assert final (!i_rst_n || $isunknown(
        {i_req, i_cls, i_before, i_ptr}
    ) || ($onehot0(
        o_grant
    ) && ((o_grant & ~i_req) == '0) && $onehot0(
        o_win
    )))
    else $error("grant %b or class %b is not a single request", o_grant, o_win);

    a_grant_when_requested :
    assert final (!i_rst_n || $isunknown(
        {i_req, i_cls, i_before, i_ptr}
    ) || (i_req == '0) || (o_grant != '0))
    else $error("requests %b but no grant", i_req);
  end

endmodule
