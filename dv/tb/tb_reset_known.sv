// every valid and ready of the two ports is known from the end of reset on
module tb_reset_known (
    input logic clk,
    input logic rst_n,
    input logic s_axil_awready,
    input logic s_axil_wready,
    input logic s_axil_bvalid,
    input logic s_axil_arready,
    input logic s_axil_rvalid,
    input logic m_axi_awvalid,
    input logic m_axi_wvalid,
    input logic m_axi_bready,
    input logic m_axi_arvalid,
    input logic m_axi_rready
);

  wire [9:0] controls = {
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready
  };

  int unsigned checked = 0;

  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      checked <= checked + 1;
      if ($isunknown(controls)) $error("control output unknown after reset: %b", controls);
    end
  end

  final $display("reset check: control outputs known on %0d cycles out of reset", checked);

endmodule

bind tb_top tb_reset_known u_reset_known (.*);
