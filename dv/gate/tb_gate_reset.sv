`timescale 1ns / 1ps
`include "hf_defs.vh"

module tb_gate_reset;

  localparam integer ClockHalf = 5;
  localparam [31:0] IdValue = 32'h4846_0001;
  localparam [11:0] AddrId = 12'h000;
  localparam [11:0] AddrStatus = 12'h010;
  localparam [63:0] ResetPc = 64'h0000_0000_8000_0040;
  localparam integer MaxReports = 20;

  // rst_n low for this many rising edges, then outputs checked for after_cycles more
  integer reset_cycles;
  integer after_cycles;

  reg clk;
  reg rst_n;

  wire [`HF_DEC_W-1:0] m_uop_valid;
  wire [`HF_DEC_W*`HF_UOP_W-1:0] m_uop_data;
  wire s_fence_ready;
  wire m_ptw_req_valid;
  wire m_ptw_req_id;
  wire [`HF_VPN_W-1:0] m_ptw_req_vpn;
  wire m_axi_arvalid;
  wire [`HF_AXI_ID_W-1:0] m_axi_arid;
  wire [`HF_PA_W-1:0] m_axi_araddr;
  wire [7:0] m_axi_arlen;
  wire [2:0] m_axi_arsize;
  wire [1:0] m_axi_arburst;
  wire [3:0] m_axi_arcache;
  wire [2:0] m_axi_arprot;
  wire m_axi_rready;
  wire [31:0] s_apb_prdata;
  wire s_apb_pready;
  wire s_apb_pslverr;

  reg s_apb_psel;
  reg s_apb_penable;
  reg [11:0] s_apb_paddr;

  hf_ifu u_ifu (
      .clk(clk),
      .rst_n(rst_n),
      .reset_pc(ResetPc),
      .m_uop_valid(m_uop_valid),
      .m_uop_ready(1'b1),
      .m_uop_data(m_uop_data),
      .s_redirect_valid(1'b0),
      .s_redirect_kind({`HF_RDK_W{1'b0}}),
      .s_redirect_ptr({`HF_FTQ_PTR_W{1'b0}}),
      .s_redirect_offset({`HF_OFF_W{1'b0}}),
      .s_redirect_rvc(1'b0),
      .s_redirect_first(1'b0),
      .s_redirect_cfi({`HF_CFI_W{1'b0}}),
      .s_redirect_taken(1'b0),
      .s_redirect_target(64'd0),
      .s_commit_valid(1'b0),
      .s_commit_ptr({`HF_FTQ_PTR_W{1'b0}}),
      .s_fence_valid(1'b0),
      .s_fence_ready(s_fence_ready),
      .s_fence_kind(1'b0),
      .s_fence_addr_valid(1'b0),
      .s_fence_addr(64'd0),
      .s_fence_asid_valid(1'b0),
      .s_fence_asid({`HF_ASID_W{1'b0}}),
      .priv(`HF_PRIV_M),
      .satp(64'd0),
      .context_switch(1'b0),
      .m_ptw_req_valid(m_ptw_req_valid),
      .m_ptw_req_ready(1'b1),
      .m_ptw_req_id(m_ptw_req_id),
      .m_ptw_req_vpn(m_ptw_req_vpn),
      .s_ptw_rsp_valid(1'b0),
      .s_ptw_rsp_id(1'b0),
      .s_ptw_rsp_status(2'd0),
      .s_ptw_rsp_level(2'd0),
      .s_ptw_rsp_pte(64'd0),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(1'b1),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_rvalid(1'b0),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid({`HF_AXI_ID_W{1'b0}}),
      .m_axi_rdata({`HF_AXI_DATA_W{1'b0}}),
      .m_axi_rresp(2'd0),
      .m_axi_rlast(1'b0),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(1'b0),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(32'd0),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr)
  );

  integer cycle;
  integer errors;
  integer reports;
  integer bursts;
  integer reset_pc_bursts;

  task report(input string what);
    begin
      errors = errors + 1;
      if (reports < MaxReports) $display("ERROR cycle %0d: %0s", cycle, what);
      reports = reports + 1;
    end
  endtask

  task known(input string name, input value_known);
    begin
      if (!value_known) report({name, " is not 0 or 1"});
    end
  endtask

  // control outputs
  task check_control;
    begin
      known("m_uop_valid", ^m_uop_valid !== 1'bx);
      known("s_fence_ready", ^s_fence_ready !== 1'bx);
      known("m_ptw_req_valid", ^m_ptw_req_valid !== 1'bx);
      known("m_axi_arvalid", ^m_axi_arvalid !== 1'bx);
      known("m_axi_rready", ^m_axi_rready !== 1'bx);
      known("s_apb_pready", ^s_apb_pready !== 1'bx);
      known("s_apb_pslverr", ^s_apb_pslverr !== 1'bx);
    end
  endtask

  // the ports that must be low while rst_n is low
  task check_quiet;
    begin
      if (m_uop_valid !== {`HF_DEC_W{1'b0}}) report("m_uop_valid not low in reset");
      if (m_axi_arvalid !== 1'b0) report("m_axi_arvalid not low in reset");
      if (m_ptw_req_valid !== 1'b0) report("m_ptw_req_valid not low in reset");
      if (s_fence_ready !== 1'b0) report("s_fence_ready not low in reset");
      if (s_apb_pready !== 1'b0) report("s_apb_pready not low in reset");
    end
  endtask

  // payloads of the requests in flight, and the idle values of the APB read port
  task check_after;
    begin
      if (m_axi_rready !== 1'b1) report("m_axi_rready not high out of reset");
      if (m_axi_arvalid === 1'b1) begin
        if (^{m_axi_arid, m_axi_araddr} === 1'bx) report("AR id or address unknown");
        if ({m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arcache, m_axi_arprot} !==
            {8'd3, 3'd4, 2'd1, 4'b0010, 3'b100})
          report("AR burst attributes differ from the interface");
        if (m_axi_araddr[5:0] !== 6'd0) report("AR address not 64-byte aligned");
        bursts = bursts + 1;
        if (m_axi_araddr === (ResetPc[`HF_PA_W-1:0] & ~`HF_PA_W'h3f))
          reset_pc_bursts = reset_pc_bursts + 1;
      end
      if (m_ptw_req_valid === 1'b1 && ^{m_ptw_req_id, m_ptw_req_vpn} === 1'bx)
        report("walker request id or page unknown");
      if (!(s_apb_psel && s_apb_penable) && (s_apb_prdata !== 32'd0 || s_apb_pslverr !== 1'b0))
        report("APB read data or error not zero outside the access phase");
    end
  endtask

  // one APB read, its setup phase in the cycle of the call
  task apb_read(input [11:0] address, input [31:0] mask, input [31:0] expected);
    begin
      s_apb_psel = 1'b1;
      s_apb_penable = 1'b0;
      s_apb_paddr = address;
      @(negedge clk);
      s_apb_penable = 1'b1;
      #(ClockHalf - 1);
      if (s_apb_pready !== 1'b1) report("APB pready low in the access phase");
      if (s_apb_pslverr !== 1'b0) report("APB pslverr on a mapped read");
      if ((s_apb_prdata & mask) !== expected) begin
        report("APB read data differs");
        $display("       address %h read %h, expected %h under mask %h", address, s_apb_prdata,
                 expected, mask);
      end
      @(negedge clk);
      s_apb_psel = 1'b0;
      s_apb_penable = 1'b0;
    end
  endtask

  initial begin
    clk = 1'b0;
    forever #(ClockHalf) clk = ~clk;
  end

  // every cycle is checked one time unit before its closing rising edge
  initial begin
    #(ClockHalf - 1);
    forever begin
      if (cycle < reset_cycles) begin
        check_quiet;
        if (cycle > 0) check_control;
      end else begin
        check_control;
        check_after;
      end
      #(2 * ClockHalf);
    end
  end

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 1;
    if (!$value$plusargs("after_cycles=%d", after_cycles)) after_cycles = 1200;
    cycle = 0;
    errors = 0;
    reports = 0;
    bursts = 0;
    reset_pc_bursts = 0;
    rst_n = 1'b0;
    s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;
    s_apb_paddr = 12'd0;

    // reset released at the falling edge after its last rising edge; +reset_cycles=0 leaves it
    // out, which must fail the check
    if (reset_cycles == 0) rst_n = 1'b1;
    else begin
      repeat (reset_cycles) @(posedge clk);
      @(negedge clk);
      rst_n = 1'b1;
    end

    // an APB access in the first cycle after reset, STATUS during and after the sweep
    apb_read(AddrId, 32'hffff_ffff, IdValue);
    repeat (100) @(negedge clk);
    apb_read(AddrStatus, 32'h1, 32'h1);
    while (cycle < reset_cycles + 1100) @(negedge clk);
    apb_read(AddrStatus, 32'h1, 32'h0);
    while (cycle < reset_cycles + after_cycles) @(negedge clk);

    if (reset_pc_bursts == 0) report("no AR burst for the line of reset_pc after the sweep");
    $display("gate reset: %0d reset cycles, %0d cycles after, %0d AR requests, %0d for the line of reset_pc, %0d errors",
             reset_cycles, after_cycles, bursts, reset_pc_bursts, errors);
    if (errors == 0) $display("PASS gate_reset");
    else $display("FAIL gate_reset: %0d errors", errors);
    $finish;
  end

endmodule
