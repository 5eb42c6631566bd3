// Endpoint of the test topology and the switch ports it is attached to
class tb_endpoint;
  string name;
  int    lid;
  int    attach_switch[$];
  int    attach_port  [$];

  function new(string name, int lid);
    this.name = name;
    this.lid  = lid;
  endfunction

  function void attach(int switch_id, int port);
    attach_switch.push_back(switch_id);
    attach_port.push_back(port);
  endfunction
endclass
