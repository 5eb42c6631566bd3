// Random traffic of one host
class tb_random_traffic extends tb_traffic;
  int dlids     [           $];
  int lane_dlids[NUM_DATA_VLS][$];
  int sizes     [           $];
  int min_bytes;
  int max_bytes;
  int small_pct;
  int lane_bytes[NUM_DATA_VLS];
  int small_max;
  int sls       [           $];
  int depth;
  int budget;
  bit running;

  function new();
    min_bytes = MIN_PKT_BYTES;
    max_bytes = MAX_PKT_BYTES;
    small_pct = 0;
    small_max = 512;
    foreach (lane_bytes[l]) lane_bytes[l] = 0;
    depth   = 4;
    budget  = -1;
    running = 1'b1;
    for (int s = 0; s < NUM_DATA_VLS; s++) sls.push_back(s);
  endfunction

  function int pick_size();
    if (sizes.size() != 0) return sizes[$urandom_range(sizes.size()-1, 0)];
    if (small_pct > 0 && $urandom_range(99, 0) < small_pct)
      return 4 * $urandom_range(small_max / 4, min_bytes / 4);
    return 4 * $urandom_range(max_bytes / 4, min_bytes / 4);
  endfunction

  virtual function int remaining();
    if (!running || dlids.size() == 0) return 0;
    return (budget < 0) ? 1 : budget;
  endfunction

  // Keep every lane the source uses a few packets deep
  virtual function void refill(tb_host host, longint cycle);
    if (!running || dlids.size() == 0) return;
    for (int l = 0; l < NUM_DATA_VLS; l++) begin
      int lane_sls[$] = sls.find(s) with (s % NUM_DATA_VLS == l);
      if (lane_sls.size() == 0) continue;
      while (budget != 0 && host.txq[l].size() < depth) begin
        int sl = lane_sls[$urandom_range(lane_sls.size()-1, 0)];
        int dlid = (lane_dlids[l].size() != 0) ? lane_dlids[l][$urandom_range(lane_dlids[l].size()-1, 0)] :
            dlids[$urandom_range(dlids.size()-1, 0)];
        int bytes = (lane_bytes[l] != 0) ? lane_bytes[l] : pick_size();
        host.enqueue(make(host.port, host.lid, dlid, sl, l, bytes));
        if (budget > 0) budget--;
      end
    end
  endfunction
endclass
