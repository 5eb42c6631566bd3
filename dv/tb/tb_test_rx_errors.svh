// Receive errors put on the links
class tb_test_rx_errors extends tb_test;
  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // A size that suits the fault: long ones are cut through and stomped,
  // short ones are usually dropped before they are committed
  function int size_for(fault_e kind, int i);
    case (kind)
      FAULT_GIANT: return (i % 2 == 1) ? MAX_PKT_BYTES : 24 * BEAT_BYTES;
      FAULT_FRAME_BYTES, FAULT_FRAME_CUT:
      return (i % 2 == 1) ? 4 * $urandom_range(1040, 33) : 4 * $urandom_range(64, 33);
      default: return (i % 2 == 1) ? 4 * $urandom_range(1040, 512) : 4 * $urandom_range(64, 16);
    endcase
  endfunction

  // A giant fault adds a beat beyond LEN. Below the largest size the packet
  // stays within 4,160 bytes, so it is a length beat, counted as LEN only, and
  // it must leave cut at LEN and stomped.
  function fault_e fault_for(fault_e kind, int i);
    return (kind == FAULT_GIANT && i % 2 == 0) ? FAULT_LEN_BEAT : kind;
  endfunction

  virtual task run();
    fault_e kinds[] = '{
        FAULT_CRC,
        FAULT_LEN,
        FAULT_RUNT,
        FAULT_GIANT,
        FAULT_FRAME_BYTES,
        FAULT_FRAME_CUT,
        FAULT_STOMP
    };
    tb_list_traffic lists[];
    int per_kind = 2;
    int faulted = 0;
    tb_report::cycle_limit = 400000;
    start();

    // Interleave faulted packets with good ones on every input
    lists = new[env.num_ports];
    foreach (lists[p]) begin
      lists[p] = new(env.sb);
      lists[p].gap = 40;
      env.host[p].source = lists[p];
      foreach (kinds[k]) begin
        for (int i = 0; i < per_kind; i++) begin
          int dst = other_port(p);
          int sl = $urandom_range(NUM_DATA_VLS - 1, 0);
          tb_packet bad = tb_traffic::make(
              p, lid_of(p), lid_of(dst), sl, sl, size_for(kinds[k], i)
          );
          bad.fault = fault_for(kinds[k], i);
          lists[p].add(tb_traffic::make(
                       p, lid_of(p), lid_of(other_port(p)), sl, sl, 4 * $urandom_range(256, 16)));
          lists[p].add(bad);
          faulted++;
        end
      end
      lists[p].add(tb_traffic::make(p, lid_of(p), lid_of(other_port(p)), 0, 0, MIN_PKT_BYTES));

      // Add stray beats between packets and damaged control beats
      env.chan[p].stray_beats = 2;
      env.chan[p].ctl_faults  = 2;
    end
    tb_report::note(
        $sformatf(
        "%s: %0d faulted packets, 2 stray beats and 2 damaged control beats per port", name, faulted
        ));
    env.ctl_gap_limit = 0;
    wait_traffic(2000, 300000);
    finish();
    report_outcomes();
  endtask

  // Cover points: how many faulted packets were stomped and how many replays were refused
  task report_outcomes();
    bit [31:0] data;
    int stomped = 0;
    int refused = 0;
    int replays = 0;
    foreach (env.sb.stomped_rx[p]) stomped += env.sb.stomped_rx[p];
    tb_report::note($sformatf("%s: faulted packets forwarded stomped %0d", name, stomped));
    if (stomped == 0)
      tb_report::note($sformatf("%s: cover point missed: no faulted packet was cut through", name));
    for (int p = 0; p < env.num_ports; p++) begin
      env.apb.read(port_reg(p, PREG_DISC_COUNT + 20'(4 * DISC_NO_CREDIT)), data);
      if (data != 0) tb_report::note($sformatf("%s: port %0d refused %0d packets for credit", name, p, data));
      refused += data;
      replays += env.host[p].replays;
    end
    tb_report::note($sformatf("%s: %0d packets refused for credit, %0d replayed copies", name, refused, replays));
  endtask
endclass
