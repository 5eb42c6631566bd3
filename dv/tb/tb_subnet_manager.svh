// Subnet manager: up*/down* routes and switch programming
class tb_subnet_manager;
  tb_apb_driver apb;
  tb_ref_model  model;
  int           num_ports;
  int           adaptive_bits;

  // Topology: switches joined by links, endpoints on switch ports
  int           num_switches;
  int           link_switch      [ 2] [$];
  int           link_port        [ 2] [$];
  tb_endpoint   endpoints        [ $];

  // Routes per switch: LID to output port
  int           routes[int][int];
  int           level            [];

  localparam int FAR = 1_000_000;

  function new(tb_apb_driver apb, tb_ref_model model, int num_ports);
    this.apb = apb;
    this.model = model;
    this.num_ports = num_ports;
    adaptive_bits = 0;
    num_switches = 1;
  endfunction

  function tb_endpoint add_endpoint(string name, int lid);
    tb_endpoint e = new(name, lid);
    endpoints.push_back(e);
    return e;
  endfunction

  function void add_link(int switch_a, int port_a, int switch_b, int port_b);
    link_switch[0].push_back(switch_a);
    link_port[0].push_back(port_a);
    link_switch[1].push_back(switch_b);
    link_port[1].push_back(port_b);
  endfunction

  // Levels from a breadth-first search from switch 0
  function void compute_levels();
    bit changed = 1'b1;
    level = new[num_switches];
    foreach (level[s]) level[s] = (s == 0) ? 0 : FAR;
    while (changed) begin
      changed = 1'b0;
      for (int i = 0; i < link_switch[0].size(); i++) begin
        for (int d = 0; d < 2; d++) begin
          int a = link_switch[d][i];
          int b = link_switch[1-d][i];
          if (level[a] + 1 < level[b]) begin
            level[b] = level[a] + 1;
            changed  = 1'b1;
          end
        end
      end
    end
  endfunction

  // A hop from a to b goes down when b is further from the root, ties broken by number
  function bit goes_down(int a, int b);
    return (level[b] > level[a]) || (level[b] == level[a] && b > a);
  endfunction

  // Route every endpoint block from every switch
  // A switch with a path that only goes down uses the shortest such hops;
  // any other switch goes up toward the nearest switch that has one. Every
  // path is then a run of up hops followed by down hops.
  function void compute_routes();
    compute_levels();
    routes.delete();
    foreach (endpoints[e]) begin
      tb_endpoint ep = endpoints[e];
      int down_hops[] = new[num_switches];
      int hops[] = new[num_switches];
      bit changed = 1'b1;
      foreach (down_hops[s]) down_hops[s] = FAR;
      foreach (ep.attach_switch[i]) down_hops[ep.attach_switch[i]] = 0;
      while (changed) begin
        changed = 1'b0;
        for (int i = 0; i < link_switch[0].size(); i++) begin
          for (int d = 0; d < 2; d++) begin
            int a = link_switch[d][i];
            int b = link_switch[1-d][i];
            if (goes_down(a, b) && down_hops[b] + 1 < down_hops[a]) begin
              down_hops[a] = down_hops[b] + 1;
              changed = 1'b1;
            end
          end
        end
      end
      foreach (hops[s]) hops[s] = down_hops[s];
      changed = 1'b1;
      while (changed) begin
        changed = 1'b0;
        for (int i = 0; i < link_switch[0].size(); i++) begin
          for (int d = 0; d < 2; d++) begin
            int a = link_switch[d][i];
            int b = link_switch[1-d][i];
            if (!goes_down(a, b) && down_hops[a] == FAR && hops[b] + 1 < hops[a]) begin
              hops[a] = hops[b] + 1;
              changed = 1'b1;
            end
          end
        end
      end

      // Spread the block's entries over the options
      for (int s = 0; s < num_switches; s++) begin
        int options[$];
        foreach (ep.attach_switch[i])
        if (ep.attach_switch[i] == s) options.push_back(ep.attach_port[i]);
        if (options.size() == 0) begin
          for (int i = 0; i < link_switch[0].size(); i++) begin
            for (int d = 0; d < 2; d++) begin
              int a = link_switch[d][i];
              int b = link_switch[1-d][i];
              if (a != s) continue;
              if (down_hops[s] != FAR && goes_down(a, b) && down_hops[b] + 1 == down_hops[s]) begin
                options.push_back(link_port[d][i]);
              end else if (down_hops[s] == FAR && !goes_down(a, b) && hops[b] + 1 == hops[s]) begin
                options.push_back(link_port[d][i]);
              end
            end
          end
        end
        if (options.size() == 0) continue;
        for (int k = 0; k < NUM_CAND; k++) routes[s][ep.lid+k] = options[k%options.size()];
      end
    end
  endfunction

  // Write one table entry and tell the model when it took effect
  task write_entry(int index, bit valid, int port);
    write_entry_on(apb, model, index, valid, port);
  endtask

  task write_entry_on(tb_apb_driver to, tb_ref_model of, int index, bit valid, int port);
    fwd_entry_t e;
    e.valid = valid;
    e.port  = PORT_W'(port);
    to.write(REG_FT_INDEX, 32'(index));
    to.write(REG_FT_DATA, {valid, 25'b0, 6'(port)});
    of.record_entry(index, e, to.last_cycle);
  endtask

  // Program switch s of the topology through its own APB port
  task program_switch(int s, tb_apb_driver to, tb_ref_model of);
    int own[int];
    if (routes.exists(s)) own = routes[s];
    foreach (own[lid]) write_entry_on(to, of, lid, 1'b1, own[lid]);
    tb_report::note($sformatf("subnet manager: %0d table entries written on switch %0d", own.num(), s));
  endtask

  // Program the switch under test, which is switch 0
  task program_tables();
    int own[int];
    compute_routes();
    own = routes[0];
    foreach (own[lid]) write_entry(lid, 1'b1, own[lid]);
    tb_report::note($sformatf(
                    "subnet manager: %0d table entries written for %0d endpoints",
                    routes[0].num(),
                    endpoints.size()
                    ));
  endtask

  task set_adaptive(int a);
    adaptive_bits = a;
    apb.write(REG_CFG, 32'(a));
    model.adaptive_bits = (a == 3) ? 2 : a;
  endtask

  task set_sl2vl(int port, bit [3:0] map[16]);
    bit [31:0] lo, hi;
    for (int s = 0; s < 8; s++) begin
      lo[4*s+:4] = map[s];
      hi[4*s+:4] = map[s+8];
    end
    apb.write(port_reg(port, PREG_SL2VL_LO), lo);
    apb.write(port_reg(port, PREG_SL2VL_HI), hi);
    foreach (map[s]) model.sl2vl[port][s] = map[s];
  endtask

  task set_vl_enable(int port, bit [7:0] mask);
    apb.write(port_reg(port, PREG_VL_ENABLE), 32'(mask));
    model.vl_enable[port] = mask;
  endtask
endclass
