// Traffic from a fixed list of packets
class tb_list_traffic extends tb_traffic;
  tb_scoreboard sb;
  tb_packet     items         [$];
  bit           one_at_a_time;
  int           gap;
  int           wait_limit;
  tb_packet     last;
  longint       next_cycle;

  function new(tb_scoreboard sb);
    this.sb = sb;
    one_at_a_time = 1'b0;
    gap = 0;
    wait_limit = 5000;
    last = null;
    next_cycle = 0;
  endfunction

  function void add(tb_packet pkt);
    items.push_back(pkt);
  endfunction

  virtual function int remaining();
    return items.size();
  endfunction

  // Hand the host the next packet, after the previous one has left the
  // switch when one_at_a_time is set
  virtual function void refill(tb_host host, longint cycle);
    if (items.size() == 0 || host.queued() != 0 || cycle < next_cycle) return;
    if (one_at_a_time && last != null && last.tx_cycle >= 0 && sb.pending.exists(
            last.id
        ) && cycle - last.tx_cycle < wait_limit) begin
      return;
    end
    last = items.pop_front();
    host.enqueue(last);
    next_cycle = cycle + gap;
  endfunction
endclass
