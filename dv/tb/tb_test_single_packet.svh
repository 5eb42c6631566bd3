// One packet of every size
class tb_test_single_packet extends tb_test;
  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // Every size from 64 to 4,160 bytes in steps of 4, spread over the inputs,
  // each input sending one packet at a time to a rotating destination
  virtual task run();
    tb_list_traffic lists[];
    int n = 0;
    tb_report::cycle_limit = 400000;
    start();
    lists = new[env.num_ports];
    foreach (lists[p]) begin
      lists[p] = new(env.sb);
      lists[p].one_at_a_time = 1'b1;
      env.host[p].source = lists[p];
    end
    for (int bytes = MIN_PKT_BYTES; bytes <= MAX_PKT_BYTES; bytes += 4) begin
      int src = n % env.num_ports;
      int dst = (src + 1 + (n / env.num_ports) % (env.num_ports - 1)) % env.num_ports;
      int sl = $urandom_range(NUM_DATA_VLS - 1, 0);
      lists[src].add(tb_traffic::make(src, lid_of(src), lid_of(dst), sl, sl, bytes));
      n++;
    end
    tb_report::note($sformatf("%s: %0d packets of 64 to 4160 bytes queued", name, n));
    wait_traffic(2000, 300000);
    finish();
    if (env.sb.total_delivered != n) begin
      tb_report::fail($sformatf("%0d of %0d packets delivered", env.sb.total_delivered, n));
    end
  endtask
endclass
