// Port trace of tbs_top, bound in only when a test asks for it

module tbs_port_trace
  import tbs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Register slave
    input logic                   s_axil_awvalid,
    input logic                   s_axil_awready,
    input logic                   s_axil_wvalid,
    input logic                   s_axil_wready,
    input logic [            1:0] s_axil_bresp,
    input logic                   s_axil_bvalid,
    input logic                   s_axil_bready,
    input logic                   s_axil_arvalid,
    input logic                   s_axil_arready,
    input logic [AXIL_DATA_W-1:0] s_axil_rdata,
    input logic [            1:0] s_axil_rresp,
    input logic                   s_axil_rvalid,
    input logic                   s_axil_rready,

    // Record write master
    input logic [    AXI_ID_W-1:0] m_axi_awid,
    input logic [  AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic [             7:0] m_axi_awlen,
    input logic [             2:0] m_axi_awsize,
    input logic [             1:0] m_axi_awburst,
    input logic                    m_axi_awlock,
    input logic [             3:0] m_axi_awcache,
    input logic [             2:0] m_axi_awprot,
    input logic [             3:0] m_axi_awqos,
    input logic                    m_axi_awvalid,
    input logic                    m_axi_awready,
    input logic [  AXI_DATA_W-1:0] m_axi_wdata,
    input logic [AXI_DATA_W/8-1:0] m_axi_wstrb,
    input logic                    m_axi_wlast,
    input logic                    m_axi_wvalid,
    input logic                    m_axi_wready,
    input logic                    m_axi_bvalid,
    input logic                    m_axi_bready,

    input logic irq
);

  logic   started;
  logic   reset_last;
  longint cycle;
  int     file;
  string  path;
  string  values_last;

  // Every output, as the header line names them
  function automatic string output_values();
    return $sformatf(
        "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
        s_axil_awready,
        s_axil_wready,
        s_axil_bresp,
        s_axil_bvalid,
        s_axil_arready,
        s_axil_rdata,
        s_axil_rresp,
        s_axil_rvalid,
        m_axi_awid,
        m_axi_awaddr,
        m_axi_awlen,
        m_axi_awsize,
        m_axi_awburst,
        m_axi_awlock,
        m_axi_awcache,
        m_axi_awprot,
        m_axi_awqos,
        m_axi_awvalid,
        m_axi_wdata,
        m_axi_wstrb,
        m_axi_wlast,
        m_axi_wvalid,
        m_axi_bready,
        irq
    );
  endfunction

  localparam string OUTPUT_NAMES = {
    "s_axil_awready s_axil_wready s_axil_bresp s_axil_bvalid s_axil_arready s_axil_rdata ",
    "s_axil_rresp s_axil_rvalid m_axi_awid m_axi_awaddr m_axi_awlen m_axi_awsize ",
    "m_axi_awburst m_axi_awlock m_axi_awcache m_axi_awprot m_axi_awqos m_axi_awvalid ",
    "m_axi_wdata m_axi_wstrb m_axi_wlast m_axi_wvalid m_axi_bready irq"
  };

  initial begin
    file = 0;
    started = 1'b0;
    cycle = 0;
    if ($value$plusargs("tbs_port_trace=%s", path)) begin
      file = $fopen(path, "w");
      if (file == 0) $fatal(1, "port trace: cannot open %s", path);
      $fdisplay(file, "ports %s", OUTPUT_NAMES);
    end
  end

  // We sample on the falling edge, where the outputs and the testbench's inputs have settled
  // for the coming rising edge, so no write at a rising edge can race the sample. Cycle 0 ends
  // at the first rising edge after reset is first released.
  always @(negedge clk) begin
    if (file != 0 && (started || rst_n === 1'b1)) begin
      automatic string values = output_values();
      if (!started || values != values_last) $fdisplay(file, "%0d o %s", cycle, values);
      if (started && rst_n !== reset_last) $fdisplay(file, "%0d r %b", cycle, rst_n);

      // Handshakes that complete at the coming edge
      if (s_axil_awvalid && s_axil_awready) $fdisplay(file, "%0d h s_aw", cycle);
      if (s_axil_wvalid && s_axil_wready) $fdisplay(file, "%0d h s_w", cycle);
      if (s_axil_bvalid && s_axil_bready) $fdisplay(file, "%0d h s_b", cycle);
      if (s_axil_arvalid && s_axil_arready) $fdisplay(file, "%0d h s_ar", cycle);
      if (s_axil_rvalid && s_axil_rready) $fdisplay(file, "%0d h s_r", cycle);
      if (m_axi_awvalid && m_axi_awready) $fdisplay(file, "%0d h m_aw", cycle);
      if (m_axi_wvalid && m_axi_wready) $fdisplay(file, "%0d h m_w", cycle);
      if (m_axi_bvalid && m_axi_bready) $fdisplay(file, "%0d h m_b", cycle);

      values_last <= values;
      reset_last <= rst_n;
      started <= 1'b1;
      cycle <= cycle + 1;
    end
  end

  final begin
    if (file != 0) begin
      $fdisplay(file, "%0d end", cycle);
      $fclose(file);
    end
  end

endmodule

bind tbs_top tbs_port_trace u_port_trace (
    .clk(clk),
    .rst_n(rst_n),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wvalid(s_axil_wvalid),
    .s_axil_wready(s_axil_wready),
    .s_axil_bresp(s_axil_bresp),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_bready(s_axil_bready),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rdata(s_axil_rdata),
    .s_axil_rresp(s_axil_rresp),
    .s_axil_rvalid(s_axil_rvalid),
    .s_axil_rready(s_axil_rready),
    .m_axi_awid(m_axi_awid),
    .m_axi_awaddr(m_axi_awaddr),
    .m_axi_awlen(m_axi_awlen),
    .m_axi_awsize(m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_awlock(m_axi_awlock),
    .m_axi_awcache(m_axi_awcache),
    .m_axi_awprot(m_axi_awprot),
    .m_axi_awqos(m_axi_awqos),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wdata(m_axi_wdata),
    .m_axi_wstrb(m_axi_wstrb),
    .m_axi_wlast(m_axi_wlast),
    .m_axi_wvalid(m_axi_wvalid),
    .m_axi_wready(m_axi_wready),
    .m_axi_bvalid(m_axi_bvalid),
    .m_axi_bready(m_axi_bready),
    .irq(irq)
);
