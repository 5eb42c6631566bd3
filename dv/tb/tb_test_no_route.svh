// Packets without a usable route
class tb_test_no_route extends tb_test;
  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  virtual task run();
    int n = env.num_ports;
    int a = env.adaptive_en ? 2 : 0;
    int local_lid = 200;
    int empty_lid = 300;
    int mixed_lid = 400;
    int down_lid = 500;
    int dlids[$];
    tb_list_traffic lists[];
    tb_report::cycle_limit = 200000;
    if (n < 8) $fatal(1, "%s needs at least 8 ports", name);
    env.bring_up();
    env.sm.set_adaptive(a);
    env.sm.program_tables();

    // Disable VL 2 on port 6, so SL 2 cannot leave there
    env.sm.set_vl_enable(6, 8'hFB);

    // Clear the valid bit of host 7's own entry
    env.sm.write_entry(lid_of(7), 1'b0, 7);

    // Name the local port for data, and mix usable and unusable candidates
    env.sm.write_entry(local_lid, 1'b1, n);
    env.sm.write_entry(mixed_lid, 1'b1, 6);
    env.sm.write_entry(mixed_lid + 2, 1'b1, 5);
    env.sm.write_entry(down_lid, 1'b1, 6);
    env.links_up();

    // Every input sends to each kind of destination, with good packets between
    dlids = '{
        FWD_ENTRIES,
        20000,
        65535,
        local_lid,
        empty_lid,
        empty_lid + 1,
        mixed_lid,
        mixed_lid + 1,
        mixed_lid + 3,
        down_lid,
        down_lid + 1,
        lid_of(7),
        lid_of(7) + 1,
        lid_of(6),
        lid_of(6) + 2
    };
    lists = new[n];
    foreach (lists[p]) begin
      lists[p] = new(env.sb);
      lists[p].gap = 8;
      env.host[p].source = lists[p];
      foreach (dlids[i]) begin
        for (int sl = 2; sl <= 3; sl++) begin
          int bytes = 4 * $urandom_range(300, 16);
          lists[p].add(tb_traffic::make(p, lid_of(p), dlids[i], sl, sl, bytes));
          lists[p].add(tb_traffic::make(p, lid_of(p), lid_of(other_port(p)), sl, sl, MIN_PKT_BYTES
                       ));
        end
      end
    end
    tb_report::note($sformatf(
                    "%s: %0d destinations per input, each on SL 2 and 3", name, dlids.size()));
    wait_traffic(2000, 150000);
    finish();
  endtask
endclass
