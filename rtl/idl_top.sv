module idl_top
  import idl_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 16,
    parameter int unsigned SETS = 1024
) (
    input logic clk,
    input logic rst_n,

    // upstream AXI4 slave ports, write address
    input  logic [NUM_PORTS-1:0]                 s_axi_awvalid,
    output logic [NUM_PORTS-1:0]                 s_axi_awready,
    input  logic [NUM_PORTS-1:0][  AXI_ID_W-1:0] s_axi_awid,
    input  logic [NUM_PORTS-1:0][    ADDR_W-1:0] s_axi_awaddr,
    input  logic [NUM_PORTS-1:0][ AXI_LEN_W-1:0] s_axi_awlen,
    input  logic [NUM_PORTS-1:0][AXI_SIZE_W-1:0] s_axi_awsize,
    input  logic [NUM_PORTS-1:0][AXI_BURST_W-1:0] s_axi_awburst,
    input  logic [NUM_PORTS-1:0]                 s_axi_awlock,
    input  logic [NUM_PORTS-1:0][           3:0] s_axi_awcache,
    input  logic [NUM_PORTS-1:0][           2:0] s_axi_awprot,
    input  logic [NUM_PORTS-1:0][           3:0] s_axi_awqos,
    input  logic [NUM_PORTS-1:0][    PART_W-1:0] s_axi_awuser,
    input  logic [NUM_PORTS-1:0][AXI_ATOP_W-1:0] s_axi_awatop,

    // write data
    input  logic [NUM_PORTS-1:0]                s_axi_wvalid,
    output logic [NUM_PORTS-1:0]                s_axi_wready,
    input  logic [NUM_PORTS-1:0][UP_DATA_W-1:0] s_axi_wdata,
    input  logic [NUM_PORTS-1:0][UP_STRB_W-1:0] s_axi_wstrb,
    input  logic [NUM_PORTS-1:0]                s_axi_wlast,

    // write response
    output logic [NUM_PORTS-1:0]                 s_axi_bvalid,
    input  logic [NUM_PORTS-1:0]                 s_axi_bready,
    output logic [NUM_PORTS-1:0][  AXI_ID_W-1:0] s_axi_bid,
    output logic [NUM_PORTS-1:0][AXI_RESP_W-1:0] s_axi_bresp,

    // read address
    input  logic [NUM_PORTS-1:0]                  s_axi_arvalid,
    output logic [NUM_PORTS-1:0]                  s_axi_arready,
    input  logic [NUM_PORTS-1:0][   AXI_ID_W-1:0] s_axi_arid,
    input  logic [NUM_PORTS-1:0][     ADDR_W-1:0] s_axi_araddr,
    input  logic [NUM_PORTS-1:0][  AXI_LEN_W-1:0] s_axi_arlen,
    input  logic [NUM_PORTS-1:0][ AXI_SIZE_W-1:0] s_axi_arsize,
    input  logic [NUM_PORTS-1:0][AXI_BURST_W-1:0] s_axi_arburst,
    input  logic [NUM_PORTS-1:0]                  s_axi_arlock,
    input  logic [NUM_PORTS-1:0][            3:0] s_axi_arcache,
    input  logic [NUM_PORTS-1:0][            2:0] s_axi_arprot,
    input  logic [NUM_PORTS-1:0][            3:0] s_axi_arqos,
    input  logic [NUM_PORTS-1:0][     PART_W-1:0] s_axi_aruser,

    // read data
    output logic [NUM_PORTS-1:0]                 s_axi_rvalid,
    input  logic [NUM_PORTS-1:0]                 s_axi_rready,
    output logic [NUM_PORTS-1:0][  AXI_ID_W-1:0] s_axi_rid,
    output logic [NUM_PORTS-1:0][ UP_DATA_W-1:0] s_axi_rdata,
    output logic [NUM_PORTS-1:0][AXI_RESP_W-1:0] s_axi_rresp,
    output logic [NUM_PORTS-1:0]                 s_axi_rlast,

    // downstream AXI4 master ports, write address
    output logic [NUM_MEM_PORTS-1:0]                  m_axi_awvalid,
    input  logic [NUM_MEM_PORTS-1:0]                  m_axi_awready,
    output logic [NUM_MEM_PORTS-1:0][   MEM_ID_W-1:0] m_axi_awid,
    output logic [NUM_MEM_PORTS-1:0][     ADDR_W-1:0] m_axi_awaddr,
    output logic [NUM_MEM_PORTS-1:0][  AXI_LEN_W-1:0] m_axi_awlen,
    output logic [NUM_MEM_PORTS-1:0][ AXI_SIZE_W-1:0] m_axi_awsize,
    output logic [NUM_MEM_PORTS-1:0][AXI_BURST_W-1:0] m_axi_awburst,
    output logic [NUM_MEM_PORTS-1:0][            3:0] m_axi_awcache,
    output logic [NUM_MEM_PORTS-1:0][            2:0] m_axi_awprot,
    output logic [NUM_MEM_PORTS-1:0]                  m_axi_awuser,

    // write data
    output logic [NUM_MEM_PORTS-1:0]                 m_axi_wvalid,
    input  logic [NUM_MEM_PORTS-1:0]                 m_axi_wready,
    output logic [NUM_MEM_PORTS-1:0][MEM_DATA_W-1:0] m_axi_wdata,
    output logic [NUM_MEM_PORTS-1:0][MEM_STRB_W-1:0] m_axi_wstrb,
    output logic [NUM_MEM_PORTS-1:0]                 m_axi_wlast,

    // write response
    input  logic [NUM_MEM_PORTS-1:0]                 m_axi_bvalid,
    output logic [NUM_MEM_PORTS-1:0]                 m_axi_bready,
    input  logic [NUM_MEM_PORTS-1:0][  MEM_ID_W-1:0] m_axi_bid,
    input  logic [NUM_MEM_PORTS-1:0][AXI_RESP_W-1:0] m_axi_bresp,

    // read address
    output logic [NUM_MEM_PORTS-1:0]                  m_axi_arvalid,
    input  logic [NUM_MEM_PORTS-1:0]                  m_axi_arready,
    output logic [NUM_MEM_PORTS-1:0][   MEM_ID_W-1:0] m_axi_arid,
    output logic [NUM_MEM_PORTS-1:0][     ADDR_W-1:0] m_axi_araddr,
    output logic [NUM_MEM_PORTS-1:0][  AXI_LEN_W-1:0] m_axi_arlen,
    output logic [NUM_MEM_PORTS-1:0][ AXI_SIZE_W-1:0] m_axi_arsize,
    output logic [NUM_MEM_PORTS-1:0][AXI_BURST_W-1:0] m_axi_arburst,
    output logic [NUM_MEM_PORTS-1:0][            3:0] m_axi_arcache,
    output logic [NUM_MEM_PORTS-1:0][            2:0] m_axi_arprot,

    // read data
    input  logic [NUM_MEM_PORTS-1:0]                 m_axi_rvalid,
    output logic [NUM_MEM_PORTS-1:0]                 m_axi_rready,
    input  logic [NUM_MEM_PORTS-1:0][  MEM_ID_W-1:0] m_axi_rid,
    input  logic [NUM_MEM_PORTS-1:0][MEM_DATA_W-1:0] m_axi_rdata,
    input  logic [NUM_MEM_PORTS-1:0][AXI_RESP_W-1:0] m_axi_rresp,
    input  logic [NUM_MEM_PORTS-1:0]                 m_axi_rlast,

    // Q-channels, one per slice
    output logic [NUM_SLICES-1:0] qreqn,
    output logic [NUM_SLICES-1:0] qactive,
    input  logic [NUM_SLICES-1:0] qacceptn,
    input  logic [NUM_SLICES-1:0] qdeny,

    // APB register port
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [           3:0] pstrb,
    input  logic [           2:0] pprot,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    output logic irq
);

  localparam int unsigned MemReqs = NUM_SLICES * NUM_MEM_PORTS;
  localparam int unsigned HoldIdxW = $clog2(MAX_HOLD_QUEUES);

  // unit connections
  idl_cfg_if cfg ();
  idl_line_req_if port_req[NUM_PORTS] ();
  idl_line_rsp_if port_rsp[NUM_PORTS] ();
  idl_line_req_if hold_in[MAX_HOLD_QUEUES] ();
  idl_line_req_if hold_req[MAX_HOLD_QUEUES] ();
  idl_bucket_ctl_if bucket_ctl ();
  idl_line_req_if slice_req[NUM_SLICES] ();
  idl_line_rsp_if slice_rsp[NUM_SLICES] ();
  idl_retire_if slice_retire[NUM_SLICES] ();
  idl_mem_req_if mem_rd[MemReqs] ();
  idl_mem_req_if mem_wr[MemReqs] ();
  idl_mem_rsp_if mem_rsp[NUM_SLICES] ();
  idl_event_if slice_events[NUM_SLICES] ();
  idl_slice_ctl_if slice_ctl[NUM_SLICES] ();

  bucket_t [NUM_PORTS-1:0] lookup_bucket;
  slice_idx_t [NUM_PORTS-1:0] lookup_slice;
  logic [NUM_PORTS-1:0] lookup_held;
  logic [NUM_PORTS-1:0][HoldIdxW-1:0] lookup_queue;
  logic [NUM_PORTS-1:0] lookup_wait;
  logic [NUM_PORTS-1:0] inc_valid;
  bucket_t [NUM_PORTS-1:0] inc_bucket;
  logic [NUM_PORTS-1:0] bound_valid;
  logic [NUM_PORTS-1:0][HoldIdxW-1:0] bound_queue;
  logic [MAX_HOLD_QUEUES-1:0] hold_depart;
  logic [MAX_HOLD_QUEUES-1:0] hold_arrive;
  logic [MAX_HOLD_QUEUES-1:0] hold_empty;
  logic [MAX_HOLD_QUEUES-1:0] hold_next_valid;
  line_req_t hold_next_req[MAX_HOLD_QUEUES];
  logic [MAX_HOLD_QUEUES-1:0] hold_flipped;
  slice_idx_t [MAX_HOLD_QUEUES-1:0] hold_slice;
  logic [NUM_SLICES-1:0] slice_powered;
  logic [NUM_SLICES-1:0] slice_usage_access;
  logic [NUM_SLICES-1:0] slice_draining;
  way_mask_t part_mask[NUM_PARTITIONS];
  logic drain_share_enable;
  logic [3:0] drain_share;
  logic [7:0] drain_reserve;
  logic [MAX_SLICES-1:0] rsv_enable;
  idl_reconfig_regs_if reconfig_regs ();

  logic mem_write_error;
  logic mem_read_error;
  logic mem_error_valid;
  logic mem_error_read;
  line_addr_t mem_error_line;
  slice_idx_t mem_error_slice;
  mem_port_idx_t mem_error_port;

  // upstream ports
  for (genvar port = 0; port < NUM_PORTS; port++) begin : gen_port
    idl_ingress #(
        .PORT_INDEX(port)
    ) u_ingress (
        .clk          (clk),
        .rst_n        (rst_n),
        .s_axi_awvalid(s_axi_awvalid[port]),
        .s_axi_awready(s_axi_awready[port]),
        .s_axi_awid   (s_axi_awid[port]),
        .s_axi_awaddr (s_axi_awaddr[port]),
        .s_axi_awlen  (s_axi_awlen[port]),
        .s_axi_awsize (s_axi_awsize[port]),
        .s_axi_awburst(s_axi_awburst[port]),
        .s_axi_awlock (s_axi_awlock[port]),
        .s_axi_awcache(s_axi_awcache[port]),
        .s_axi_awprot (s_axi_awprot[port]),
        .s_axi_awqos  (s_axi_awqos[port]),
        .s_axi_awuser (s_axi_awuser[port]),
        .s_axi_awatop (s_axi_awatop[port]),
        .s_axi_wvalid (s_axi_wvalid[port]),
        .s_axi_wready (s_axi_wready[port]),
        .s_axi_wdata  (s_axi_wdata[port]),
        .s_axi_wstrb  (s_axi_wstrb[port]),
        .s_axi_wlast  (s_axi_wlast[port]),
        .s_axi_bvalid (s_axi_bvalid[port]),
        .s_axi_bready (s_axi_bready[port]),
        .s_axi_bid    (s_axi_bid[port]),
        .s_axi_bresp  (s_axi_bresp[port]),
        .s_axi_arvalid(s_axi_arvalid[port]),
        .s_axi_arready(s_axi_arready[port]),
        .s_axi_arid   (s_axi_arid[port]),
        .s_axi_araddr (s_axi_araddr[port]),
        .s_axi_arlen  (s_axi_arlen[port]),
        .s_axi_arsize (s_axi_arsize[port]),
        .s_axi_arburst(s_axi_arburst[port]),
        .s_axi_arlock (s_axi_arlock[port]),
        .s_axi_arcache(s_axi_arcache[port]),
        .s_axi_arprot (s_axi_arprot[port]),
        .s_axi_arqos  (s_axi_arqos[port]),
        .s_axi_aruser (s_axi_aruser[port]),
        .s_axi_rvalid (s_axi_rvalid[port]),
        .s_axi_rready (s_axi_rready[port]),
        .s_axi_rid    (s_axi_rid[port]),
        .s_axi_rdata  (s_axi_rdata[port]),
        .s_axi_rresp  (s_axi_rresp[port]),
        .s_axi_rlast  (s_axi_rlast[port]),
        .line_req     (port_req[port]),
        .line_rsp     (port_rsp[port])
    );
  end

  // bucket map, hold queues and crossbars
  idl_bucket_map #(
      .NUM_SLICES(NUM_SLICES)
  ) u_bucket_map (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctl            (bucket_ctl),
      .lookup_bucket  (lookup_bucket),
      .lookup_slice   (lookup_slice),
      .lookup_held    (lookup_held),
      .lookup_queue   (lookup_queue),
      .lookup_wait    (lookup_wait),
      .port_inc_valid (inc_valid),
      .port_inc_bucket(inc_bucket),
      .bound_valid    (bound_valid),
      .bound_queue    (bound_queue),
      .hold_depart    (hold_depart),
      .hold_arrive    (hold_arrive),
      .hold_empty     (hold_empty),
      .hold_flipped   (hold_flipped),
      .hold_slice     (hold_slice),
      .slice_retire   (slice_retire)
  );

  for (genvar hold = 0; hold < MAX_HOLD_QUEUES; hold++) begin : gen_hold
    idl_hold_queue u_hold_queue (
        .clk       (clk),
        .rst_n     (rst_n),
        .push      (hold_in[hold]),
        .pop       (hold_req[hold]),
        .next_valid(hold_next_valid[hold]),
        .next_req  (hold_next_req[hold]),
        .flipped   (hold_flipped[hold]),
        .empty     (hold_empty[hold])
    );
  end

  idl_xbar_req #(
      .NUM_SLICES(NUM_SLICES)
  ) u_xbar_req (
      .clk            (clk),
      .rst_n          (rst_n),
      .port_req       (port_req),
      .lookup_bucket  (lookup_bucket),
      .lookup_slice   (lookup_slice),
      .lookup_held    (lookup_held),
      .lookup_queue   (lookup_queue),
      .lookup_wait    (lookup_wait),
      .inc_valid      (inc_valid),
      .inc_bucket     (inc_bucket),
      .bound_valid    (bound_valid),
      .bound_queue    (bound_queue),
      .hold_in        (hold_in),
      .hold_req       (hold_req),
      .hold_next_valid(hold_next_valid),
      .hold_next_req  (hold_next_req),
      .hold_slice     (hold_slice),
      .hold_depart    (hold_depart),
      .hold_arrive    (hold_arrive),
      .slice_req      (slice_req)
  );

  idl_xbar_rsp #(
      .NUM_SLICES(NUM_SLICES)
  ) u_xbar_rsp (
      .clk      (clk),
      .rst_n    (rst_n),
      .slice_rsp(slice_rsp),
      .port_rsp (port_rsp)
  );

  // configuration broadcast
  assign cfg.alloc_mask = part_mask;
  assign cfg.draining = bucket_ctl.draining;
  assign cfg.rsv_enable = rsv_enable;
  assign cfg.drain_share_enable = drain_share_enable;
  assign cfg.drain_share = drain_share;
  assign cfg.drain_reserve = drain_reserve;
  assign cfg.slice_draining = MAX_SLICES'(slice_draining);

  // reconfiguration controller with the Q-channels
  idl_reconfig #(
      .NUM_SLICES(NUM_SLICES)
  ) u_reconfig (
      .clk           (clk),
      .rst_n         (rst_n),
      .bucket_ctl    (bucket_ctl),
      .slice_ctl     (slice_ctl),
      .regs          (reconfig_regs),
      .usage_access  (slice_usage_access),
      .powered       (slice_powered),
      .slice_draining(slice_draining),
      .qreqn         (qreqn),
      .qactive       (qactive),
      .qacceptn      (qacceptn),
      .qdeny         (qdeny)
  );

  // slices
  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : gen_slice
    idl_mem_req_if slice_mem_rd[NUM_MEM_PORTS] ();
    idl_mem_req_if slice_mem_wr[NUM_MEM_PORTS] ();

    idl_slice #(
        .SETS (SETS),
        .SLICE(slice)
    ) u_slice (
        .clk          (clk),
        .rst_n        (rst_n),
        .powered      (slice_powered[slice]),
        .line_req     (slice_req[slice]),
        .line_rsp     (slice_rsp[slice]),
        .retire_report(slice_retire[slice]),
        .mem_rd       (slice_mem_rd),
        .mem_wr       (slice_mem_wr),
        .mem_rsp      (mem_rsp[slice]),
        .cfg          (cfg),
        .events       (slice_events[slice]),
        .ctl          (slice_ctl[slice]),
        .usage_access (slice_usage_access[slice])
    );

    for (genvar mport = 0; mport < NUM_MEM_PORTS; mport++) begin : gen_mem_req
      assign mem_rd[slice*NUM_MEM_PORTS+mport].valid = slice_mem_rd[mport].valid;
      assign mem_rd[slice*NUM_MEM_PORTS+mport].req = slice_mem_rd[mport].req;
      assign slice_mem_rd[mport].ready = mem_rd[slice*NUM_MEM_PORTS+mport].ready;
      assign mem_wr[slice*NUM_MEM_PORTS+mport].valid = slice_mem_wr[mport].valid;
      assign mem_wr[slice*NUM_MEM_PORTS+mport].req = slice_mem_wr[mport].req;
      assign slice_mem_wr[mport].ready = mem_wr[slice*NUM_MEM_PORTS+mport].ready;
    end
  end

  // memory port
  idl_mem_port #(
      .NUM_SLICES(NUM_SLICES)
  ) u_mem_port (
      .clk            (clk),
      .rst_n          (rst_n),
      .rd_in          (mem_rd),
      .wr_in          (mem_wr),
      .rsp_out        (mem_rsp),
      .cfg            (cfg),
      .m_axi_awvalid  (m_axi_awvalid),
      .m_axi_awready  (m_axi_awready),
      .m_axi_awid     (m_axi_awid),
      .m_axi_awaddr   (m_axi_awaddr),
      .m_axi_awlen    (m_axi_awlen),
      .m_axi_awsize   (m_axi_awsize),
      .m_axi_awburst  (m_axi_awburst),
      .m_axi_awcache  (m_axi_awcache),
      .m_axi_awprot   (m_axi_awprot),
      .m_axi_awuser   (m_axi_awuser),
      .m_axi_wvalid   (m_axi_wvalid),
      .m_axi_wready   (m_axi_wready),
      .m_axi_wdata    (m_axi_wdata),
      .m_axi_wstrb    (m_axi_wstrb),
      .m_axi_wlast    (m_axi_wlast),
      .m_axi_bvalid   (m_axi_bvalid),
      .m_axi_bready   (m_axi_bready),
      .m_axi_bid      (m_axi_bid),
      .m_axi_bresp    (m_axi_bresp),
      .m_axi_arvalid  (m_axi_arvalid),
      .m_axi_arready  (m_axi_arready),
      .m_axi_arid     (m_axi_arid),
      .m_axi_araddr   (m_axi_araddr),
      .m_axi_arlen    (m_axi_arlen),
      .m_axi_arsize   (m_axi_arsize),
      .m_axi_arburst  (m_axi_arburst),
      .m_axi_arcache  (m_axi_arcache),
      .m_axi_arprot   (m_axi_arprot),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (m_axi_rready),
      .m_axi_rid      (m_axi_rid),
      .m_axi_rdata    (m_axi_rdata),
      .m_axi_rresp    (m_axi_rresp),
      .m_axi_rlast    (m_axi_rlast),
      .mem_write_error(mem_write_error),
      .mem_read_error (mem_read_error),
      .mem_error_valid(mem_error_valid),
      .mem_error_read (mem_error_read),
      .mem_error_line (mem_error_line),
      .mem_error_slice(mem_error_slice),
      .mem_error_port (mem_error_port)
  );

  // registers
  idl_regs #(
      .NUM_SLICES(NUM_SLICES)
  ) u_regs (
      .clk               (clk),
      .rst_n             (rst_n),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .paddr             (paddr),
      .pwdata            (pwdata),
      .pstrb             (pstrb),
      .pprot             (pprot),
      .prdata            (prdata),
      .pready            (pready),
      .pslverr           (pslverr),
      .irq               (irq),
      .events            (slice_events),
      .mem_write_error   (mem_write_error),
      .mem_read_error    (mem_read_error),
      .mem_error_valid   (mem_error_valid),
      .mem_error_read    (mem_error_read),
      .mem_error_line    (mem_error_line),
      .mem_error_slice   (mem_error_slice),
      .mem_error_port    (mem_error_port),
      .bucket_slice      (bucket_ctl.slice),
      .bucket_state      (bucket_ctl.state),
      .reconfig          (reconfig_regs),
      .part_mask         (part_mask),
      .drain_share_enable(drain_share_enable),
      .drain_share       (drain_share),
      .drain_reserve     (drain_reserve),
      .rsv_enable        (rsv_enable)
  );

endmodule
