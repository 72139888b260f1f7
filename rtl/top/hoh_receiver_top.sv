module hoh_receiver_top
  import hoh_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    input  logic pps_i,
    output logic irq_o,

    // sample ports
    input  logic        s_axis_rx0_tvalid,
    output logic        s_axis_rx0_tready,
    input  logic [31:0] s_axis_rx0_tdata,
    input  logic [ 0:0] s_axis_rx0_tuser,
    input  logic        s_axis_rx1_tvalid,
    output logic        s_axis_rx1_tready,
    input  logic [31:0] s_axis_rx1_tdata,
    input  logic [ 0:0] s_axis_rx1_tuser,

    // axi4-lite slave
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [            2:0] s_axil_awprot,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [            3:0] s_axil_wstrb,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    output logic [            1:0] s_axil_bresp,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [            2:0] s_axil_arprot,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,

    // axi4 master, write channels
    output logic                    m_axi_awvalid,
    input  logic                    m_axi_awready,
    output logic [             3:0] m_axi_awid,
    output logic [  AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [             7:0] m_axi_awlen,
    output logic [             2:0] m_axi_awsize,
    output logic [             1:0] m_axi_awburst,
    output logic                    m_axi_awlock,
    output logic [             3:0] m_axi_awcache,
    output logic [             2:0] m_axi_awprot,
    output logic [             3:0] m_axi_awqos,
    output logic                    m_axi_wvalid,
    input  logic                    m_axi_wready,
    output logic [  AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_DATA_W/8-1:0] m_axi_wstrb,
    output logic                    m_axi_wlast,
    input  logic                    m_axi_bvalid,
    output logic                    m_axi_bready,
    input  logic [             3:0] m_axi_bid,
    input  logic [             1:0] m_axi_bresp,

    // equalized elements
    output logic         m_axis_eq_tvalid,
    input  logic         m_axis_eq_tready,
    output logic [127:0] m_axis_eq_tdata,
    output logic [  1:0] m_axis_eq_tuser,
    output logic         m_axis_eq_tlast
);

  localparam int unsigned NUM_CARRIERS = 1;
  localparam int unsigned NUM_STREAMS = 2 * NUM_CARRIERS;

  logic [NUM_STREAMS-1:0] stream_tvalid;
  logic [NUM_STREAMS-1:0] stream_tready;
  logic [NUM_STREAMS-1:0][31:0] stream_tdata;
  logic [NUM_STREAMS-1:0] stream_tuser;

  // sample ports to stream arrays
  assign stream_tvalid = {s_axis_rx1_tvalid, s_axis_rx0_tvalid};
  assign stream_tdata = {s_axis_rx1_tdata, s_axis_rx0_tdata};
  assign stream_tuser = {s_axis_rx1_tuser[0], s_axis_rx0_tuser[0]};
  assign s_axis_rx0_tready = stream_tready[0];
  assign s_axis_rx1_tready = stream_tready[1];

  hoh_ofdmrx_core #(
      .NUM_CARRIERS       (NUM_CARRIERS),
      .ENTRIES_PER_CARRIER(4),
      .RECEIVER           (1'b1)
  ) u_core (
      .clk            (clk),
      .rst_n          (rst_n),
      .pps_i          (pps_i),
      .irq_o          (irq_o),
      .s_axis_tvalid_i(stream_tvalid),
      .s_axis_tready_o(stream_tready),
      .s_axis_tdata_i (stream_tdata),
      .s_axis_tuser_i (stream_tuser),
      .s_axil_awvalid (s_axil_awvalid),
      .s_axil_awready (s_axil_awready),
      .s_axil_awaddr  (s_axil_awaddr),
      .s_axil_awprot  (s_axil_awprot),
      .s_axil_wvalid  (s_axil_wvalid),
      .s_axil_wready  (s_axil_wready),
      .s_axil_wdata   (s_axil_wdata),
      .s_axil_wstrb   (s_axil_wstrb),
      .s_axil_bvalid  (s_axil_bvalid),
      .s_axil_bready  (s_axil_bready),
      .s_axil_bresp   (s_axil_bresp),
      .s_axil_arvalid (s_axil_arvalid),
      .s_axil_arready (s_axil_arready),
      .s_axil_araddr  (s_axil_araddr),
      .s_axil_arprot  (s_axil_arprot),
      .s_axil_rvalid  (s_axil_rvalid),
      .s_axil_rready  (s_axil_rready),
      .s_axil_rdata   (s_axil_rdata),
      .s_axil_rresp   (s_axil_rresp),
      .m_axi_awvalid  (m_axi_awvalid),
      .m_axi_awready  (m_axi_awready),
      .m_axi_awid     (m_axi_awid),
      .m_axi_awaddr   (m_axi_awaddr),
      .m_axi_awlen    (m_axi_awlen),
      .m_axi_awsize   (m_axi_awsize),
      .m_axi_awburst  (m_axi_awburst),
      .m_axi_awlock   (m_axi_awlock),
      .m_axi_awcache  (m_axi_awcache),
      .m_axi_awprot   (m_axi_awprot),
      .m_axi_awqos    (m_axi_awqos),
      .m_axi_wvalid   (m_axi_wvalid),
      .m_axi_wready   (m_axi_wready),
      .m_axi_wdata    (m_axi_wdata),
      .m_axi_wstrb    (m_axi_wstrb),
      .m_axi_wlast    (m_axi_wlast),
      .m_axi_bvalid   (m_axi_bvalid),
      .m_axi_bready   (m_axi_bready),
      .m_axi_bid      (m_axi_bid),
      .m_axi_bresp    (m_axi_bresp),
      .m_axis_eq_tvalid(m_axis_eq_tvalid),
      .m_axis_eq_tready(m_axis_eq_tready),
      .m_axis_eq_tdata (m_axis_eq_tdata),
      .m_axis_eq_tuser (m_axis_eq_tuser),
      .m_axis_eq_tlast (m_axis_eq_tlast)
  );

endmodule
