// Predicted outcome of one packet
class tb_expect;
  bit                 adaptive;
  bit [  MAX_PORTS:0] legal;
  int                 out_vl   [MAX_PORTS+1];
  bit [ NUM_DISC-1:0] disc;
  bit [    LID_W-1:0] block;

  // Outputs that may count the packet as DISC_FLUSH, which is never counted at its input
  bit [MAX_PORTS-1:0] flush_at;

  function new();
    adaptive = 1'b0;
    legal = '0;
    disc = '0;
    block = '0;
    flush_at = '0;
    foreach (out_vl[p]) out_vl[p] = -1;
  endfunction

  // Delivery is the only outcome
  function bit must_deliver();
    return (legal != '0) && (disc == '0);
  endfunction

  // A discard with exactly one reason is the only outcome
  function int sure_reason();
    if (legal != '0 || $countones(disc) != 1) return -1;
    for (int r = 0; r < NUM_DISC; r++) if (disc[r]) return r;
    return -1;
  endfunction

  // Ports and reasons under which the packet may be counted
  function void count_places(int src, ref int ports[$], ref disc_e reasons[$]);
    ports.delete();
    reasons.delete();
    for (int r = 1; r < NUM_DISC; r++) begin
      if (!disc[r]) continue;
      if (r == int'(DISC_FLUSH)) begin
        for (int q = 0; q < MAX_PORTS; q++) begin
          if (!flush_at[q]) continue;
          ports.push_back(q);
          reasons.push_back(DISC_FLUSH);
        end
      end else begin
        ports.push_back(src);
        reasons.push_back(disc_e'(r));
      end
    end
  endfunction

  function string describe();
    string s = $sformatf("%s, legal outputs", adaptive ? "adaptive" : "deterministic");
    for (int p = 0; p <= MAX_PORTS; p++)
    if (legal[p]) s = {s, $sformatf(" %0d (vl %0d)", p, out_vl[p])};
    if (legal == '0) s = {s, " none"};
    for (int r = 1; r < NUM_DISC; r++) begin
      disc_e reason = disc_e'(r);
      if (disc[r]) s = {s, $sformatf(", discard %s", reason.name())};
    end
    if (flush_at != '0) begin
      s = {s, " at output"};
      for (int q = 0; q < MAX_PORTS; q++) if (flush_at[q]) s = {s, $sformatf(" %0d", q)};
    end
    return s;
  endfunction
endclass
