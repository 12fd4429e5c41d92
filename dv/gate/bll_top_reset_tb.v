// Reset from X of the synthesized bll_top netlist
`timescale 1ns / 10ps

module bll_top_reset_tb;

  // Size of the netlist, set by make gate from the synthesis parameters
  parameter integer NUM_SLICES = 1;
  parameter integer SET_W = 10;
  parameter integer DATA_W = 128;
  parameter integer PARTID_W = 4;
  parameter integer HAS_PCTL = 0;
  parameter integer NUM_WREC = 64;

  localparam integer N = NUM_SLICES;
  localparam integer WORDS_BEAT = DATA_W / 64;
  localparam integer ResetCycles = 4;

  // The init walk takes 2^SET_W / 4 cycles and the monitor rows 256, so the
  // check runs well past the first cycle with upstream READY
  localparam integer CheckCycles = 640;
  localparam integer ApbReadCycle = 400;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg skip_reset = 1'b0;

  // Upstream inputs, idle
  reg [N*8-1:0] s_axi_awid = 0;
  reg [N*40-1:0] s_axi_awaddr = 0;
  reg [N*8-1:0] s_axi_awlen = 0;
  reg [N*3-1:0] s_axi_awsize = 0;
  reg [N*2-1:0] s_axi_awburst = 0;
  reg [N-1:0] s_axi_awlock = 0;
  reg [N*4-1:0] s_axi_awcache = 0;
  reg [N*3-1:0] s_axi_awprot = 0;
  reg [N*4-1:0] s_axi_awqos = 0;
  reg [N*8-1:0] s_axi_awuser = 0;
  reg [N-1:0] s_axi_awvalid = 0;
  reg [N*DATA_W-1:0] s_axi_wdata = 0;
  reg [N*DATA_W/8-1:0] s_axi_wstrb = 0;
  reg [N-1:0] s_axi_wlast = 0;
  reg [N-1:0] s_axi_wvalid = 0;
  reg [N-1:0] s_axi_bready = {N{1'b1}};
  reg [N*8-1:0] s_axi_arid = 0;
  reg [N*40-1:0] s_axi_araddr = 0;
  reg [N*8-1:0] s_axi_arlen = 0;
  reg [N*3-1:0] s_axi_arsize = 0;
  reg [N*2-1:0] s_axi_arburst = 0;
  reg [N-1:0] s_axi_arlock = 0;
  reg [N*4-1:0] s_axi_arcache = 0;
  reg [N*3-1:0] s_axi_arprot = 0;
  reg [N*4-1:0] s_axi_arqos = 0;
  reg [N*8-1:0] s_axi_aruser = 0;
  reg [N-1:0] s_axi_arvalid = 0;
  reg [N-1:0] s_axi_rready = {N{1'b1}};

  // Memory inputs, idle and ready
  reg [N-1:0] m_axi_awready = {N{1'b1}};
  reg [N-1:0] m_axi_wready = {N{1'b1}};
  reg [N*6-1:0] m_axi_bid = 0;
  reg [N*2-1:0] m_axi_bresp = 0;
  reg [N-1:0] m_axi_bvalid = 0;
  reg [N-1:0] m_axi_arready = {N{1'b1}};
  reg [N*6-1:0] m_axi_rid = 0;
  reg [N*DATA_W-1:0] m_axi_rdata = 0;
  reg [N*2-1:0] m_axi_rresp = 0;
  reg [N*WORDS_BEAT-1:0] m_axi_ruser = 0;
  reg [N-1:0] m_axi_rlast = 0;
  reg [N-1:0] m_axi_rvalid = 0;

  // APB and sideband inputs
  reg s_apb_psel = 1'b0;
  reg s_apb_penable = 1'b0;
  reg s_apb_pwrite = 1'b0;
  reg [19:0] s_apb_paddr = 20'd0;
  reg [31:0] s_apb_pwdata = 32'd0;
  reg [3:0] s_apb_pstrb = 4'd0;
  reg [2:0] s_apb_pprot = 3'd0;
  reg s_inst_valid = 1'b0;
  reg [4:0] s_inst_partid = 5'd0;
  reg [15:0] s_inst_count = 16'd0;

  // Outputs
  wire [N-1:0] s_axi_awready;
  wire [N-1:0] s_axi_wready;
  wire [N*8-1:0] s_axi_bid;
  wire [N*2-1:0] s_axi_bresp;
  wire [N-1:0] s_axi_bvalid;
  wire [N-1:0] s_axi_arready;
  wire [N*8-1:0] s_axi_rid;
  wire [N*DATA_W-1:0] s_axi_rdata;
  wire [N*2-1:0] s_axi_rresp;
  wire [N-1:0] s_axi_rlast;
  wire [N-1:0] s_axi_rvalid;
  wire [N*6-1:0] m_axi_awid;
  wire [N*40-1:0] m_axi_awaddr;
  wire [N*8-1:0] m_axi_awlen;
  wire [N*3-1:0] m_axi_awsize;
  wire [N*2-1:0] m_axi_awburst;
  wire [N-1:0] m_axi_awlock;
  wire [N*4-1:0] m_axi_awcache;
  wire [N*3-1:0] m_axi_awprot;
  wire [N*4-1:0] m_axi_awqos;
  wire [N*8-1:0] m_axi_awuser;
  wire [N-1:0] m_axi_awvalid;
  wire [N*DATA_W-1:0] m_axi_wdata;
  wire [N*DATA_W/8-1:0] m_axi_wstrb;
  wire [N*WORDS_BEAT-1:0] m_axi_wuser;
  wire [N-1:0] m_axi_wlast;
  wire [N-1:0] m_axi_wvalid;
  wire [N-1:0] m_axi_bready;
  wire [N*6-1:0] m_axi_arid;
  wire [N*40-1:0] m_axi_araddr;
  wire [N*8-1:0] m_axi_arlen;
  wire [N*3-1:0] m_axi_arsize;
  wire [N*2-1:0] m_axi_arburst;
  wire [N-1:0] m_axi_arlock;
  wire [N*4-1:0] m_axi_arcache;
  wire [N*3-1:0] m_axi_arprot;
  wire [N*4-1:0] m_axi_arqos;
  wire [N*8-1:0] m_axi_aruser;
  wire [N-1:0] m_axi_arvalid;
  wire [N-1:0] m_axi_rready;
  wire [31:0] s_apb_prdata;
  wire s_apb_pready;
  wire s_apb_pslverr;
  wire irq;

  bll_top u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axi_awid(s_axi_awid),
      .s_axi_awaddr(s_axi_awaddr),
      .s_axi_awlen(s_axi_awlen),
      .s_axi_awsize(s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awlock(s_axi_awlock),
      .s_axi_awcache(s_axi_awcache),
      .s_axi_awprot(s_axi_awprot),
      .s_axi_awqos(s_axi_awqos),
      .s_axi_awuser(s_axi_awuser),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata(s_axi_wdata),
      .s_axi_wstrb(s_axi_wstrb),
      .s_axi_wlast(s_axi_wlast),
      .s_axi_wvalid(s_axi_wvalid),
      .s_axi_wready(s_axi_wready),
      .s_axi_bid(s_axi_bid),
      .s_axi_bresp(s_axi_bresp),
      .s_axi_bvalid(s_axi_bvalid),
      .s_axi_bready(s_axi_bready),
      .s_axi_arid(s_axi_arid),
      .s_axi_araddr(s_axi_araddr),
      .s_axi_arlen(s_axi_arlen),
      .s_axi_arsize(s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arlock(s_axi_arlock),
      .s_axi_arcache(s_axi_arcache),
      .s_axi_arprot(s_axi_arprot),
      .s_axi_arqos(s_axi_arqos),
      .s_axi_aruser(s_axi_aruser),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid(s_axi_rid),
      .s_axi_rdata(s_axi_rdata),
      .s_axi_rresp(s_axi_rresp),
      .s_axi_rlast(s_axi_rlast),
      .s_axi_rvalid(s_axi_rvalid),
      .s_axi_rready(s_axi_rready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock(m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awqos(m_axi_awqos),
      .m_axi_awuser(m_axi_awuser),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wuser(m_axi_wuser),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock(m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arqos(m_axi_arqos),
      .m_axi_aruser(m_axi_aruser),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_ruser(m_axi_ruser),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_pstrb(s_apb_pstrb),
      .s_apb_pprot(s_apb_pprot),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .s_inst_valid(s_inst_valid),
      .s_inst_partid(s_inst_partid),
      .s_inst_count(s_inst_count),
      .irq(irq)
  );

  always #5 clk = !clk;

  // Control outputs: every VALID and READY, PREADY, PSLVERR and the interrupt
  wire [N*5-1:0] upstream_control = {s_axi_awready, s_axi_wready, s_axi_bvalid, s_axi_arready,
                                     s_axi_rvalid};
  wire [N*5-1:0] memory_control = {m_axi_awvalid, m_axi_wvalid, m_axi_bready, m_axi_arvalid,
                                   m_axi_rready};
  wire [2:0] register_control = {s_apb_pready, s_apb_pslverr, irq};
  wire [N*5+N*5+2:0] control = {upstream_control, memory_control, register_control};

  // BRESP, RRESP, RLAST and WLAST are payload, and the RTL leaves them X while
  // their VALID is low, so each is checked in the cycles its VALID is high
  reg [N-1:0] response_unknown;
  integer slice;
  always @(*) begin
    for (slice = 0; slice < N; slice = slice + 1) begin
      response_unknown[slice] =
          (s_axi_bvalid[slice] && ^s_axi_bresp[slice*2+:2] === 1'bx) ||
          (s_axi_rvalid[slice] && ^{s_axi_rresp[slice*2+:2], s_axi_rlast[slice]} === 1'bx) ||
          (m_axi_wvalid[slice] && m_axi_wlast[slice] === 1'bx);
    end
  end

  task report_unknown;
    begin
      $display("  s_axi awready wready bvalid arready rvalid: %b", upstream_control);
      $display("  s_axi bresp rresp rlast: %b %b %b", s_axi_bresp, s_axi_rresp, s_axi_rlast);
      $display("  m_axi awvalid wvalid bready arvalid rready: %b, wlast %b", memory_control,
               m_axi_wlast);
      $display("  s_apb_pready s_apb_pslverr irq: %b", register_control);
    end
  endtask

  integer cycle;
  integer ready_cycle;
  initial begin
    // With +skip_reset rst_n is never asserted and the check must fail
    skip_reset = $test$plusargs("skip_reset");
    rst_n = skip_reset;
    ready_cycle = -1;
    repeat (ResetCycles) @(posedge clk);
    #1 rst_n = 1'b1;

    // Control outputs sampled between edges, from the first cycle out of reset
    for (cycle = 0; cycle < CheckCycles; cycle = cycle + 1) begin
      @(negedge clk);
      if (^control === 1'bx || |response_unknown !== 1'b0) begin
        $display("FAIL: control outputs of bll_top unknown %0d cycles after reset", cycle);
        report_unknown;
        $fatal(1);
      end
      if (ready_cycle < 0 && (&s_axi_arready)) begin
        ready_cycle = cycle;
      end
    end
    if (ready_cycle < 0) begin
      $display("FAIL: upstream ARREADY still low %0d cycles after reset", CheckCycles);
      $fatal(1);
    end
    $display("PASS: bll_top control outputs known for %0d cycles after reset, ARREADY from cycle %0d",
             CheckCycles, ready_cycle);
    $finish;
  end

  // One APB read of STATUS after the walk, so that PREADY and PSLVERR move
  initial begin
    repeat (ResetCycles + ApbReadCycle) @(posedge clk);
    #1 s_apb_paddr = 20'h00008;
    s_apb_psel = 1'b1;
    @(posedge clk);
    #1 s_apb_penable = 1'b1;
    @(posedge clk);
    while (s_apb_pready !== 1'b1) @(posedge clk);
    $display("STATUS reads %h", s_apb_prdata);
    #1 s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;
  end

endmodule
