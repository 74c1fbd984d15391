// Protocol and reset rules seen at the block's ports
module ppy_tb_port_checker (
    ppy_tb_axil_if axil,
    ppy_tb_axi_if  axi
);

  // Nothing ready or valid in reset
  a_axil_quiet_in_reset :
  assert property (@(posedge axil.clk)
      !axil.rst_n |-> !(axil.awready || axil.wready || axil.arready || axil.bvalid || axil.rvalid))
  else $error("AXI4-Lite ready or valid asserted while core_rst_n is low");

  a_axi_quiet_in_reset :
  assert property (@(posedge axi.clk) !axi.rst_n |-> !(axi.awvalid || axi.wvalid || axi.bready))
  else $error("record master valid or ready asserted while core_rst_n is low");

  // Register port responses hold until taken
  a_axil_b_hold :
  assert property (@(posedge axil.clk) disable iff (!axil.rst_n)
      axil.bvalid && !axil.bready |=> axil.bvalid && $stable(
      axil.bresp
  ))
  else $error("s_axil_bvalid or bresp changed before bready");

  a_axil_r_hold :
  assert property (@(posedge axil.clk) disable iff (!axil.rst_n)
      axil.rvalid && !axil.rready |=> axil.rvalid && $stable(
      axil.rdata
  ) && $stable(
      axil.rresp
  ))
  else $error("s_axil_rvalid, rdata or rresp changed before rready");

  // Record master requests hold until taken
  a_axi_aw_hold :
  assert property (@(posedge axi.clk) disable iff (!axi.rst_n)
      axi.awvalid && !axi.awready |=> axi.awvalid && $stable(
      axi.awaddr
  ))
  else $error("m_axi_awvalid or awaddr changed before awready");

  a_axi_w_hold :
  assert property (@(posedge axi.clk) disable iff (!axi.rst_n)
      axi.wvalid && !axi.wready |=> axi.wvalid && $stable(
      axi.wdata
  ) && $stable(
      axi.wlast
  ))
  else $error("m_axi_wvalid, wdata or wlast changed before wready");

  // Fixed burst attributes
  a_axi_aw_fields :
  assert property (@(posedge axi.clk) disable iff (!axi.rst_n)
      axi.awvalid |-> axi.awid == 4'd0 && axi.awlen == 8'd7 && axi.awsize == 3'd3
      && axi.awburst == 2'b01 && axi.awcache == 4'b0011 && axi.awprot == 3'b000
      && axi.awaddr[5:0] == 6'd0)
  else
    $error(
        "m_axi_aw* attributes differ from the specification: addr %h len %0d", axi.awaddr, axi.awlen
    );

  a_axi_w_strobe :
  assert property (@(posedge axi.clk) disable iff (!axi.rst_n) axi.wvalid |-> axi.wstrb == 8'hff)
  else $error("m_axi_wstrb not all ones");

endmodule
