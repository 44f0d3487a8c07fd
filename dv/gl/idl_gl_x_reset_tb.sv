module idl_gl_x_reset_tb;

  import idl_pkg::*;

  // must match the slice count of the netlist
  localparam int unsigned NumSlices = 2;
  localparam int unsigned ResetCycles = 16;
  localparam int unsigned WatchCycles = 256;

  logic                                      clk;
  logic                                      rst_n;

  // upstream ports
  logic [    NUM_PORTS-1:0]                  s_axi_awvalid;
  logic [    NUM_PORTS-1:0]                  s_axi_awready;
  logic [    NUM_PORTS-1:0][   AXI_ID_W-1:0] s_axi_awid;
  logic [    NUM_PORTS-1:0][     ADDR_W-1:0] s_axi_awaddr;
  logic [    NUM_PORTS-1:0][  AXI_LEN_W-1:0] s_axi_awlen;
  logic [    NUM_PORTS-1:0][ AXI_SIZE_W-1:0] s_axi_awsize;
  logic [    NUM_PORTS-1:0][AXI_BURST_W-1:0] s_axi_awburst;
  logic [    NUM_PORTS-1:0]                  s_axi_awlock;
  logic [    NUM_PORTS-1:0][            3:0] s_axi_awcache;
  logic [    NUM_PORTS-1:0][            2:0] s_axi_awprot;
  logic [    NUM_PORTS-1:0][            3:0] s_axi_awqos;
  logic [    NUM_PORTS-1:0][     PART_W-1:0] s_axi_awuser;
  logic [    NUM_PORTS-1:0][ AXI_ATOP_W-1:0] s_axi_awatop;
  logic [    NUM_PORTS-1:0]                  s_axi_wvalid;
  logic [    NUM_PORTS-1:0]                  s_axi_wready;
  logic [    NUM_PORTS-1:0][  UP_DATA_W-1:0] s_axi_wdata;
  logic [    NUM_PORTS-1:0][  UP_STRB_W-1:0] s_axi_wstrb;
  logic [    NUM_PORTS-1:0]                  s_axi_wlast;
  logic [    NUM_PORTS-1:0]                  s_axi_bvalid;
  logic [    NUM_PORTS-1:0]                  s_axi_bready;
  logic [    NUM_PORTS-1:0][   AXI_ID_W-1:0] s_axi_bid;
  logic [    NUM_PORTS-1:0][ AXI_RESP_W-1:0] s_axi_bresp;
  logic [    NUM_PORTS-1:0]                  s_axi_arvalid;
  logic [    NUM_PORTS-1:0]                  s_axi_arready;
  logic [    NUM_PORTS-1:0][   AXI_ID_W-1:0] s_axi_arid;
  logic [    NUM_PORTS-1:0][     ADDR_W-1:0] s_axi_araddr;
  logic [    NUM_PORTS-1:0][  AXI_LEN_W-1:0] s_axi_arlen;
  logic [    NUM_PORTS-1:0][ AXI_SIZE_W-1:0] s_axi_arsize;
  logic [    NUM_PORTS-1:0][AXI_BURST_W-1:0] s_axi_arburst;
  logic [    NUM_PORTS-1:0]                  s_axi_arlock;
  logic [    NUM_PORTS-1:0][            3:0] s_axi_arcache;
  logic [    NUM_PORTS-1:0][            2:0] s_axi_arprot;
  logic [    NUM_PORTS-1:0][            3:0] s_axi_arqos;
  logic [    NUM_PORTS-1:0][     PART_W-1:0] s_axi_aruser;
  logic [    NUM_PORTS-1:0]                  s_axi_rvalid;
  logic [    NUM_PORTS-1:0]                  s_axi_rready;
  logic [    NUM_PORTS-1:0][   AXI_ID_W-1:0] s_axi_rid;
  logic [    NUM_PORTS-1:0][  UP_DATA_W-1:0] s_axi_rdata;
  logic [    NUM_PORTS-1:0][ AXI_RESP_W-1:0] s_axi_rresp;
  logic [    NUM_PORTS-1:0]                  s_axi_rlast;

  // memory ports
  logic [NUM_MEM_PORTS-1:0]                  m_axi_awvalid;
  logic [NUM_MEM_PORTS-1:0]                  m_axi_awready;
  logic [NUM_MEM_PORTS-1:0][   MEM_ID_W-1:0] m_axi_awid;
  logic [NUM_MEM_PORTS-1:0][     ADDR_W-1:0] m_axi_awaddr;
  logic [NUM_MEM_PORTS-1:0][  AXI_LEN_W-1:0] m_axi_awlen;
  logic [NUM_MEM_PORTS-1:0][ AXI_SIZE_W-1:0] m_axi_awsize;
  logic [NUM_MEM_PORTS-1:0][AXI_BURST_W-1:0] m_axi_awburst;
  logic [NUM_MEM_PORTS-1:0][            3:0] m_axi_awcache;
  logic [NUM_MEM_PORTS-1:0][            2:0] m_axi_awprot;
  logic [NUM_MEM_PORTS-1:0]                  m_axi_awuser;
  logic [NUM_MEM_PORTS-1:0]                  m_axi_wvalid;
  logic [NUM_MEM_PORTS-1:0]                  m_axi_wready;
  logic [NUM_MEM_PORTS-1:0][ MEM_DATA_W-1:0] m_axi_wdata;
  logic [NUM_MEM_PORTS-1:0][ MEM_STRB_W-1:0] m_axi_wstrb;
  logic [NUM_MEM_PORTS-1:0]                  m_axi_wlast;
  logic [NUM_MEM_PORTS-1:0]                  m_axi_bvalid;
  logic [NUM_MEM_PORTS-1:0]                  m_axi_bready;
  logic [NUM_MEM_PORTS-1:0][   MEM_ID_W-1:0] m_axi_bid;
  logic [NUM_MEM_PORTS-1:0][ AXI_RESP_W-1:0] m_axi_bresp;
  logic [NUM_MEM_PORTS-1:0]                  m_axi_arvalid;
  logic [NUM_MEM_PORTS-1:0]                  m_axi_arready;
  logic [NUM_MEM_PORTS-1:0][   MEM_ID_W-1:0] m_axi_arid;
  logic [NUM_MEM_PORTS-1:0][     ADDR_W-1:0] m_axi_araddr;
  logic [NUM_MEM_PORTS-1:0][  AXI_LEN_W-1:0] m_axi_arlen;
  logic [NUM_MEM_PORTS-1:0][ AXI_SIZE_W-1:0] m_axi_arsize;
  logic [NUM_MEM_PORTS-1:0][AXI_BURST_W-1:0] m_axi_arburst;
  logic [NUM_MEM_PORTS-1:0][            3:0] m_axi_arcache;
  logic [NUM_MEM_PORTS-1:0][            2:0] m_axi_arprot;
  logic [NUM_MEM_PORTS-1:0]                  m_axi_rvalid;
  logic [NUM_MEM_PORTS-1:0]                  m_axi_rready;
  logic [NUM_MEM_PORTS-1:0][   MEM_ID_W-1:0] m_axi_rid;
  logic [NUM_MEM_PORTS-1:0][ MEM_DATA_W-1:0] m_axi_rdata;
  logic [NUM_MEM_PORTS-1:0][ AXI_RESP_W-1:0] m_axi_rresp;
  logic [NUM_MEM_PORTS-1:0]                  m_axi_rlast;

  // Q-channels
  logic [    NumSlices-1:0]                  qreqn;
  logic [    NumSlices-1:0]                  qactive;
  logic [    NumSlices-1:0]                  qacceptn;
  logic [    NumSlices-1:0]                  qdeny;

  // APB
  logic                                      psel;
  logic                                      penable;
  logic                                      pwrite;
  logic [   APB_ADDR_W-1:0]                  paddr;
  logic [   APB_DATA_W-1:0]                  pwdata;
  logic [              3:0]                  pstrb;
  logic [              2:0]                  pprot;
  logic [   APB_DATA_W-1:0]                  prdata;
  logic                                      pready;
  logic                                      pslverr;

  logic                                      irq;

  idl_top u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_awid   (s_axi_awid),
      .s_axi_awaddr (s_axi_awaddr),
      .s_axi_awlen  (s_axi_awlen),
      .s_axi_awsize (s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awlock (s_axi_awlock),
      .s_axi_awcache(s_axi_awcache),
      .s_axi_awprot (s_axi_awprot),
      .s_axi_awqos  (s_axi_awqos),
      .s_axi_awuser (s_axi_awuser),
      .s_axi_awatop (s_axi_awatop),
      .s_axi_wvalid (s_axi_wvalid),
      .s_axi_wready (s_axi_wready),
      .s_axi_wdata  (s_axi_wdata),
      .s_axi_wstrb  (s_axi_wstrb),
      .s_axi_wlast  (s_axi_wlast),
      .s_axi_bvalid (s_axi_bvalid),
      .s_axi_bready (s_axi_bready),
      .s_axi_bid    (s_axi_bid),
      .s_axi_bresp  (s_axi_bresp),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_arid   (s_axi_arid),
      .s_axi_araddr (s_axi_araddr),
      .s_axi_arlen  (s_axi_arlen),
      .s_axi_arsize (s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arlock (s_axi_arlock),
      .s_axi_arcache(s_axi_arcache),
      .s_axi_arprot (s_axi_arprot),
      .s_axi_arqos  (s_axi_arqos),
      .s_axi_aruser (s_axi_aruser),
      .s_axi_rvalid (s_axi_rvalid),
      .s_axi_rready (s_axi_rready),
      .s_axi_rid    (s_axi_rid),
      .s_axi_rdata  (s_axi_rdata),
      .s_axi_rresp  (s_axi_rresp),
      .s_axi_rlast  (s_axi_rlast),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awuser (m_axi_awuser),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .qreqn        (qreqn),
      .qactive      (qactive),
      .qacceptn     (qacceptn),
      .qdeny        (qdeny),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .irq          (irq)
  );

  // idle inputs: no request, every response channel ready, Q-channels in the run state
  initial begin
    s_axi_awvalid = '0;
    s_axi_awid    = '0;
    s_axi_awaddr  = '0;
    s_axi_awlen   = '0;
    s_axi_awsize  = '0;
    s_axi_awburst = '0;
    s_axi_awlock  = '0;
    s_axi_awcache = '0;
    s_axi_awprot  = '0;
    s_axi_awqos   = '0;
    s_axi_awuser  = '0;
    s_axi_awatop  = '0;
    s_axi_wvalid  = '0;
    s_axi_wdata   = '0;
    s_axi_wstrb   = '0;
    s_axi_wlast   = '0;
    s_axi_bready  = '1;
    s_axi_arvalid = '0;
    s_axi_arid    = '0;
    s_axi_araddr  = '0;
    s_axi_arlen   = '0;
    s_axi_arsize  = '0;
    s_axi_arburst = '0;
    s_axi_arlock  = '0;
    s_axi_arcache = '0;
    s_axi_arprot  = '0;
    s_axi_arqos   = '0;
    s_axi_aruser  = '0;
    s_axi_rready  = '1;
    m_axi_awready = '1;
    m_axi_wready  = '1;
    m_axi_bvalid  = '0;
    m_axi_bid     = '0;
    m_axi_bresp   = '0;
    m_axi_arready = '1;
    m_axi_rvalid  = '0;
    m_axi_rid     = '0;
    m_axi_rdata   = '0;
    m_axi_rresp   = '0;
    m_axi_rlast   = '0;
    qacceptn      = '1;
    qdeny         = '0;
    psel          = 1'b0;
    penable       = 1'b0;
    pwrite        = 1'b0;
    paddr         = '0;
    pwdata        = '0;
    pstrb         = '0;
    pprot         = '0;
  end

  // control outputs
  logic [NUM_PORTS-1:0] up_handshakes;
  logic [NUM_MEM_PORTS-1:0] down_handshakes;
  assign up_handshakes = s_axi_awready | s_axi_wready | s_axi_bvalid | s_axi_arready | s_axi_rvalid;
  assign down_handshakes = m_axi_awvalid | m_axi_wvalid | m_axi_bready | m_axi_arvalid | m_axi_rready;

  function automatic bit controls_unknown();
    return $isunknown(
        {
          s_axi_awready,
          s_axi_wready,
          s_axi_bvalid,
          s_axi_arready,
          s_axi_rvalid,
          m_axi_awvalid,
          m_axi_wvalid,
          m_axi_bready,
          m_axi_arvalid,
          m_axi_rready,
          qreqn,
          qactive,
          prdata,
          pready,
          pslverr,
          irq
        }
    );
  endfunction

  task automatic report_controls(input string when);
    $display("%s: awready %b wready %b bvalid %b arready %b rvalid %b", when, s_axi_awready,
             s_axi_wready, s_axi_bvalid, s_axi_arready, s_axi_rvalid);
    $display("%s: m awvalid %b wvalid %b bready %b arvalid %b rready %b", when, m_axi_awvalid,
             m_axi_wvalid, m_axi_bready, m_axi_arvalid, m_axi_rready);
    $display("%s: qreqn %b qactive %b prdata %h pready %b pslverr %b irq %b", when, qreqn, qactive,
             prdata, pready, pslverr, irq);
  endtask

  // Every register starts unknown. After the first edge in reset the control outputs must be known and no
  // port may offer a transfer, and they must stay known once reset ends.
  int unsigned errors;

  initial begin
    errors = 0;
    clk = 1'b0;
    rst_n = 1'b0;
    for (int cycle = 0; cycle < ResetCycles + WatchCycles; cycle++) begin
      #5 clk = 1'b1;
      #5 clk = 1'b0;
      if (cycle == ResetCycles - 1) begin
        rst_n = 1'b1;
      end
      if (controls_unknown()) begin
        if (errors == 0) begin
          report_controls($sformatf("cycle %0d", cycle));
        end
        errors++;
      end
      if (!rst_n && ((|up_handshakes) || (|down_handshakes) || pready)) begin
        $error("cycle %0d: a port offers a transfer in reset", cycle);
        errors++;
      end
    end
    report_controls("end");
    if (errors != 0) begin
      $error("%0d cycles with an unknown control output or a transfer in reset", errors);
    end else begin
      $display(
          "PASS x_reset: control outputs known from the first edge in reset through %0d cycles after it",
          WatchCycles);
    end
    $finish;
  end

endmodule
