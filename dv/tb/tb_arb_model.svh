// Output VL arbitration model
// Every VL of the tables is taken as backlogged with packets of its mean size.
// The high table is served while it has weight to send and, with a limit, until
// it has sent HIGH_LIMIT times 4 KB, after which the low table sends one packet.
// Weights and the limit count a packet as its length rounded up to 64-byte
// units, and an entry that runs past its weight owes the excess to its next turn.
class tb_arb_model;
  localparam int NO_LIMIT = 255;
  localparam int LIMIT_BYTES = 4096;

  int  vls        [           2] [$];
  int  weights    [           2] [$];
  int  entry      [           2];
  real left       [           2];
  real owed       [           2] [$];
  int  high_limit;
  real mean_bytes [NUM_DATA_VLS];
  real mean_charge[NUM_DATA_VLS];

  function new(int high_vls[$], int high_weights[$], int low_vls[$], int low_weights[$],
               int high_limit);
    vls[0] = high_vls;
    weights[0] = high_weights;
    vls[1] = low_vls;
    weights[1] = low_weights;
    this.high_limit = high_limit;
    foreach (entry[t]) begin
      entry[t] = -1;
      left[t]  = 0.0;
      foreach (weights[t][e]) owed[t].push_back(0.0);
    end
    foreach (mean_bytes[v]) begin
      mean_bytes[v]  = real'(MIN_PKT_BYTES);
      mean_charge[v] = real'(MIN_PKT_BYTES);
    end
  endfunction

  function bit has_weight(int t);
    for (int e = 0; e < weights[t].size(); e++) if (weights[t][e] > 0) return 1'b1;
    return 1'b0;
  endfunction

  // VL of the next packet of table t, moving to the next entry with weight once the current one has sent its share
  function int next_vl(int t);
    int vl;
    while (left[t] <= 0.0) begin
      if (entry[t] >= 0) owed[t][entry[t]] = left[t];
      do entry[t] = (entry[t] + 1) % weights[t].size(); while (weights[t][entry[t]] == 0);
      left[t] = real'(64 * weights[t][entry[t]]) + owed[t][entry[t]];
    end
    vl = vls[t][entry[t]];
    left[t] -= mean_charge[vl];
    return vl;
  endfunction

  // Bytes per VL over the given number of packets
  function void run(int packets, ref real bytes[NUM_DATA_VLS]);
    real high_sent = 0.0;
    foreach (bytes[v]) bytes[v] = 0.0;
    for (int i = 0; i < packets; i++) begin
      bit high = has_weight(
          0
      ) && (!has_weight(
          1
      ) || high_limit == NO_LIMIT || high_sent == 0.0 ||
          high_sent < real'(high_limit * LIMIT_BYTES));
      int vl = next_vl(high ? 0 : 1);
      bytes[vl] += mean_bytes[vl];
      if (high) high_sent += mean_charge[vl];
      else high_sent = 0.0;
    end
  endfunction

  // Share of the bytes that each VL is due
  function void shares(ref real share[NUM_DATA_VLS]);
    real bytes[NUM_DATA_VLS];
    real total = 0.0;
    run(100000, bytes);
    foreach (bytes[v]) total += bytes[v];
    foreach (share[v]) share[v] = bytes[v] / total;
  endfunction
endclass
