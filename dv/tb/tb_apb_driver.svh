// APB3 master
class tb_apb_driver;
  localparam int MAX_WAIT_STATES = 3;

  virtual tb_apb_if vif;
  semaphore         lock;
  longint           last_cycle;
  int               max_wait;
  int               accesses;
  int               slow_accesses;

  function new(virtual tb_apb_if vif);
    this.vif = vif;
    lock = new(1);
    last_cycle = -1;
    max_wait = 20000;
    accesses = 0;
    slow_accesses = 0;
  endfunction

  // One transfer; the setup phase starts at the edge this task is called on
  // when now is set, else at the next edge
  task access (bit write, bit [19:0] addr, bit [31:0] wdata, output bit [31:0] rdata,
               output bit err, input bit now = 1'b0);
    int waited = 0;
    lock.get();
    if (!now) @(posedge vif.clk);
    vif.psel <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite <= write;
    vif.paddr <= addr;
    vif.pwdata <= wdata;
    @(posedge vif.clk);
    vif.penable <= 1'b1;
    forever begin
      @(posedge vif.clk);
      if (vif.pready === 1'b1) break;
      if (++waited > max_wait) begin
        tb_report::fail($sformatf(
                        "APB %s of %05h held o_pready low for %0d cycles",
                        write ? "write" : "read",
                        addr,
                        waited
                        ));
        break;
      end
    end
    // Report the first register access past its wait states, count the rest
    if (waited > MAX_WAIT_STATES && addr != REG_FT_DATA) begin
      if (slow_accesses++ == 0) begin
        tb_report::fail($sformatf("APB %s of %05h held o_pready low for %0d cycles", write ? "write" : "read",
                                  addr, waited));
      end
    end
    if (!write && $isunknown(vif.prdata)) begin
      tb_report::fail($sformatf("APB read of %05h returned unknown bits %h", addr, vif.prdata));
    end
    rdata = vif.prdata;
    err = (vif.pslverr !== 1'b0);
    last_cycle = vif.cycle;
    vif.psel <= 1'b0;
    vif.penable <= 1'b0;
    accesses++;
    lock.put();
  endtask

  // Register write that must not fail
  task write(bit [19:0] addr, bit [31:0] data);
    bit [31:0] rdata;
    bit err;
    access (1'b1, addr, data, rdata, err);
    if (err)
      tb_report::fail($sformatf("APB write of %08h to %05h answered with o_pslverr", data, addr));
  endtask

  // Register read that must not fail
  task read(bit [19:0] addr, output bit [31:0] data);
    bit err;
    access (1'b0, addr, 32'h0, data, err);
    if (err) tb_report::fail($sformatf("APB read of %05h answered with o_pslverr", addr));
  endtask
endclass
