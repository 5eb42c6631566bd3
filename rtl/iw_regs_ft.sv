// Forwarding-table access from the registers
module iw_regs_ft
  import iw_pkg::*;
  import iw_regs_pkg::*;
#(
    parameter int NUM_PORTS = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    // Access steps: a write, or a read of one copy, once the tables are ready
    input  logic                   i_write,
    input  logic                   i_read,
    input  logic [     PORT_W-1:0] i_copy,
    input  logic [FWD_INDEX_W-1:0] i_index,
    input  logic [           31:0] i_wdata,
    output logic                   o_ack,
    output logic [           31:0] o_rdata,

    // Table ports
    output logic                         o_ft_wr_en,
    output logic       [FWD_INDEX_W-1:0] o_ft_wr_index,
    output fwd_entry_t                   o_ft_wr_entry,
    output logic       [  NUM_PORTS-1:0] o_ft_rd_req,
    output logic       [FWD_INDEX_W-1:0] o_ft_rd_index,
    input  logic       [  NUM_PORTS-1:0] i_ft_rd_ack,
    input  fwd_entry_t [  NUM_PORTS-1:0] i_ft_rd_entry,
    input  logic       [  NUM_PORTS-1:0] i_ft_rd_single,
    input  logic       [  NUM_PORTS-1:0] i_ft_rd_double
);

  logic                       wr_en_r;
  logic       [NUM_PORTS-1:0] req_r;
  logic       [NUM_PORTS-1:0] ack;
  logic       [         31:0] rdata_r;
  logic       [         31:0] rdata_nxt;
  fwd_entry_t                 wr_entry;

  // Request the selected copy until it answers
  assign ack = i_ft_rd_ack & req_r;

  always_comb begin
    fwd_entry_t entry;
    logic       single;
    logic       double;
    entry  = '0;
    single = 1'b0;
    double = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (ack[p]) begin
        entry  = entry | i_ft_rd_entry[p];
        single = single | i_ft_rd_single[p];
        double = double | i_ft_rd_double[p];
      end
    end
    rdata_nxt                   = '0;
    rdata_nxt[FT_VALID]         = entry.valid;
    rdata_nxt[PORT_W-1:0]       = entry.port;
    rdata_nxt[FT_CORRECTED]     = single;
    rdata_nxt[FT_UNCORRECTABLE] = double;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_r   <= '0;
      wr_en_r <= 1'b0;
      rdata_r <= '0;
    end else begin
      wr_en_r <= i_write;
      if (i_read) begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          req_r[p] <= (i_copy == PORT_W'(p));
        end
      end else if (ack != '0) begin
        req_r <= '0;
      end
      if (ack != '0) begin
        rdata_r <= rdata_nxt;
      end
    end
  end

  assign wr_entry.valid = i_wdata[FT_VALID];
  assign wr_entry.port  = i_wdata[PORT_W-1:0];

  assign o_ack          = ack != '0;
  assign o_rdata        = rdata_r;
  assign o_ft_wr_en     = wr_en_r;
  assign o_ft_wr_index  = i_index;
  assign o_ft_wr_entry  = wr_entry;
  assign o_ft_rd_req    = req_r;
  assign o_ft_rd_index  = i_index;

  // Assertions
`ifndef SYNTHESIS
  a_ft_req_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_ft_rd_req))
  else $error("table read request to several copies");

  a_ft_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ft_rd_req != '0 && ack == '0 |=> $stable(
      o_ft_rd_req
  ) && $stable(
      o_ft_rd_index
  ))
  else $error("table read request changed before its acknowledge");

  a_ft_req_drops :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ack != '0 |=> o_ft_rd_req == '0)
  else $error("table read request held after its acknowledge");

  a_ft_ack_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_ft_rd_ack & ~o_ft_rd_req) == '0)
  else $error("table read acknowledge without a request");

  a_ft_write_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ft_wr_en |=> !o_ft_wr_en)
  else $error("table write longer than one cycle");

  a_ft_write_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ft_wr_en && o_ft_wr_entry.valid |-> 32'(o_ft_wr_entry.port) <= NUM_PORTS)
  else $error("valid table entry for port %0d", o_ft_wr_entry.port);
`endif

endmodule
