// Allocator grant of one output
module iw_alloc_grant
  import iw_alloc_pkg::*;
#(
    parameter  int NUM_PORTS = 32,
    localparam int IN_W      = $clog2(NUM_PORTS)
) (
    input logic [  NUM_PORTS-1:0]              i_req,
    input logic [  NUM_PORTS-1:0][CLASS_W-1:0] i_cls,
    input logic [NUM_CLASSES-1:0]              i_class,
    input logic [       IN_W-1:0]              i_ptr,

    output logic [NUM_PORTS-1:0] o_grant
);

  logic [NUM_PORTS-1:0] in_class;
  logic [NUM_PORTS-1:0] elig;

  // Find the requests on the chosen class
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      in_class[i] = i_req[i] && class_bit(i_class, i_cls[i]);
    end
  end

  // Grant in rotating order on the chosen class, or on any class if none asks on it
  assign elig = (in_class != '0) ? in_class : i_req;

  iw_alloc_pick #(
      .N(NUM_PORTS)
  ) u_pick (
      .i_req  (elig),
      .i_ptr  (i_ptr),
      .o_grant(o_grant)
  );

  // Output checks
  always_comb begin
    a_grant_requested :
    assert final ($isunknown(
        {i_req, i_cls, i_class, i_ptr}
    ) || ($onehot0(
        o_grant
    ) && ((o_grant & ~i_req) == '0)))
    else $error("grant %b is not a single request of %b", o_grant, i_req);

    a_grant_when_requested :
    assert final ($isunknown({i_req, i_cls, i_class, i_ptr}) || (i_req == '0) || (o_grant != '0))
    else $error("requests %b but no grant", i_req);
  end

endmodule
