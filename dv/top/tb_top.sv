`include "hf_defs.vh"

module tb_top;

  import "DPI-C" function int hf_tb_sim_errors();

  localparam int ClockHalf = 5;
  localparam bit [31:0] IdValue = 32'h4846_0001;
  localparam bit [11:0] AddrId = 12'h000;
  localparam bit [11:0] AddrConfig = 12'h004;
  localparam bit [11:0] AddrCtrl = 12'h008;
  localparam bit [11:0] AddrCmd = 12'h00c;
  localparam bit [11:0] AddrStatus = 12'h010;
  localparam bit [11:0] AddrSizes = 12'h014;
  localparam bit [11:0] AddrCounter = 12'h100;
  localparam bit [11:0] AddrUnmapped = 12'h020;

  logic clk;
  logic rst_n;
  logic [63:0] reset_pc;
  wire [1:0] priv;
  wire [63:0] satp;
  logic context_switch;

  // walker
  logic m_ptw_req_valid;
  logic m_ptw_req_ready;
  logic m_ptw_req_id;
  logic [`HF_VPN_W-1:0] m_ptw_req_vpn;
  logic s_ptw_rsp_valid;
  logic s_ptw_rsp_id;
  logic [1:0] s_ptw_rsp_status;
  logic [1:0] s_ptw_rsp_level;
  logic [63:0] s_ptw_rsp_pte;

  // axi
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [`HF_AXI_ID_W-1:0] m_axi_arid;
  logic [`HF_PA_W-1:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic m_axi_rvalid;
  logic m_axi_rready;
  logic [`HF_AXI_ID_W-1:0] m_axi_rid;
  logic [`HF_AXI_DATA_W-1:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;

  // apb
  logic s_apb_psel;
  logic s_apb_penable;
  logic s_apb_pwrite;
  logic [11:0] s_apb_paddr;
  logic [31:0] s_apb_pwdata;
  logic [31:0] s_apb_prdata;
  logic s_apb_pready;
  logic s_apb_pslverr;

  hf_tb_backend_if bif (.clk(clk));

  hf_ifu u_ifu (
      .clk(clk),
      .rst_n(rst_n),
      .reset_pc(reset_pc),
      .m_uop_valid(bif.uop_valid),
      .m_uop_ready(bif.uop_ready),
      .m_uop_data(bif.uop_data),
      .s_redirect_valid(bif.redirect_valid),
      .s_redirect_kind(bif.redirect_kind),
      .s_redirect_ptr(bif.redirect_ptr),
      .s_redirect_offset(bif.redirect_offset),
      .s_redirect_rvc(bif.redirect_rvc),
      .s_redirect_first(bif.redirect_first),
      .s_redirect_cfi(bif.redirect_cfi),
      .s_redirect_taken(bif.redirect_taken),
      .s_redirect_target(bif.redirect_target),
      .s_commit_valid(bif.commit_valid),
      .s_commit_ptr(bif.commit_ptr),
      .s_fence_valid(bif.fence_valid),
      .s_fence_ready(bif.fence_ready),
      .s_fence_kind(bif.fence_kind),
      .s_fence_addr_valid(bif.fence_addr_valid),
      .s_fence_addr(bif.fence_addr),
      .s_fence_asid_valid(bif.fence_asid_valid),
      .s_fence_asid(bif.fence_asid),
      .priv(priv),
      .satp(satp),
      .context_switch(context_switch),
      .m_ptw_req_valid(m_ptw_req_valid),
      .m_ptw_req_ready(m_ptw_req_ready),
      .m_ptw_req_id(m_ptw_req_id),
      .m_ptw_req_vpn(m_ptw_req_vpn),
      .s_ptw_rsp_valid(s_ptw_rsp_valid),
      .s_ptw_rsp_id(s_ptw_rsp_id),
      .s_ptw_rsp_status(s_ptw_rsp_status),
      .s_ptw_rsp_level(s_ptw_rsp_level),
      .s_ptw_rsp_pte(s_ptw_rsp_pte),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr)
  );

  hf_tb_axi_l2 u_l2 (
      .clk(clk),
      .rst_n(rst_n),
      .s_axi_arvalid(m_axi_arvalid),
      .s_axi_arready(m_axi_arready),
      .s_axi_arid(m_axi_arid),
      .s_axi_araddr(m_axi_araddr),
      .s_axi_arlen(m_axi_arlen),
      .s_axi_arsize(m_axi_arsize),
      .s_axi_arburst(m_axi_arburst),
      .s_axi_arcache(m_axi_arcache),
      .s_axi_arprot(m_axi_arprot),
      .s_axi_rvalid(m_axi_rvalid),
      .s_axi_rready(m_axi_rready),
      .s_axi_rid(m_axi_rid),
      .s_axi_rdata(m_axi_rdata),
      .s_axi_rresp(m_axi_rresp),
      .s_axi_rlast(m_axi_rlast)
  );

  hf_tb_ptw u_ptw (
      .clk(clk),
      .rst_n(rst_n),
      .satp(satp),
      .m_ptw_req_valid(m_ptw_req_valid),
      .m_ptw_req_ready(m_ptw_req_ready),
      .m_ptw_req_id(m_ptw_req_id),
      .m_ptw_req_vpn(m_ptw_req_vpn),
      .s_ptw_rsp_valid(s_ptw_rsp_valid),
      .s_ptw_rsp_id(s_ptw_rsp_id),
      .s_ptw_rsp_status(s_ptw_rsp_status),
      .s_ptw_rsp_level(s_ptw_rsp_level),
      .s_ptw_rsp_pte(s_ptw_rsp_pte)
  );

  assign bif.rst_n = rst_n;

  initial begin
    clk = 1'b0;
    forever #(ClockHalf) clk = ~clk;
  end

  hf_tb_scoreboard sb;
  hf_tb_backend be;
  hf_tb_gshare gshare;
  string test_name;
  string run_name;
  bit prefetch_on;
  longint unsigned tb_cycle;
  int unsigned port_errors;
  int unsigned axi_outstanding;
  int unsigned ptw_outstanding;
  longint unsigned window_allocs;
  longint unsigned window_full;

  // outstanding bursts and walks
  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      axi_outstanding <= 0;
      ptw_outstanding <= 0;
    end else begin
      axi_outstanding <= axi_outstanding + (m_axi_arvalid && m_axi_arready)
          - (m_axi_rvalid && m_axi_rready && m_axi_rlast);
      ptw_outstanding <= ptw_outstanding + (m_ptw_req_valid && m_ptw_req_ready) - s_ptw_rsp_valid;
    end
  end
  assign bif.axi_outstanding = axi_outstanding;
  assign bif.ptw_outstanding = ptw_outstanding;
  assign bif.refill_last = m_axi_rvalid && m_axi_rready && m_axi_rlast;
  assign bif.ic_compare = u_ifu.u_fetch.u_icache.demand;
  assign bif.ic_hit = u_ifu.u_fetch.u_icache.cmp_hit;
  assign satp = bif.satp;
  assign priv = bif.priv;

  // the memory model reads other address spaces than the current one as zero
  always @(bif.satp) u_l2.current_space = hf_tb_pkg::space_of_asid(bif.satp[59:44]);

  // walks and delivered micro-ops after each address-space switch; a new ASID has no ITLB entry,
  // so fetch under it must walk before it delivers anything
  int unsigned walks_at_switch;
  int unsigned bursts_at_switch;
  longint unsigned uops_at_switch;
  longint unsigned uops_seen;
  int switches_seen;
  int switches_without_walk;
  always @(posedge clk) begin
    if (rst_n === 1'b1 && bif.uop_ready === 1'b1 && bif.redirect_valid !== 1'b1)
      uops_seen <= uops_seen + $countones(bif.uop_valid);
  end
  always @(bif.satp[59:44]) begin
    if (switches_seen >= 0 && u_ptw.walks_accepted == walks_at_switch && uops_seen > uops_at_switch)
      switches_without_walk++;
    if (bif.satp[63:60] != 0 && test_name == "asid")
      $display("NOTE [%0d] satp ASID %0d, %0d walks outstanding, %0d accepted, %0d since the last switch",
               tb_cycle, bif.satp[59:44], ptw_outstanding, u_ptw.walks_accepted,
               u_ptw.walks_accepted - walks_at_switch);
    switches_seen++;
    walks_at_switch = u_ptw.walks_accepted;
    bursts_at_switch = u_l2.current_space_bursts;
    uops_at_switch = uops_seen;
  end

  always @(posedge clk) begin
    tb_cycle <= tb_cycle + 1;
    hf_tb_pkg::clock_edges <= tb_cycle + 1;
    if (be != null && be.in_window && u_ifu.alloc_valid && u_ifu.alloc_ready)
      window_allocs <= window_allocs + 1;
    if (be != null && be.in_window && u_ifu.alloc_valid && !u_ifu.alloc_ready)
      window_full <= window_full + 1;
  end

  // A block delivered from the micro-op cache (the loop buffer in E) that ends with the first half
  // of a 32-bit instruction arms a watch on the pointer after it, until the next such delivery. A
  // block that reaches predecode with that pointer, at least 48 allocations later, reuses it.
  bit straddle_watch;
  bit [`HF_FTQ_PTR_W-1:0] last_pop_ptr;
  bit pop_seen;
  bit [`HF_FTQ_PTR_W-1:0] straddle_next_ptr;
  int unsigned allocs_since_straddle;
  int unsigned straddle_reuses;
  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      straddle_watch <= 0;
      pop_seen <= 0;
    end else begin
      if (straddle_watch && u_ifu.alloc_valid && u_ifu.alloc_ready)
        allocs_since_straddle <= allocs_since_straddle + 1;
      if (u_ifu.uc_pop) begin
        straddle_watch <= 0;
        pop_seen <= 1;
        last_pop_ptr <= u_ifu.u_uopc.u_deliver.ptr_reg;
      end else if (straddle_watch && u_ifu.u_pdec.accept && u_ifu.fp_ptr == straddle_next_ptr &&
                   allocs_since_straddle >= 48) begin
        straddle_reuses <= straddle_reuses + 1;
        straddle_watch <= 0;
      end else if (pop_seen && bif.uop_ready === 1'b1 && bif.redirect_valid !== 1'b1) begin
        for (int i = 0; i < `HF_DEC_W; i++) begin
          bit [`HF_UOP_W-1:0] u;
          u = bif.uop_data[i*`HF_UOP_W+:`HF_UOP_W];
          if (bif.uop_valid[i] === 1'b1 && hf_tb_scoreboard::ftq_of(u) == last_pop_ptr &&
              !u[`HF_UOP_RVC] && hf_tb_scoreboard::last_parcel(64'(hf_tb_scoreboard::pc_of(u)))) begin
            straddle_watch <= 1;
            pop_seen <= 0;
            straddle_next_ptr <= hf_tb_scoreboard::ptr_next(last_pop_ptr);
            allocs_since_straddle <= 0;
          end
        end
      end
    end
  end

  function automatic void port_error(string msg, bit always_print = 0);
    port_errors++;
    hf_tb_pkg::failure("port", msg, always_print ? 1 : 0);
  endfunction

  // a failure of the class given, printed always
  function automatic void failure(string kind, string msg);
    hf_tb_pkg::failure(kind, msg, 1);
  endfunction

  // port rules
  logic [`HF_DEC_W-1:0] held_valid;
  logic [`HF_DEC_W*`HF_UOP_W-1:0] held_data;
  logic held;
  always @(posedge clk) begin
    if (rst_n !== 1'b1) held <= 1'b0;
    else begin
      if (held && bif.fence_valid !== 1'b1) begin
        for (int i = 0; i < `HF_DEC_W; i++)
        if (held_valid[i] && (bif.uop_valid[i] !== 1'b1 ||
                              bif.uop_data[i*`HF_UOP_W+:`HF_UOP_W] !==
                              held_data[i*`HF_UOP_W+:`HF_UOP_W]))
          port_error($sformatf("rename lane %0d changed while held without redirect", i));
        if ((bif.uop_valid & ~held_valid) != 0)
          port_error("rename group grew while held without redirect");
      end
      // a fence empties decode and the queue, so it may withdraw a held group as a redirect does
      held <= (bif.uop_valid != 0) && !bif.uop_ready && !bif.redirect_valid && !bif.fence_valid;
      held_valid <= bif.uop_valid;
      held_data <= bif.uop_data;
    end
  end

  a_lanes_contiguous :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    ((bif.uop_valid & (bif.uop_valid + 1'b1)) == 0))
  else port_error($sformatf("rename lanes not contiguous: %b", bif.uop_valid));

  // from the first cycle of a reset, also one asserted in mid-traffic
  a_quiet_in_reset :
  assert property (@(posedge clk) rst_n === 1'b0 |-> (bif.uop_valid == 0 && !m_axi_arvalid &&
                   !m_ptw_req_valid && !bif.fence_ready && !s_apb_pready))
  else port_error("a port is active while reset is asserted");

  a_apb_no_wait :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    (s_apb_psel && s_apb_penable) |-> s_apb_pready)
  else port_error("apb access phase with pready low");

  a_fence_ready_request :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) bif.fence_ready |-> bif.fence_valid)
  else port_error("s_fence_ready without a fence request");

  a_fence_ready_pulse :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) bif.fence_ready |=> !bif.fence_ready)
  else port_error("s_fence_ready longer than one cycle");

  // CTRL as the design holds it, from the testbench's own writes and resets, and the writes that
  // cleared CTRL[0] during traffic
  bit [31:0] ctrl_held = `HF_CTRL_RESET;
  int ctrl_clears;
  bit lb_watch;
  bit lb_on_seen;
  bit lb_off_reported;

  always @(posedge clk) if (!rst_n) ctrl_held = `HF_CTRL_RESET;

`ifdef HF_BUILD_E
  // Checked from the end of the setup writes, with CTRL written before fetch starts. The monitor
  // reports the cycle that ends at the rising edge, and a CTRL write takes effect at the edge that
  // ends its access phase, so the check takes CTRL as it was held half a cycle earlier.
  bit [31:0] ctrl_before = `HF_CTRL_RESET;

  always @(negedge clk) begin
    if (lb_watch && rst_n && ctrl_held[`HF_CTRL_UC_EN]) lb_on_seen = 1;
    if (lb_watch && rst_n && !ctrl_before[`HF_CTRL_UC_EN] && !lb_off_reported &&
        (hf_tb_lbuf_pkg::issuing || hf_tb_lbuf_pkg::appending)) begin
      lb_off_reported = 1;
      port_error($sformatf("loop buffer active with CTRL[0] clear: %s at trace entry %0d",
                           hf_tb_lbuf_pkg::issuing ? "a block issued" : "a capture appended",
                           be.exp_idx), 1);
    end
    ctrl_before = rst_n ? ctrl_held : `HF_CTRL_RESET;
  end
`endif

  // apb master, driven on the falling edge
  task automatic apb_xfer(input bit write, input bit [11:0] addr, input bit [31:0] wdata,
                          output bit [31:0] rdata, output bit err);
    int waits;
    @(negedge clk);
    s_apb_psel = 1'b1;
    s_apb_penable = 1'b0;
    s_apb_pwrite = write;
    s_apb_paddr = addr;
    s_apb_pwdata = wdata;
    @(negedge clk);
    s_apb_penable = 1'b1;
    #1;
    waits = 0;
    while (s_apb_pready !== 1'b1 && waits < 16) begin
      @(negedge clk);
      #1;
      waits++;
    end
    if (s_apb_pready !== 1'b1) port_error($sformatf("apb access to %h never completed", addr));
    rdata = s_apb_prdata;
    err   = s_apb_pslverr === 1'b1;
    @(posedge clk);
    if (write && addr == AddrCtrl && !err) ctrl_held = wdata;
    s_apb_psel <= 1'b0;
    s_apb_penable <= 1'b0;
    s_apb_pwrite <= 1'b0;
  endtask

  task automatic apb_read(input bit [11:0] addr, output bit [31:0] data);
    bit err;
    apb_xfer(0, addr, 0, data, err);
    if (err) port_error($sformatf("apb read of %h answered with pslverr", addr));
  endtask

  task automatic apb_write(input bit [11:0] addr, input bit [31:0] data);
    bit [31:0] unused;
    bit err;
    apb_xfer(1, addr, data, unused, err);
    if (err) port_error($sformatf("apb write of %h answered with pslverr", addr));
  endtask

  task automatic apb_expect(input bit [11:0] addr, input bit [31:0] mask, input bit [31:0] value,
                            input string what);
    bit [31:0] data;
    apb_read(addr, data);
    if ((data & mask) != value)
      port_error($sformatf(
                 "%s: read %h from %h, expected %h under mask %h", what, data, addr, value, mask));
  endtask

  task automatic read_counter(input int n, output longint unsigned value);
    bit [31:0] low;
    bit [31:0] high;
    apb_read(AddrCounter + 12'(8 * n), low);
    apb_read(AddrCounter + 12'(8 * n + 4), high);
    value = {high, low};
  endtask

  function automatic bit [31:0] config_value();
    bit [31:0] value;
    value = 0;
    value[3:0] = `HF_DEC_W;
    value[11:4] = `HF_WIN_BYTES;
    value[15:12] = `HF_IC_WAYS;
    value[23:16] = `HF_IC_SETS * `HF_IC_WAYS * `HF_IC_LINE_BYTES / 1024;
`ifdef HF_BUILD_E
    value[24] = 1'b0;
`else
    value[24] = 1'b1;
`endif
    return value;
  endfunction

  // reset from now for n rising edges
  task automatic hold_reset(int n);
    rst_n <= 1'b0;
    repeat (n) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic reset_cycles(int n);
    @(posedge clk);
    hold_reset(n);
  endtask

  // reset asserted in the cycle in which a backend redirect is presented (gap 0) or in the next
  task automatic reset_at_redirect(int gap);
    longint unsigned deadline;
    deadline = tb_cycle + 20000;
    do begin
      @(negedge clk);
      #2;
    end while (!(be.redirect_now || tb_cycle > deadline));
    if (!be.redirect_now) begin
      failure("cover", "no backend redirect came to reset at");
      return;
    end
    $display("NOTE %s reset %0d cycles after a redirect, at trace entry %0d", run_name, gap,
             be.exp_idx);
    if (gap > 0) @(posedge clk);
    hold_reset(6);
  endtask

`ifdef HF_BUILD_E
  // reset asserted in the cycle after the 200th block issued from the loop buffer (supply), or
  // after a cycle in which a capture appended lanes (capture)
  task automatic reset_in_loop_buffer(string when);
    longint unsigned deadline;
    deadline = tb_cycle + 20000;
    do begin
      @(negedge clk);
      #2;
    end while (!(tb_cycle > deadline ||
                 when == "supply" && hf_tb_lbuf_pkg::issued_lb >= 200 && hf_tb_lbuf_pkg::issuing ||
                 when == "capture" && hf_tb_lbuf_pkg::appending));
    if (tb_cycle > deadline) begin
      failure("cover", $sformatf("the loop buffer reached no %s to reset in", when));
      return;
    end
    $display("NOTE %s reset during loop-buffer %s at trace entry %0d, %0d blocks issued from it",
             run_name, when, be.exp_idx, hf_tb_lbuf_pkg::issued_lb);
    hold_reset(6);
  endtask
`endif

  // register checks while the predictor arrays are swept
  task automatic check_registers();
    bit [31:0] data;
    bit err;
    apb_expect(AddrStatus, 32'h1, 32'h1, "STATUS[0] during the initial sweep");
    apb_expect(AddrConfig, 32'hffff_ffff, config_value(), "CONFIG");
    apb_expect(AddrCtrl, 32'hffff_ffff, `HF_CTRL_RESET, "CTRL reset value");
`ifdef HF_BUILD_E
    apb_expect(AddrSizes, 32'hffff_ffff, 32'h0003_0094, "SIZES");
`else
    apb_expect(AddrSizes, 32'hffff_ffff, 32'h0060_05a8, "SIZES");
`endif
    apb_xfer(1, AddrId, 32'h1234_5678, data, err);
    if (!err) port_error("write to ID completed without pslverr");
    apb_expect(AddrId, 32'hffff_ffff, IdValue, "ID after a refused write");
    apb_xfer(0, AddrUnmapped, 0, data, err);
    if (!err || data != 0) port_error($sformatf("unmapped read gave %h, pslverr %b", data, err));
  endtask

  // synthetic programs for the block-rate and latency figures
  function automatic void write_program(string dir, string name, bit [7:0] image[bit [63:0]],
                                        bit [63:0] pcs[$], bit [31:0] insns[$]);
    int fd;
    bit [63:0] last;
    last = 64'h8000_0000;
    foreach (image[a]) if (a > last) last = a;
    fd = $fopen({dir, "/", name, ".mem"}, "w");
    for (bit [63:0] word = 64'h8000_0000; word <= last; word += 16) begin
      bit [127:0] value;
      for (int k = 0; k < 16; k++) value[8*k+:8] = image.exists(word + k) ? image[word+k] : 8'h00;
      $fwrite(fd, "%032h\n", value);
    end
    $fclose(fd);
    fd = $fopen({dir, "/", name, ".trace"}, "w");
    foreach (pcs[i]) $fwrite(fd, "%016h %08h\n", pcs[i], insns[i]);
    $fclose(fd);
  endfunction

  function automatic void put_insn(ref bit [7:0] image[bit [63:0]], input bit [63:0] pc,
                                   input bit [31:0] insn);
    int bytes;
    bytes = hf_tb_refdec::insn_bytes(insn);
    for (int k = 0; k < bytes; k++) image[pc+k] = insn[8*k+:8];
  endfunction

  function automatic void gen_jump_chain(string dir, string name, int blocks, int length);
    bit [ 7:0] image[bit [63:0]];
    bit [63:0] pcs  [$];
    bit [31:0] insns[$];
    bit [63:0] base;
    base = 64'h8000_0000;
    for (int i = 0; i < blocks; i++) begin
      bit [20:0] offset;
      offset = i == blocks - 1 ? 21'(-(blocks - 1) * 64) : 21'd64;
      put_insn(image, base + 64 * i, hf_tb_refdec::enc_j(offset, 5'd0));
    end
    for (int n = 0; n < length; n++) begin
      bit [63:0] pc;
      pc = base + 64 * (n % blocks);
      pcs.push_back(pc);
      insns.push_back({image[pc+3], image[pc+2], image[pc+1], image[pc]});
    end
    write_program(dir, name, image, pcs, insns);
  endfunction

  // four windows looped by a jal, with a 32-bit addi across each of the first three window ends
  function automatic void gen_straddle_loop(string dir, string name, int iterations);
    bit [7:0] image[bit [63:0]];
    bit [63:0] body_pc[$];
    bit [31:0] body_insn[$];
    bit [63:0] pcs[$];
    bit [31:0] insns[$];
    bit [63:0] base;
    bit [63:0] pc;
    base = 64'h8000_0000;
    pc   = base;
    for (int window = 0; window < 4; window++) begin
      while (pc < base + 32 * window + 30 - (window == 3 ? 2 : 0)) begin
        body_pc.push_back(pc);
        body_insn.push_back(32'h0000_0505);
        pc += 2;
      end
      body_pc.push_back(pc);
      if (window == 3) body_insn.push_back(hf_tb_refdec::enc_j(21'(base - pc), 5'd0));
      else body_insn.push_back(32'h0015_8593);
      pc += 4;
    end
    foreach (body_pc[i]) put_insn(image, body_pc[i], body_insn[i]);
    for (int n = 0; n < iterations; n++)
    foreach (body_pc[i]) begin
      pcs.push_back(body_pc[i]);
      insns.push_back(body_insn[i]);
    end
    write_program(dir, name, image, pcs, insns);
  endfunction

  // a loop whose back edge is a 32-bit bne at parcel 15, so it straddles into the next window
  function automatic void gen_straddle_branch(string dir, string name, int trips, int rounds);
    bit [7:0] image[bit [63:0]];
    bit [63:0] pcs[$];
    bit [31:0] insns[$];
    bit [63:0] base;
    bit [63:0] branch_pc;
    bit [63:0] exit_pc;
    bit [31:0] branch;
    bit [31:0] back;
    base = 64'h8000_0000;
    for (int k = 0; k < 15; k++) put_insn(image, base + 2 * k, 32'h0000_0505);
    branch_pc = base + 30;
    branch = hf_tb_refdec::enc_b(13'(base - branch_pc), 5'd11, 5'd10, 3'b001);
    put_insn(image, branch_pc, branch);
    exit_pc = branch_pc + 4;
    back = hf_tb_refdec::enc_j(21'(base - exit_pc), 5'd0);
    put_insn(image, exit_pc, back);
    for (int r = 0; r < rounds; r++)
    for (int t = 0; t < trips; t++) begin
      for (int k = 0; k < 15; k++) begin
        pcs.push_back(base + 2 * k);
        insns.push_back(32'h0000_0505);
      end
      pcs.push_back(branch_pc);
      insns.push_back(branch);
      if (t == trips - 1) begin
        pcs.push_back(exit_pc);
        insns.push_back(back);
      end
    end
    write_program(dir, name, image, pcs, insns);
  endfunction

  // program bytes written straight into the memory model
  function automatic void poke(bit [63:0] prog_addr, bit [31:0] insn);
    int bytes;
    bytes = hf_tb_refdec::insn_bytes(insn);
    for (int k = 0; k < bytes; k++) begin
      bit [63:0] offset;
      offset = prog_addr + k - hf_tb_pkg::PROG_BASE;
      u_l2.mem[16'(offset>>4)][8*offset[3:0]+:8] = insn[8*k+:8];
    end
  endfunction

  // a page of compressed addi at program page prog_page
  function automatic void fill_page(bit [63:0] prog_page);
    for (int k = 0; k < 2048; k++) poke(prog_page + 2 * k, 32'h0000_0505);
  endfunction

  // sequential fetch from two windows below the first invalid address; the page just past it is
  // mapped to code, so a fetch that goes on instead of faulting delivers instructions
  task automatic build_runoff(int satp_mode, bit straddle = 0);
    bit [63:0] boundary;
    bit [63:0] start;
    boundary = satp_mode == 0 ? 64'h0000_1000_0000_0000 :
        satp_mode == 8 ? 64'h0000_0040_0000_0000 : 64'h0000_8000_0000_0000;
    start = boundary - 64;
    // after the memory and walker models have initialized at time 0
    #1;
    fill_page(64'h8000_1000);
    fill_page(64'h8000_2000);
    if (satp_mode == 0) begin
      hf_tb_pkg::alias_page[32'((boundary - 4096) >> 12)] = 32'h0008_0001;
      hf_tb_pkg::alias_page[32'h0] = 32'h0008_0002;
    end else begin
      u_ptw.map_page(36'((boundary - 4096) >> 12), '{ppn: 32'h0008_0001, level: 2'd0,
                                                      perm: u_ptw.leaf_perm()});
      u_ptw.map_page(36'(boundary >> 12), '{ppn: 32'h0008_0002, level: 2'd0,
                                             perm: u_ptw.leaf_perm()});
      u_ptw.force_valid[36'(boundary>>12)] = 1;
    end
    for (int k = 0; k < (straddle ? 31 : 32); k++) begin
      be.trace_pc.push_back(start + 2 * k);
      be.trace_insn.push_back(32'h0000_0505);
    end
    be.runoff_pc = boundary;
    be.runoff_cause = satp_mode == 0 ? `HF_XC_IAF : `HF_XC_IPF;

    // a 32-bit addi whose second half lies at the first invalid address faults as a whole
    if (straddle) begin
      poke(64'h8000_1ffe, 32'h0015_8593);
      be.trace_pc.push_back(boundary - 2);
      be.trace_insn.push_back(32'h0015_8593);
      be.fault_page_cause[boundary>>12] = be.runoff_cause;
    end
  endtask

  // an indirect jump trained under Sv48 to a target that Sv39 does not allow
  task automatic build_badjump();
    bit [63:0] start;
    bit [63:0] target;
    bit [31:0] jump_out;
    bit [31:0] jump_back;
    start = 64'h8000_0000;
    target = 64'h0000_0040_0012_3000;
    jump_out = 32'h0003_8067;
    jump_back = 32'h0003_0067;
    #1;
    for (int k = 0; k < 3; k++) poke(start + 2 * k, 32'h0000_0505);
    poke(start + 6, jump_out);
    poke(64'h8000_3000, jump_back);
    u_ptw.map_page(36'(target >> 12), '{ppn: 32'h0008_0003, level: 2'd0, perm: u_ptw.leaf_perm()});
    u_ptw.force_valid[36'(target>>12)] = 1;
    for (int round = 0; round <= 40; round++) begin
      for (int k = 0; k < 3; k++) begin
        be.trace_pc.push_back(start + 2 * k);
        be.trace_insn.push_back(32'h0000_0505);
      end
      be.trace_pc.push_back(start + 6);
      be.trace_insn.push_back(jump_out);
      if (round == 40) break;
      be.trace_pc.push_back(target);
      be.trace_insn.push_back(jump_back);
    end
    be.satp_switch_pending = 1;
    be.satp_switch_idx = 40 * 5;
    be.satp_switch_value = {4'(`HF_SATP_SV39), 16'h0006, 44'h0008_0401};
    be.runoff_pc = target;
    be.runoff_cause = `HF_XC_IPF;
  endtask

  // c.addi at start, start + 2 and start + 4 and a jal at start + 6 to target, in a page backed by
  // program page 0x80001; the page of the target's bits 47:0 is backed by addi code, so a fetch of
  // a wrapped target delivers instructions
  task automatic place_jump(bit [63:0] start, bit [63:0] target);
    u_ptw.map_page(36'(start >> 12), '{ppn: 32'h0008_0001, level: 2'd0, perm: u_ptw.leaf_perm()});
    u_ptw.map_page(36'(target >> 12), '{ppn: 32'h0008_0002, level: 2'd0, perm: u_ptw.leaf_perm()});
    u_ptw.force_valid[36'(target>>12)] = 1;
    for (int k = 0; k < 3; k++) begin
      poke(64'h8000_1000 + 64'(start[11:0]) + 2 * k, 32'h0000_0505);
      be.trace_pc.push_back(start + 2 * k);
      be.trace_insn.push_back(32'h0000_0505);
    end
    poke(64'h8000_1000 + 64'(start[11:0]) + 6, hf_tb_refdec::enc_j(21'(target - start - 6), 5'd0));
    be.trace_pc.push_back(start + 6);
    be.trace_insn.push_back(hf_tb_refdec::enc_j(21'(target - start - 6), 5'd0));
  endtask

  // Sv48 direct jumps across 2^47: upward from the top page of the lower half, and downward from
  // the bottom of the upper half; the later rounds take the jump from the BTB and micro-BTB
  task automatic build_crossjump(bit down);
    bit [63:0] start;
    bit [63:0] target;
    start = down ? 64'hffff_8000_0000_0100 : 64'h0000_7fff_ffff_ff00;
    target = down ? 64'hffff_7fff_ffff_ff00 : 64'h0000_8000_0000_0100;
    #1;
    fill_page(64'h8000_1000);
    fill_page(64'h8000_2000);
    place_jump(start, target);
    be.runoff_pc = target;
    be.runoff_cause = `HF_XC_IPF;
  endtask

  // sequential Sv48 fetch from the last window of the upper half wraps to address 0, which is
  // valid; both pages hold addi code
  task automatic build_wrap();
    bit [63:0] start;
    start = 64'hffff_ffff_ffff_ffc0;
    #1;
    fill_page(64'h8000_1000);
    fill_page(64'h8000_2000);
    u_ptw.map_page(36'(start >> 12), '{ppn: 32'h0008_0001, level: 2'd0, perm: u_ptw.leaf_perm()});
    u_ptw.map_page(36'h0, '{ppn: 32'h0008_0002, level: 2'd0, perm: u_ptw.leaf_perm()});
    for (int k = 0; k < 64; k++) begin
      be.trace_pc.push_back(start + 2 * k);
      be.trace_insn.push_back(32'h0000_0505);
    end
  endtask

  // a direct jump trained under Sv48 to a target above 2^38, which is not valid once the mode is
  // Sv39; the jump back is a direct jump too
  task automatic build_directjump();
    bit [63:0] start;
    bit [63:0] target;
    bit [31:0] jump_back;
    start = 64'h0000_003f_ffff_ff00;
    target = 64'h0000_0040_0000_0100;
    jump_back = hf_tb_refdec::enc_j(21'(start - target), 5'd0);
    #1;
    fill_page(64'h8000_1000);
    fill_page(64'h8000_2000);
    poke(64'h8000_2000 + 64'(target[11:0]), jump_back);
    for (int round = 0; round <= 40; round++) begin
      place_jump(start, target);
      if (round == 40) break;
      be.trace_pc.push_back(target);
      be.trace_insn.push_back(jump_back);
    end
    be.satp_switch_pending = 1;
    be.satp_switch_idx = 40 * 5;
    be.satp_switch_value = {4'(`HF_SATP_SV39), 16'h0006, 44'h0008_0401};
    be.runoff_pc = target;
    be.runoff_cause = `HF_XC_IPF;
  endtask

  // 32-entry circular return stack run over the committed calls and returns; the pop addresses
  // themselves are checked by the return-stack monitor
  task automatic check_return_stack();
    bit [63:0] stack[32];
    bit known[32];
    int top = 0;
    int depth = 0;
    int overflows = 0;
    int overwritten_returns = 0;
    int overwritten_repaired = 0;
    int returns_below = 0;
    int returns_below_repaired = 0;
    int late_right_repaired = 0;
    int overwritten_missed = 0;
    bit targets_seen[bit [63:0]][bit [63:0]];
    foreach (known[i]) known[i] = 0;
    for (int i = 0; i + 1 < be.trace_pc.size(); i++) begin
      bit [2:0] cfi;
      cfi = sb.refdec.cfi_of(be.trace_insn[i]);
      if (cfi == `HF_CFI_CALL || cfi == `HF_CFI_ICALL) begin
        top = (top + 1) % 32;
        if (depth == 32) overflows++;
        else depth++;
        stack[top] = be.trace_pc[i] + hf_tb_refdec::insn_bytes(be.trace_insn[i]);
        known[top] = 1;
      end else if (cfi == `HF_CFI_RET) begin
        bit entry_right;
        bit right;
        bit seen;
        entry_right = known[top] && stack[top] == be.trace_pc[i+1];
        right = depth > 0 && entry_right;
        seen = targets_seen.exists(be.trace_pc[i]) &&
            targets_seen[be.trace_pc[i]].exists(be.trace_pc[i+1]);
        if (depth > 0) depth--;
        top = (top + 31) % 32;
        if (overflows > 0 && !entry_right) begin
          overwritten_returns++;
          if (be.mispredicted.exists(i)) overwritten_repaired++;
          else if (!seen) overwritten_missed++;
        end
        if (overflows > 0 && right && depth > 0) begin
          returns_below++;
          if (be.mispredicted.exists(i)) returns_below_repaired++;
        end
        if (right && i >= be.trace_pc.size() / 2 && be.mispredicted.exists(i)) late_right_repaired++;
        targets_seen[be.trace_pc[i]][be.trace_pc[i+1]] = 1;
      end
    end
    $display(
        "METRIC %s return_stack overflows=%0d overwritten_returns=%0d repaired=%0d returns_below=%0d repaired_below=%0d",
        run_name, overflows, overwritten_returns, overwritten_repaired, returns_below,
        returns_below_repaired);
    cover_point("return_stack_overflow", overflows, 1);
    cover_point("return_to_overwritten_entry", overwritten_returns, 1);
    cover_point("return_below_overflow", returns_below, 1);
    // where no return shares a BTB entry, a trained return whose entry was not overwritten
    // must not mispredict
    if ($test$plusargs("ras_exact") && late_right_repaired != 0)
      failure("mispredict", $sformatf(
              "%0d returns in the second half of the trace mispredicted with a correct stack entry",
              late_right_repaired));
    // a return past the overflow is predicted from its BTB slot, which can only hold a target
    // the return has gone to before, so a new target must be repaired
    if (overwritten_missed != 0)
      failure("mispredict", $sformatf(
              "%0d of %0d returns to an overwritten entry went to a new target without a repair; the stack holds more than 32",
              overwritten_missed, overwritten_returns));
  endtask

  // A return that pops an empty stack must not be repaired when it goes where every instance of
  // it has gone for at least 64 taken transfers, long enough for its BTB slot to hold that
  // target. The stack is modelled with its live depth, so a return past an overflow counts too.
  task automatic check_empty_returns();
    int depth = 0;
    int taken_since[bit [63:0]];
    bit [63:0] last_target[bit [63:0]];
    int taken_count = 0;
    int empty_returns = 0;
    int trained_returns = 0;
    int trained_repaired = 0;
    int live_returns = 0;
    for (int i = 0; i + 1 < be.trace_pc.size(); i++) begin
      bit [2:0] cfi;
      bit [63:0] pc;
      bit [63:0] next;
      pc = be.trace_pc[i];
      next = be.trace_pc[i+1];
      cfi = sb.refdec.cfi_of(be.trace_insn[i]);
      if (cfi == `HF_CFI_CALL || cfi == `HF_CFI_ICALL) begin
        if (depth < 32) depth++;
      end else if (cfi == `HF_CFI_RET) begin
        if (depth == 0) begin
          empty_returns++;
          if (last_target.exists(pc) && last_target[pc] == next && taken_count - taken_since[pc] >= 64 &&
              i >= be.trace_pc.size() / 4) begin
            trained_returns++;
            if (be.mispredicted.exists(i)) trained_repaired++;
          end
        end else begin
          depth--;
          live_returns++;
        end
        if (!last_target.exists(pc) || last_target[pc] != next) taken_since[pc] = taken_count;
        last_target[pc] = next;
      end
      if (next != pc + hf_tb_refdec::insn_bytes(be.trace_insn[i])) taken_count++;
    end
    $display("METRIC %s empty_returns empty=%0d trained=%0d repaired=%0d live=%0d f2_empty_pops=%0d",
             run_name, empty_returns, trained_returns, trained_repaired, live_returns,
             hf_tlm_pkg::ras_empty_pops);
    cover_point("return_with_empty_stack", trained_returns, 1);
    cover_point("f2_pop_of_empty_stack", hf_tlm_pkg::ras_empty_pops, 1);
    if (trained_repaired != 0)
      failure("mispredict", $sformatf(
              "%0d of %0d returns with an empty stack and a trained BTB slot were repaired",
              trained_repaired, trained_returns));
  endtask

  // F2 overrides while the rate window is open
  longint unsigned window_overrides;
  bit window_overrides_read;
  task automatic count_window_overrides();
    longint unsigned at_start;
    longint unsigned at_end;
    while (!(be.in_window || be.failed || be.done)) @(posedge clk);
    read_counter(6, at_start);
    while (!(be.exp_idx >= be.trace_pc.size() * 4 / 5 || be.failed || be.done)) @(posedge clk);
    read_counter(6, at_end);
    window_overrides = at_end - at_start;
    window_overrides_read = 1;
  endtask

  // icache way rereads (counter 13) over the rate window
  longint unsigned window_rereads;
  bit window_rereads_read;
  task automatic count_window_rereads();
    longint unsigned at_start;
    longint unsigned at_end;
    while (!(be.in_window || be.failed || be.done)) @(posedge clk);
    read_counter(13, at_start);
    while (!(be.exp_idx >= be.trace_pc.size() * 4 / 5 || be.failed || be.done)) @(posedge clk);
    read_counter(13, at_end);
    window_rereads = at_end - at_start;
    window_rereads_read = 1;
  endtask

  // after warm-up, the straddling back edge must be predicted taken
  // the jalr of an ind_loop program, one per pass, mispredicted at most ind_miss_max times
  localparam bit [63:0] IndLoopJump = 64'h8000_0044;
  int ind_loop_trips[3] = '{6, 30, 60};

  task automatic check_indirect_misses();
    int jumps = 0;
    int missed = 0;
    int bound;
    if (!$value$plusargs("ind_miss_max=%d", bound)) begin
      be.fail("setup", "ind_loop needs +ind_miss_max");
      return;
    end
    foreach (be.trace_pc[i]) begin
      if (be.trace_pc[i] != IndLoopJump) continue;
      jumps++;
      if (be.mispredicted.exists(i)) missed++;
    end
    $display("METRIC %s indirect_jump jumps=%0d mispredicted=%0d bound=%0d", run_name, jumps, missed,
             bound);
    if (jumps == 0) be.fail("setup", "no indirect jump in the trace");
    else if (missed > bound)
      be.fail("mispredict", $sformatf("indirect jump behind the loop branch mispredicted %0d of %0d times",
                        missed, jumps));
  endtask

  task automatic check_straddle_branch();
    int taken_instances = 0;
    int repaired = 0;
    for (int i = be.trace_pc.size() / 2; i + 1 < be.trace_pc.size(); i++) begin
      if (!hf_tb_scoreboard::last_parcel(be.trace_pc[i]) || be.trace_insn[i][1:0] != 2'b11) continue;
      if (sb.refdec.cfi_of(be.trace_insn[i]) != `HF_CFI_BR) continue;
      if (be.trace_pc[i+1] == be.trace_pc[i] + 4) continue;
      taken_instances++;
      if (be.mispredicted.exists(i)) repaired++;
    end
    $display("METRIC %s straddle_branch taken=%0d mispredicted=%0d", run_name, taken_instances,
             repaired);
    if (taken_instances == 0) failure("cover", "no taken straddling branch in the second half");
    else if (repaired * 20 > taken_instances)
      failure("mispredict", $sformatf(
              "%0d of %0d taken straddling back edges mispredicted after warm-up", repaired,
              taken_instances));
  endtask

  bit early_window_read;
  bit way_prediction = 1;
  bit uop_cache_on = 0;

  // early redirects while delivery runs from an instruction at early_from to the next one at
  // early_to; early_from is taken at its occurrence early_skip after the first entry at early_after
  task automatic count_early_redirects();
    bit [63:0] from_pc;
    bit [63:0] to_pc;
    int limit;
    bit [63:0] after_pc;
    int skip;
    int unsigned from_idx;
    int unsigned to_idx;
    longint unsigned early_start;
    longint unsigned early_end;
    if (!$value$plusargs("early_from=%h", from_pc) || !$value$plusargs("early_to=%h", to_pc) ||
        !$value$plusargs("early_max=%d", limit)) begin
      failure("setup", "+early_from needs +early_to and +early_max");
      return;
    end
    from_idx = 0;
    if ($value$plusargs("early_after=%h", after_pc))
      while (from_idx < be.trace_pc.size() && be.trace_pc[from_idx] != after_pc) from_idx++;
    if (!$value$plusargs("early_skip=%d", skip)) skip = 0;
    for (int n = 0; n <= skip; n++) begin
      if (n > 0) from_idx++;
      while (from_idx < be.trace_pc.size() && be.trace_pc[from_idx] != from_pc) from_idx++;
    end
    to_idx = from_idx;
    while (to_idx < be.trace_pc.size() && be.trace_pc[to_idx] != to_pc) to_idx++;
    if (to_idx >= be.trace_pc.size()) begin
      failure("setup", $sformatf("no trace entry at %h after one at %h", to_pc, from_pc));
      return;
    end
    while (!(be.exp_idx > from_idx || be.failed)) @(posedge clk);
    read_counter(7, early_start);
    while (!(be.exp_idx > to_idx || be.failed)) @(posedge clk);
    read_counter(7, early_end);
    early_window_read = 1;
    $display("METRIC %s early_window from=%h to=%h early_redirects=%0d limit=%0d", run_name,
             from_pc, to_pc, early_end - early_start, limit);
    if (early_end - early_start > longint'(limit))
      failure("mispredict", $sformatf("%0d early redirects from %h to %h, more than %0d",
                                      early_end - early_start, from_pc, to_pc, limit));
  endtask

  // cover points, each printed, and a miss fails the test when the test requires the point
  function automatic void cover_point(string point, longint unsigned hits, bit required);
    $display("COVERAGE %s %s hits=%0d", run_name, point, hits);
    if (hits == 0) $display("COVERAGE-MISS %s %s%s", run_name, point, required ? "" : " (not required)");
    if (hits == 0 && required) failure("cover", $sformatf("cover point %s not hit", point));
  endfunction

  // classes listed as known failures of this run (+known=a,b); a checker assertion label stands
  // for the simulator's error count, whose labels the summary matches in the log
  bit known_kinds[string];

  function automatic void read_known();
    string list;
    string item;
    bit assertion_known;
    if (!$value$plusargs("known=%s", list)) return;
    item = "";
    foreach (list[i]) begin
      if (list[i] == ",") begin
        known_kinds[item] = 1;
        item = "";
      end else item = {item, list.substr(i, i)};
    end
    if (item != "") known_kinds[item] = 1;
    foreach (known_kinds[kind])
      if (kind.substr(0, 1) == "a_" || kind == "report") assertion_known = 1;
    if (assertion_known) known_kinds["checker"] = 1;
  endfunction

  task automatic finish_test();
    string tally;
    int unknown;
    int sim_errors;
    // predictor models bound to hf_tage, hf_btb, hf_ubtb and hf_ras
    $display("PRED MONITORS: %0d checks, %0d mismatches", hf_tlm_pkg::mon_checks,
             hf_tlm_pkg::mon_errors);
    $display("TRAINING: %0d updates checked against the commit stream, %0d errors, %0d F2 without a BTB read",
             hf_tlm_pkg::train_checks, hf_tlm_pkg::train_errors, hf_tlm_pkg::f2_without_btb);
    if (hf_tlm_pkg::mon_errors != 0 || hf_tlm_pkg::train_errors != 0)
      failure("predictor_model", $sformatf("%0d monitor mismatches, %0d training errors",
                                           hf_tlm_pkg::mon_errors, hf_tlm_pkg::train_errors));
`ifdef HF_BUILD_E
    // hf_lbuf against its reference model, every cycle out of reset
    $display("LBUF MODEL: %0d cycles checked, %0d mismatches", hf_tb_lbuf_pkg::checks,
             hf_tb_lbuf_pkg::mismatches);
    if (hf_tb_lbuf_pkg::mismatches != 0)
      failure("lbuf_model", $sformatf("%0d cycles differ from the loop-buffer model",
                                      hf_tb_lbuf_pkg::mismatches));
`endif
    // checker assertions and monitor errors, which reach this point only when the run was given
    // a higher error limit than the default of one
    sim_errors = hf_tb_sim_errors();
    if (sim_errors != 0)
      failure("checker", $sformatf("%0d assertion or monitor errors reported by the simulator",
                                   sim_errors));

    tally = "";
    unknown = 0;
    foreach (hf_tb_pkg::failures[kind]) begin
      tally = {tally, $sformatf(" %s=%0d", kind, hf_tb_pkg::failures[kind])};
      if (!known_kinds.exists(kind)) unknown++;
    end
    if (hf_tb_pkg::failures.size() == 0) begin
      $display("PASS %s", run_name);
      $finish;
    end else if (unknown == 0) begin
      $display("XFAIL %s: only known issues failed:%s", run_name, tally);
      $finish;
    end else begin
      $display("FAIL %s:%s", run_name, tally);
      $fatal(1, "test %s failed", run_name);
    end
  endtask

  task automatic report_end(bit measure);
    longint unsigned committed;
    longint unsigned br_misses;
    longint unsigned blocks_started;
    longint unsigned way_reads;
    longint unsigned ic_misses;
    longint unsigned uc_blocks;
    int bound;
    be.hold = 1;
    repeat (120) @(posedge clk);
    foreach (hf_tlm_pkg::tage_expect[i])
    if (hf_tlm_pkg::tage_expect[i].block.known)
      hf_tlm_pkg::train_error($sformatf(
                              "block %s (%s) committed but not trained at the end",
                              hf_tlm_pkg::ptr_str(hf_tlm_pkg::tage_expect[i].ptr),
                              hf_tlm_pkg::tage_expect[i].block.str()
                              ));
    read_counter(0, committed);
    read_counter(2, br_misses);
    read_counter(8, blocks_started);
    read_counter(11, way_reads);
    read_counter(10, ic_misses);
    read_counter(14, uc_blocks);
    $display(
        "METRIC %s counters committed=%0d br_mispredicts=%0d blocks=%0d way_reads=%0d ic_misses=%0d uc_blocks=%0d",
        run_name, committed, br_misses, blocks_started, way_reads, ic_misses, uc_blocks);
    if (committed != be.commits)
      port_error(
          $sformatf(
          "counter 0 reads %0d committed blocks, %0d commits were sent", committed, be.commits), 1);
    if (br_misses != be.br_mispredicts)
      port_error($sformatf(
                 "counter 2 reads %0d, %0d conditional-branch mispredicts were sent",
                 br_misses,
                 be.br_mispredicts
                 ), 1);
    $display(
        "STATS %s retired=%0d checked=%0d commits=%0d mispredicts=%0d replays=%0d flushes=%0d restarts=%0d injections=%0d same_cycle_commits=%0d cycles=%0d",
        run_name, be.retired_total, sb.checked, be.commits, be.mispredicts, be.replays, be.flushes,
        be.restarts, be.injections, be.same_cycle_commits, be.cycle);
    if (test_name == "decay")
      cover_point("tage_decay_with_alloc", hf_tlm_pkg::tage_decays_with_alloc, 1);
    if (test_name == "decay")
      cover_point("tage_decay_after_alloc", hf_tlm_pkg::tage_decays_after_alloc, 0);
    if (test_name == "decay") cover_point("tage_decay", hf_tlm_pkg::tage_decays, 0);
    $display("METRIC %s tage allocations=%0d failures=%0d decays=%0d", run_name,
             hf_tlm_pkg::tage_allocations, hf_tlm_pkg::tage_alloc_failures, hf_tlm_pkg::tage_decays);
    if (test_name == "kernel") cover_point("loop_exit_iteration", be.loop_exit_blocks, 1);
    if (test_name == "uc") check_uc_counts(uc_blocks);
    if ($value$plusargs("min_refill_wait=%d", bound))
      at_least("cycles from a refill to its block's delivery, with the delivery-stage wait",
               longint'(u_ifu.u_fetch.u_refill_checker.worst_waited), bound);
    if (test_name == "kernel") begin
      longint unsigned uc_uops;
      longint unsigned decoded_uops;
      longint unsigned all_uops;
      read_counter(18, uc_uops);
      read_counter(19, decoded_uops);
      all_uops = uc_uops + decoded_uops;
      $display("METRIC %s uc_share uc=%0d total=%0d", run_name, uc_uops, all_uops);
      if (all_uops == 0 || uc_uops * 100 < 85 * all_uops)
`ifdef HF_BUILD_E
        failure("share", $sformatf("loop-buffer share %0d of %0d micro-ops, below 85%%", uc_uops,
                                   all_uops));
`else
        failure("share", $sformatf("micro-op cache share %0d of %0d micro-ops, below 85%%", uc_uops,
                                   all_uops));
`endif
    end
    if (test_name == "prefetch") begin
      longint unsigned stall_cycles;
      read_counter(23, stall_cycles);
      $display("METRIC %s prefetch on=%0d stall=%0d insns=%0d cycles=%0d", run_name, prefetch_on,
               stall_cycles, be.retired_total, be.cycle);
      if (stall_cycles > be.cycle)
        port_error($sformatf("counter 23 reads %0d stall cycles in a run of %0d cycles",
                             stall_cycles, be.cycle), 1);
    end
    if (test_name == "lat_ic" && (be.lat_full || be.lat_hold > 0)) begin
      $display("METRIC %s full_ftq samples=%0d youngest=%0d commits_in_cycles_1_2=%0d", run_name,
               be.lat_full_samples, be.lat_youngest_samples, be.lat_commit_pattern);
      at_least("redirects after delivery stopped on a full FTQ", be.lat_full_samples, 20);
      if (be.lat_youngest)
        at_least("redirects to a later instruction of the youngest block", be.lat_youngest_samples, 20);
      if (be.lat_hold > 0)
        at_least("redirects with the first commits in cycles 1 and 2", be.lat_commit_pattern, 20);
      if (be.lat_max > 8)
        failure("latency", $sformatf(
                "redirect to rename took %0d cycles on an icache hit with a full FTQ", be.lat_max));
    end
    if (test_name == "lat_ic") begin
      $display("METRIC %s latency_class %s %s", run_name,
               $sformatf("hit=%0d hit_max=%0d miss=%0d miss_max=%0d", be.lat_hit_samples,
                         be.lat_hit_max, be.lat_miss_samples, be.lat_miss_max),
               $sformatf("refill_1_2=%0d refill_1_2_max=%0d refill_1=%0d refill_2=%0d",
                         be.lat_near_samples, be.lat_near_max, be.lat_near1_samples,
                         be.lat_near2_samples));
      if (be.lat_refill) begin
        at_least("icache-hit redirects with a refill's last R beat in cycle 1 or 2",
                 be.lat_near_samples, 20);
        at_least("icache-hit redirects with a refill's last R beat in cycle 1",
                 be.lat_near1_samples, 5);
        at_least("icache-hit redirects with a refill's last R beat in cycle 2",
                 be.lat_near2_samples, 5);
        if (be.lat_hit_max > 8)
          failure("latency", $sformatf(
                  "redirect to rename took %0d cycles on an icache hit with refills completing",
                  be.lat_hit_max));
      end
    end
    if (test_name == "loop_cycles") begin
      longint unsigned cycles;
      longint unsigned base_cycles;
      cycles = be.trace_done_cycle - be.first_uop_cycle;
      $display("METRIC %s loop_cycles cycles=%0d first=%0d last=%0d", run_name, cycles,
               be.first_uop_cycle, be.trace_done_cycle);
      if ($test$plusargs("base_cycles")) begin
        if (!$value$plusargs("base_cycles=%d", base_cycles) || base_cycles == 0)
          port_error("no cycle count from the run with CTRL[0] clear", 1);
        else if (cycles > base_cycles)
          failure("cycles", $sformatf("%0d cycles from the first to the last micro-op, %0d with CTRL[0] clear",
                                      cycles, base_cycles));
      end
    end
    if (test_name == "lat_way") begin
      longint unsigned way_replays;
      longint unsigned accesses;
      longint unsigned data_reads;
      longint unsigned stale_met;
      read_counter(13, way_replays);
      read_counter(9, accesses);
      read_counter(11, data_reads);
      // every redirect meets its stale way entry by a replay or avoids it by a four-way read; a
      // micro-op cache hit reads no way, so only a lower bound of one is known then
      stale_met = way_replays + (data_reads - accesses) / 3;
      $display("METRIC %s way_replays replays=%0d accesses=%0d data_reads=%0d", run_name,
               way_replays, accesses, data_reads);
      if (way_prediction)
        at_least("way replays and four-way reads (counters 13, 11 and 9)", stale_met,
                 uop_cache_on ? 1 : be.lat_samples);
      else if (way_replays != 0)
        port_error($sformatf("counter 13 reads %0d way replays with way prediction off",
                             way_replays), 1);
      if (be.lat_samples < 50)
        failure("cover", $sformatf("only %0d redirect latencies sampled", be.lat_samples));
      else if (be.lat_max > 8)
        failure("latency", $sformatf("redirect to rename took %0d cycles on an icache hit",
                                     be.lat_max));
    end
    if (test_name == "way_cost") check_way_cost(ic_misses);
    if (test_name == "override_lag") check_override_lag(ic_misses, way_reads);
    if (test_name == "lat_lb") begin
      $display("NOTE %s redirects to the loop head not supplied by the loop buffer, not sampled: %0d, at most %0d cycles",
               run_name, be.lat_other_samples, be.lat_other_max);
      if ($value$plusargs("min_lat_samples=%d", bound))
        at_least("redirects to the loop head supplied by the loop buffer", be.lat_samples, bound);
    end
    if (test_name == "lat_uc_hit" || test_name == "lat_uc" || test_name == "lat_lb") begin
      if (uc_blocks == 0) failure("cover", "counter 14 shows no block from the micro-op cache");
      else if (be.lat_samples == 0) failure("cover", "no redirect latency was sampled");
      else if (be.lat_max > 5)
        failure("latency", $sformatf("redirect to rename took %0d cycles on a micro-op cache hit",
                                     be.lat_max));
    end
`ifdef HF_BUILD_E
    check_loop_buffer();
`endif
    if (measure) begin
      gshare.run(be.trace_pc, be.trace_insn, sb.refdec);
      $display("METRIC %s cond_miss tage=%0d cnt2=%0d gshare=%0d branches=%0d gshare_bits=%0d",
               run_name, be.br_mispredicts, br_misses, gshare.mispredicts, gshare.branches,
               gshare.index_bits);
      $display("METRIC %s dataway blocks=%0d reads=%0d", run_name, blocks_started, way_reads);
    end
  endtask

`ifdef HF_BUILD_E
  // counter 16 against the captures raised so far, printed when the two part, for locating a
  // lost count (+lb_poll)
  task automatic poll_captures();
    bit [31:0] low;
    longint unsigned raised_before;
    longint unsigned raised_after;
    forever begin
      raised_before = hf_tb_lbuf_pkg::raised[16];
      apb_read(AddrCounter + 12'(8 * 16), low);
      raised_after = hf_tb_lbuf_pkg::raised[16];
      if (longint'(low) < raised_before || longint'(low) > raised_after)
        $display("POLL [%0d] counter 16 reads %0d, hf_lbuf raised %0d to %0d", tb_cycle, low,
                 raised_before, raised_after);
      repeat (20) @(posedge clk);
    end
  endtask

  // counters 14 and 16 at the trace entry given in +phase_file, where the measured part of a
  // two-part loop program starts
  bit phase_read;
  longint unsigned phase_blocks;
  longint unsigned phase_captures;

  task automatic read_phase_counters(string path);
    int fd;
    int start;
    fd = $fopen(path, "r");
    if (fd == 0 || $fscanf(fd, "%d", start) != 1) begin
      failure("setup", $sformatf("no trace entry in %s", path));
      return;
    end
    $fclose(fd);
    while (!(be.exp_idx >= start || be.done || be.failed)) @(posedge clk);
    if (be.exp_idx < start) return;
    read_counter(14, phase_blocks);
    read_counter(16, phase_captures);
    phase_read = 1;
    $display("NOTE %s counters 14 and 16 read %0d and %0d at trace entry %0d", run_name,
             phase_blocks, phase_captures, be.exp_idx);
  endtask

  // Counters 16, 17 and 24 to 27 count the events of hf_lbuf, so they must equal the events its
  // reference model expects from the same inputs. The other bounds follow from the counter
  // definitions: a body is supplied only after a capture, a window holds at most eight
  // instructions, and a discard or an end by predictor flush needs a cause that the backend sent.
  task automatic check_loop_buffer();
    int numbers[9] = '{14, 16, 17, 18, 19, 24, 25, 26, 27};
    longint unsigned value[int];
    longint unsigned at_start[int];
    longint unsigned at_end[int];
    longint unsigned causes;
    int bound;

    // fetch goes on until the FTQ fills, so each count is bracketed by the model's sums at the
    // start and the end of its own read
    foreach (numbers[i]) begin
      int n = numbers[i];
      if (hf_tb_lbuf_pkg::expected.exists(n)) at_start[n] = hf_tb_lbuf_pkg::expected[n];
      read_counter(n, value[n]);
      if (hf_tb_lbuf_pkg::expected.exists(n)) at_end[n] = hf_tb_lbuf_pkg::expected[n];
    end
    $display("METRIC %s loop_buffer supplied=%0d captures=%0d discards=%0d uops=%0d decoded=%0d end_mismatch=%0d end_redirect=%0d end_flush=%0d end_discard=%0d hits=%0d issued=%0d",
             run_name, value[14], value[16], value[17], value[18], value[19], value[24], value[25],
             value[26], value[27], hf_tb_lbuf_pkg::hits, hf_tb_lbuf_pkg::issued_lb);
    $display("METRIC %s loop_buffer_reads reads=%0d dangling=%0d fails=%0d fails_after_dangling=%0d",
             run_name, hf_tb_lbuf_pkg::reads, hf_tb_lbuf_pkg::dangle_reads, hf_tb_lbuf_pkg::fails,
             hf_tb_lbuf_pkg::fails_after_dangle);
    foreach (numbers[i]) begin
      int n = numbers[i];
      if (!at_start.exists(n)) continue;
      if (value[n] < at_start[n] || value[n] > at_end[n])
        failure("lbuf_model", $sformatf(
                "counter %0d reads %0d, the loop buffer model expects %0d to %0d (the unit raised %0d)",
                n, value[n], at_start[n], at_end[n], hf_tb_lbuf_pkg::raised[n]));
    end

    if (value[18] > 8 * value[14])
      port_error($sformatf("counter 18 reads %0d micro-ops for %0d loop-buffer blocks", value[18],
                           value[14]), 1);
    if (value[14] > 0 && value[16] == 0)
      port_error($sformatf("%0d loop-buffer blocks without a capture", value[14]), 1);
    causes = be.fences_done + be.asid_switches + be.ctx_switches + be.satp_switches + ctrl_clears;
    if (value[17] > causes)
      port_error($sformatf("counter 17 reads %0d discards for %0d fences, context switches and clears of CTRL[0]",
                           value[17], causes), 1);
    if (value[26] > be.pflushes_done)
      port_error($sformatf("counter 26 reads %0d ends by predictor flush for %0d flushes", value[26],
                           be.pflushes_done), 1);
    if (!lb_on_seen && (value[14] != 0 || value[16] != 0 || value[18] != 0))
      port_error($sformatf("loop buffer active with CTRL[0] clear: counters 14, 16, 18 read %0d, %0d, %0d",
                           value[14], value[16], value[18]), 1);

    // requirements of the directed loop programs
    if ($value$plusargs("lb_capture=%d", bound)) begin
      if (bound == 0 && (value[16] != 0 || value[14] != 0))
        port_error($sformatf("a body over the limits was captured (counter 16 %0d, counter 14 %0d)",
                             value[16], value[14]), 1);
      if (bound != 0) at_least("captures (counter 16)", value[16], 1);
    end
    if ($value$plusargs("min_lb_blocks=%d", bound))
      at_least("blocks from the loop buffer (counter 14)", value[14], bound);
    // A program whose every block holds the same number of micro-ops, so counter 18 must be that
    // number times counter 14, also when two blocks are written in one cycle. Supply goes on after
    // the trace, so counter 18 is read between two reads of counter 14.
    if ($value$plusargs("lb_block_uops=%d", bound)) begin
      longint unsigned blocks_before;
      longint unsigned block_uops;
      longint unsigned blocks_after;
      read_counter(14, blocks_before);
      read_counter(18, block_uops);
      read_counter(14, blocks_after);
      $display("METRIC %s block_uops blocks=%0d uops=%0d blocks_after=%0d per_block=%0d", run_name,
               blocks_before, block_uops, blocks_after, bound);
      if (block_uops < longint'(bound) * blocks_before ||
          block_uops > longint'(bound) * blocks_after)
        port_error($sformatf(
                   "counter 18 reads %0d micro-ops between reads of %0d and %0d blocks of %0d each",
                   block_uops, blocks_before, blocks_after, bound), 1);
    end
    if ($value$plusargs("min_lb_pct=%d", bound)) begin
      $display("COVERAGE %s loop-buffer share %0d of %0d micro-ops, bound %0d%%", run_name, value[18],
               value[18] + value[19], bound);
      if (value[18] * 100 < longint'(bound) * (value[18] + value[19]))
        failure("share", $sformatf("loop-buffer share %0d of %0d micro-ops, below %0d%%", value[18],
                                   value[18] + value[19], bound));
    end
    if ($value$plusargs("min_discards=%d", bound))
      at_least("bodies discarded (counter 17)", value[17], bound);
    if ($value$plusargs("min_end_mismatch=%d", bound))
      at_least("ends of supply by mismatch (counter 24)", value[24], bound);
    if ($value$plusargs("min_end_redirect=%d", bound))
      at_least("ends of supply by redirect (counter 25)", value[25], bound);
    if ($value$plusargs("min_end_flush=%d", bound))
      at_least("ends of supply by predictor flush (counter 26)", value[26], bound);
    if ($value$plusargs("min_end_discard=%d", bound))
      at_least("ends of supply by discard (counter 27)", value[27], bound);
    // a backend redirect ends at most one supply, so the ends by redirect beyond the redirects
    // sent were ended by redirects of the front end (early, delivery-stage or override)
    if ($value$plusargs("min_end_frontend=%d", bound))
      at_least("ends of supply by a front-end redirect (counter 25 less backend redirects)",
               value[25] > be.redirects_sent ? value[25] - be.redirects_sent : 0, bound);
    if ($test$plusargs("phase_file")) begin
      if (!phase_read)
        failure("setup", "counters 14 and 16 were not read where the measured part starts");
      else begin
        if ($value$plusargs("min_phase_captures=%d", bound))
          at_least("captures in the measured part (counter 16)", value[16] - phase_captures, bound);
        if ($value$plusargs("min_phase_blocks=%d", bound))
          at_least("loop-buffer blocks in the measured part (counter 14)", value[14] - phase_blocks,
                   bound);
      end
    end
    $display("COVERAGE %s loop-buffer overflows %0d, %0d of them in a cycle whose redirect names a lane in C; %0d triggers refused for the overflow tail; %0d captures whose oldest named lane in a cycle was the 49th micro-op or began the 17th block",
             run_name, hf_tb_lbuf_pkg::overflows, hf_tb_lbuf_pkg::overflows_named,
             hf_tb_lbuf_pkg::barred_overflow, hf_tb_lbuf_pkg::limit_at_named);
  endtask
`endif

  // A wrong way costs one cycle, or two when a line is installed in its compare cycle, so the
  // run may take at most that much longer to reach its last micro-op than the same run with
  // way prediction off, whose cycle count is given as +base_cycles.
  task automatic check_way_cost(longint unsigned ic_misses);
    longint unsigned way_replays;
    longint unsigned base_cycles;
    longint unsigned allowed;
    longint signed extra;
    int bound;
    read_counter(13, way_replays);
    $display("METRIC %s way_cost cycles=%0d replays=%0d ic_misses=%0d", run_name,
             be.trace_done_cycle, way_replays, ic_misses);
    if (!way_prediction) begin
      if (way_replays != 0)
        port_error($sformatf("counter 13 reads %0d way replays with way prediction off",
                             way_replays), 1);
      return;
    end
    if ($value$plusargs("min_replays=%d", bound))
      at_least("way replays (counter 13)", way_replays, bound);
    if (!$value$plusargs("base_cycles=%d", base_cycles) || base_cycles == 0) begin
      failure("setup", "way_cost run without +base_cycles from the run with way prediction off");
      return;
    end
    extra = longint'(be.trace_done_cycle) - longint'(base_cycles);
    allowed = way_replays + (ic_misses < way_replays ? ic_misses : way_replays);
    $display("METRIC %s way_cost base=%0d extra=%0d per_replay=%0.3f allowed=%0d", run_name,
             base_cycles, extra, way_replays ? real'(extra) / way_replays : 0.0, allowed);
    if (extra > longint'(allowed))
      failure("cycles", $sformatf("%0d way replays cost %0d cycles at rename, above %0d",
                                  way_replays, extra, allowed));
  endtask

  // mispredicts of the instruction at +mispredict_pc, at most +max_mispredicts; counter 4 is read
  // beside them, which counts the indirect jumps other than returns
  task automatic check_pc_mispredicts();
    bit [63:0] pc;
    int bound;
    int instances;
    int repaired;
    longint unsigned indirect;
    if (!$value$plusargs("mispredict_pc=%h", pc) ||
        !$value$plusargs("max_mispredicts=%d", bound)) begin
      failure("setup", "+mispredict_pc needs +max_mispredicts");
      return;
    end
    instances = 0;
    repaired = 0;
    foreach (be.trace_pc[i])
    if (be.trace_pc[i] == pc) begin
      instances++;
      if (be.mispredicted.exists(i)) repaired++;
    end
    read_counter(4, indirect);
    $display("METRIC %s pc_mispredicts pc=%h instances=%0d mispredicted=%0d counter4=%0d bound=%0d",
             run_name, pc, instances, repaired, indirect, bound);
    if (instances == 0) failure("setup", $sformatf("no trace entry at %h", pc));
    else if (repaired > bound)
      failure("mispredict", $sformatf("%0d of %0d instances at %h mispredicted, above %0d",
                                      repaired, instances, pc, bound));
  endtask

  // Which blocks read four data ways is not visible at the ports, so the way rules after an
  // override are not checked here. Counter 11 must still lie between one and four reads per
  // access, plus one read for each reread, of which there is at most one per way replay.
  task automatic check_override_lag(longint unsigned ic_misses, longint unsigned way_reads);
    longint unsigned accesses;
    longint unsigned way_replays;
    longint unsigned overrides;
    int bound;
    read_counter(9, accesses);
    read_counter(13, way_replays);
    read_counter(6, overrides);
    $display("METRIC %s override_lag overrides=%0d ic_misses=%0d accesses=%0d way_reads=%0d replays=%0d",
             run_name, overrides, ic_misses, accesses, way_reads, way_replays);
    if ($value$plusargs("min_overrides=%d", bound))
      at_least("F2 overrides (counter 6)", overrides, bound);
    if ($value$plusargs("min_misses=%d", bound))
      at_least("icache misses (counter 10)", ic_misses, bound);
    if (way_reads < accesses || way_reads > 4 * accesses + way_replays)
      port_error($sformatf("counter 11 reads %0d data-way reads for %0d accesses and %0d replays",
                           way_reads, accesses, way_replays), 1);
  endtask

  // lower bounds that a micro-op cache program sets for its counters
  task automatic check_uc_counts(longint unsigned uc_blocks);
    longint unsigned early;
    longint unsigned ic_blocks;
    int bound;
    read_counter(7, early);
    read_counter(15, ic_blocks);
    $display("METRIC %s uc_path uc_blocks=%0d ic_blocks=%0d early_redirects=%0d loop_exits=%0d",
             run_name, uc_blocks, ic_blocks, early, be.loop_exit_blocks);
    if ($value$plusargs("min_uc_blocks=%d", bound))
      at_least("blocks from the micro-op cache (counter 14)", uc_blocks, bound);
    if ($value$plusargs("min_ic_blocks=%d", bound))
      at_least("blocks through the icache with the micro-op cache on (counter 15)", ic_blocks, bound);
    if ($value$plusargs("min_early=%d", bound))
      at_least("early redirects (counter 7)", early, bound);
    if ($value$plusargs("min_loop_exits=%d", bound))
      at_least("loop exit iterations past the cached back edge", be.loop_exit_blocks, bound);
`ifndef HF_BUILD_E
    // fences of the backend in a run without fences of the program invalidate the micro-op cache
    // once each
    if (be.fence_count > 0 && be.program_fences_done == 0) begin
      longint unsigned invalidations;
      read_counter(17, invalidations);
      $display("METRIC %s uc_invalidations counter17=%0d fences=%0d", run_name, invalidations,
               be.fences_done);
      if (invalidations != be.fences_done)
        port_error($sformatf("counter 17 reads %0d invalidations for %0d fences", invalidations,
                             be.fences_done), 1);
    end
    if ($value$plusargs("min_moved_pairs=%d", bound))
      at_least("fills that replace a two-way line of their block from another head way",
               u_ifu.u_uopc.g_cache.u_cache.u_pair_checker.moved_pairs, bound);
`endif
    if ($value$plusargs("min_uc_pct=%d", bound)) begin
      longint unsigned uc_uops;
      longint unsigned decoded_uops;
      read_counter(18, uc_uops);
      read_counter(19, decoded_uops);
      $display("METRIC %s uc_share uc=%0d total=%0d", run_name, uc_uops, uc_uops + decoded_uops);
      if (uc_uops + decoded_uops == 0 || uc_uops * 100 < longint'(bound) * (uc_uops + decoded_uops))
        port_error($sformatf("micro-op cache share %0d of %0d micro-ops, below %0d%%", uc_uops,
                             uc_uops + decoded_uops, bound), 1);
    end
  endtask

  function automatic void at_least(string what, longint unsigned value, int bound);
    $display("COVERAGE %s %s hits=%0d bound=%0d", run_name, what, value, bound);
    if (value < longint'(bound)) begin
      $display("COVERAGE-MISS %s %s", run_name, what);
      failure("cover", $sformatf("%s: %0d, below %0d", what, value, bound));
    end
  endfunction

  // CTRL[0] cleared and set again in turn every period cycles from the first micro-op, until
  // delivery passes nine tenths of the trace, so no write is cut off at the end of the test
  bit [31:0] ctrl_value = `HF_CTRL_RESET;
  int ctrl_toggles;
  task automatic toggle_ctrl(int period);
    while (!(be.first_uop_cycle != 0 || be.failed || be.done)) @(posedge clk);
    forever begin
      repeat (period) @(posedge clk);
      if (be.failed || be.done || be.exp_idx >= be.trace_pc.size() * 9 / 10) break;
      ctrl_value[`HF_CTRL_UC_EN] = !ctrl_value[`HF_CTRL_UC_EN];
      apb_write(AddrCtrl, ctrl_value);
      ctrl_toggles++;
      if (!ctrl_value[`HF_CTRL_UC_EN]) ctrl_clears++;
      $display("NOTE %s CTRL written %h at trace entry %0d", run_name, ctrl_value, be.exp_idx);
    end
  endtask

  // predictor flush, by CMD[0] or by context_switch with CTRL[3]
  task automatic predictor_flush(bit by_context);
    be.pflush_quiet = 1;
    if (by_context) begin
      apb_write(AddrCtrl, `HF_CTRL_RESET | (32'h1 << `HF_CTRL_CTXFLUSH_EN));
      @(negedge clk);
      context_switch = 1'b1;
      @(negedge clk);
      context_switch = 1'b0;
    end else apb_write(AddrCmd, 32'h1);
    apb_expect(AddrStatus, 32'h1, 32'h1, "STATUS[0] after a predictor flush request");
    be.pflush_sent = 0;
    be.pflush_request = 1;
    while (!(be.pflush_sent || be.failed)) @(posedge clk);
    while (!(!be.pflush_check || be.failed)) @(posedge clk);
    apb_expect(AddrStatus, 32'h1, 32'h0, "STATUS[0] after fetch restarted");
  endtask

  task automatic run_test();
    string trace_file;
    string path;
    int value;
    bit [63:0] page;
    int satp_mode;
    longint unsigned max_cycles;
    bit measure;

    hf_tlm_pkg::commit_stream_on = 1;
    if (!$value$plusargs("satp_mode=%d", satp_mode)) satp_mode = 0;
    if (test_name == "runoff") build_runoff(satp_mode);
    else if (test_name == "runoff_straddle") build_runoff(satp_mode, 1);
    else if (test_name == "badjump") build_badjump();
    else if (test_name == "crossjump") build_crossjump($test$plusargs("down"));
    else if (test_name == "directjump") build_directjump();
    else if (test_name == "wrap") build_wrap();
    else if (!$value$plusargs("trace=%s", trace_file) || !be.load_trace(trace_file)) begin
      failure("setup", $sformatf("trace file missing or empty: %s", trace_file));
      finish_test();
    end

    // translation and privilege
    be.asid = 16'h0005;
    if (satp_mode == 0) begin
      bif.satp = '0;
      bif.priv = `HF_PRIV_M;
    end else begin
      bif.satp = {4'(satp_mode), be.asid, 44'h0008_0400};
      bif.priv = `HF_PRIV_S;
    end
    if ($value$plusargs("priv=%d", value)) bif.priv = 2'(value);
    be.machine_mode = bif.priv == `HF_PRIV_M;

    be.start_pc = be.trace_pc[0];
    reset_pc = be.trace_pc[0];
    sb.redirected(be.start_pc, 0, 0);
    if ($value$plusargs("ready_pct=%d", value)) be.ready_pct = value;
    else be.ready_pct = 75;
    if ($value$plusargs("inject_period=%d", value)) be.inject_period = value;
    if ($value$plusargs("stall_permille=%d", value)) be.stall_permille = value;
    if ($value$plusargs("stall_min=%d", value)) be.stall_min = value;
    if ($value$plusargs("stall_max=%d", value)) be.stall_max = value;
    if ($test$plusargs("directed_aliases")) hf_tb_directed::map_aliases();
    if ($value$plusargs("watchdog=%d", value)) be.watchdog_limit = value;
    // drawn only for stalls of their own stream, so that the random streams of other runs stay
    // as they were
    if (be.stall_max != 0 && be.stall_permille == 0) be.stall_state = $urandom | 32'h1;
    if ($value$plusargs("max_cycles=%d", value)) max_cycles = value;
    else max_cycles = 64'd60 * be.trace_pc.size() + 100000;
    measure = 0;

    // expected fetch faults
    if ($value$plusargs("axi_err_page=%h", page)) be.fault_page_cause[page] = `HF_XC_IAF;
    if ($value$plusargs("axi_decerr_page=%h", page)) be.fault_page_cause[page] = `HF_XC_IAF;
    if ($value$plusargs("ptw_pf_page=%h", page)) be.fault_page_cause[page] = `HF_XC_IPF;
    if ($value$plusargs("ptw_af_page=%h", page)) be.fault_page_cause[page] = `HF_XC_IAF;
    if ($value$plusargs("ptw_nox_page=%h", page)) be.fault_page_cause[page] = `HF_XC_IPF;

    case (test_name)
      "run": measure = satp_mode == 0 && be.inject_period == 0;
      "reset": begin
        be.restart_on_reset = 1;
        reset_pc = be.trace_pc[0] + 64;
      end
      "fence": begin
        be.fence_period = 60;
        be.fence_count = 4;
        be.next_fence_cycle = 1100;
        be.fence_vma = satp_mode != 0;
        be.retire_min = 4;
        be.retire_max = 24;
      end
      "pflush": be.pflush_restart = $test$plusargs("pflush_restart");
      "fault": begin
        if (be.fault_page_cause.size() == 0) begin
          failure("setup", "fault test without a fault page plusarg");
          finish_test();
        end
      end
      "badpc": begin
        be.bad_target_mode = 1;
        if (satp_mode == 0) begin
          be.bad_target = 64'h0000_1000_8000_0000;
          be.bad_cause  = `HF_XC_IAF;
        end else begin
          be.bad_target = satp_mode == 9 ? 64'h0000_8000_0000_0000 : 64'h0000_0100_8000_0000;
          be.bad_cause  = `HF_XC_IPF;
        end
        be.bad_reset = $test$plusargs("bad_reset");
        if (be.bad_reset) reset_pc = be.bad_target;
      end
      "rate", "ret_rate": begin
        be.ready_pct  = 100;
        be.retire_min = 1;
        be.retire_max = 2;
      end
      "lat_ic", "lat_uc", "lat_uc_hit", "lat_way", "lat_lb": begin
        be.ready_pct  = 100;
        be.retire_min = 8;
        be.retire_max = 30;
        be.lat_mode   = test_name == "lat_ic" ? 1 : test_name == "lat_way" ? 3 :
            test_name == "lat_lb" ? 4 : 2;
        be.lat_full   = $test$plusargs("lat_full");
        be.lat_youngest = $test$plusargs("lat_youngest");
        be.lat_refill = $test$plusargs("lat_refill");
        if ($value$plusargs("lat_hold=%d", value)) be.lat_hold = value;
      end
      "loop_cycles": begin
        be.ready_pct  = 100;
        be.retire_min = 8;
        be.retire_max = 8;
      end
      "way_cost": begin
        be.ready_pct  = 100;
        be.retire_min = 8;
        be.retire_max = 8;
      end
      "override_lag": be.ready_pct = 100;
      "ooo": begin
        if ($value$plusargs("ooo_pct=%d", value)) be.ooo_pct = value;
        else be.ooo_pct = 70;
      end
      "redirects": begin
        be.ooo_pct = 70;
        be.ooo_gap_min = 1;
        be.burst_pct = 50;
        if (be.inject_period == 0) be.inject_period = 30;
        be.retire_min = 1;
        be.retire_max = 6;
      end
      "rasovf", "ras_empty", "decay", "kernel", "straddle_loop", "uc", "lb", "ind_loop": ;
      "span", "hold": ;
      "ctx": begin
        string kind;
        if (!$value$plusargs("ctx_kind=%s", kind)) kind = "priv";
        be.ctx_kind = kind == "mode" ? 1 : kind == "asid" ? 2 : 0;
        be.ctx_switch_max = 4;
        be.next_ctx_cycle = 2000;
        if (kind == "asid") begin
          u_ptw.spaces = 1;
          u_l2.poison_other_spaces = 1;
        end
      end
      "topedge": begin
        bit [63:0] edge_page;
        bit [63:0] top_page;
        if (!$value$plusargs("edge_page=%h", edge_page)) begin
          failure("setup", "topedge test without +edge_page");
          finish_test();
        end
        top_page = satp_mode == 0 ? 64'h0000_0fff_ffff_f000 :
            satp_mode == 8 ? 64'h0000_003f_ffff_f000 : 64'h0000_7fff_ffff_f000;
        be.relocate(edge_page, top_page);
        if (satp_mode == 0) hf_tb_pkg::alias_page[32'(top_page >> 12)] = 32'(edge_page >> 12);
        else begin
          #1;
          u_ptw.map_page(36'(top_page >> 12), u_ptw.lookup(36'(edge_page >> 12)));
        end
      end
      "smc": begin
        string stores_file;
        void'($value$plusargs("remap_page=%h", be.remap_page));
        void'($value$plusargs("remap_alt=%h", be.remap_alt));
        if (!$value$plusargs("stores=%s", stores_file) || !be.load_stores(stores_file)) begin
          failure("setup", "smc test without a readable +stores file");
          finish_test();
        end
        be.program_fences = 1;
        be.retire_min = 4;
        be.retire_max = 24;
      end
      "runoff_straddle": begin
        be.quiet_after_fault = 200;
        be.ready_pct = 100;
      end
      "runoff", "badjump", "crossjump", "directjump": begin
        be.runoff_mode = 1;
        be.runoff_rounds = 6;
        be.ready_pct = 100;
      end
      "asid": begin
        be.asid_switch_max = 4;
        be.next_switch_cycle = 2500;
        u_ptw.spaces = 1;
        u_l2.poison_other_spaces = 1;
      end
      "prefetch", "wrap": be.ready_pct = 100;
      // the default retirement, slow enough that training finds the hit way of the next block
      "ret_way": ;
      default: begin
        failure("setup", $sformatf("unknown test %s", test_name));
        finish_test();
      end
    endcase

    if ($value$plusargs("retire_min=%d", value)) be.retire_min = value;
    if ($value$plusargs("retire_max=%d", value)) be.retire_max = value;
    be.prompt_empty_commit = $test$plusargs("prompt_empty_commit");
    if ($value$plusargs("resolve_min=%d", value)) be.resolve_min = value;
    if ($value$plusargs("resolve_max=%d", value)) be.resolve_max = value;
    if ($value$plusargs("span_from=%d", value)) be.span_from = value;
    if ($value$plusargs("span_count=%d", value)) be.span_count = value;
    if ($value$plusargs("fault_stop=%d", value)) be.fault_stop = value;
    if ($value$plusargs("fence_count=%d", value)) be.fence_count = value;
    if ($value$plusargs("fence_period=%d", value)) be.fence_period = value;
    be.fence_mix = $test$plusargs("fence_mix");

    fork
      be.run();
    join_none
    // outside the fork below, whose end would cut a read at the end of the trace
    if ($test$plusargs("span_from"))
      fork
        read_span_counters();
      join_none

    // reset alone, then an APB access in the first cycle after it
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    apb_expect(AddrId, 32'hffff_ffff, IdValue, "ID in the first cycle after reset");
    check_registers();
    if (test_name == "lat_ic" || test_name == "lat_way") begin
      apb_write(AddrCtrl, `HF_CTRL_RESET & ~(32'h1 << `HF_CTRL_UC_EN));
    end
    if ($value$plusargs("ctrl=%h", value)) begin
      ctrl_value = 32'(value);
      apb_write(AddrCtrl, 32'(value));
      way_prediction = value[`HF_CTRL_WAYPRED_EN];
      uop_cache_on = value[`HF_CTRL_UC_EN];
    end
    if (test_name == "prefetch") begin
      if (!$value$plusargs("prefetch=%d", value)) value = 1;
      prefetch_on = value != 0;
      apb_write(AddrCtrl, prefetch_on ? `HF_CTRL_RESET :
                `HF_CTRL_RESET & ~(32'h1 << `HF_CTRL_PREFETCH_EN));
      apb_expect(AddrCtrl, 32'h1 << `HF_CTRL_PREFETCH_EN, prefetch_on << `HF_CTRL_PREFETCH_EN,
                 "CTRL[2] after the prefetch setting");
    end
    lb_watch = 1;

    // the inner fork keeps disable fork away from the backend process
    fork
      begin
        fork
          begin
            while (!(be.done || be.failed)) @(posedge clk);
          end
          begin
            while (!(tb_cycle > max_cycles)) @(posedge clk);
            be.fail("watchdog", $sformatf(
                    "cycle limit %0d reached at trace entry %0d of %0d",
                    max_cycles,
                    be.exp_idx,
                    be.trace_pc.size()
                    ));
          end
          begin
            if (test_name == "reset" && $value$plusargs("reset_redirect_gap=%d", value)) begin
              while (!(be.exp_idx > 20)) @(posedge clk);
              reset_at_redirect(value);
              apb_expect(AddrId, 32'hffff_ffff, IdValue, "ID in the first cycle after reset");
              apb_expect(AddrStatus, 32'h1, 32'h1, "STATUS[0] during the sweep after reset");
`ifdef HF_BUILD_E
            end else if (test_name == "reset" && $value$plusargs("reset_lb=%s", path)) begin
              reset_in_loop_buffer(path);
              apb_expect(AddrId, 32'hffff_ffff, IdValue, "ID in the first cycle after reset");
              apb_expect(AddrStatus, 32'h1, 32'h1, "STATUS[0] during the sweep after reset");
`endif
            end else if (test_name == "reset") begin
              longint unsigned deadline;
              bit walks;
              while (!(be.exp_idx > 0)) @(posedge clk);
              deadline = tb_cycle + 4000;
              while (!((axi_outstanding > 0 && ptw_outstanding > 0) || tb_cycle > deadline))
              @(posedge clk);
              if (axi_outstanding == 0) while (!(axi_outstanding > 0)) @(posedge clk);
              walks = ptw_outstanding > 0;
              $display("NOTE %s reset at trace entry %0d with %0d bursts and %0d walks outstanding",
                       run_name, be.exp_idx, axi_outstanding, ptw_outstanding);
              if (!walks && satp != 0)
                $display(
                    "COVERAGE-MISS %s no walk was outstanding when reset was asserted", run_name
                );
              reset_cycles(6);
              apb_expect(AddrId, 32'hffff_ffff, IdValue, "ID in the first cycle after reset");
              apb_expect(AddrStatus, 32'h1, 32'h1, "STATUS[0] during the sweep after reset");
            end
`ifdef HF_BUILD_E
            if ($test$plusargs("lb_poll")) fork poll_captures(); join_none
            if ($value$plusargs("phase_file=%s", path)) fork read_phase_counters(path); join_none
`endif
            if ($value$plusargs("ctrl_toggle=%d", value)) fork toggle_ctrl(value); join_none
            if ($test$plusargs("hold_cycles")) fork hold_rename(); join_none
            if ($test$plusargs("early_from")) count_early_redirects();
            if (test_name == "ret_rate" || $test$plusargs("quiet_window")) count_window_overrides();
            if (test_name == "ret_way") count_window_rereads();
            if (test_name == "pflush") begin
              while (!(be.exp_idx > be.trace_pc.size() / 4)) @(posedge clk);
              predictor_flush(0);
              while (!(be.exp_idx > be.trace_pc.size() / 2)) @(posedge clk);
              predictor_flush(1);
            end
            while (!(be.done || be.failed)) @(posedge clk);
          end
        join_any
        disable fork;
      end
    join

    if (test_name == "pflush" && be.pflushes_done < 2 && !be.failed)
      failure("cover", $sformatf("only %0d predictor flushes completed", be.pflushes_done));
    if ((test_name == "fence" || $test$plusargs("fence_count")) &&
        be.fences_done < be.fence_count && !be.failed)
      failure("cover", $sformatf("only %0d of %0d fences completed", be.fences_done,
                                 be.fence_count));
    // a loop held in the loop buffer has no miss for a fence to meet
    if (test_name == "fence" && be.fences_with_misses == 0 && !be.failed &&
        !$test$plusargs("fence_misses_optional"))
      failure("cover", "no fence was raised with bursts outstanding");
    if (test_name == "fence")
      $display(
          "NOTE %s %0d fences, %0d with bursts outstanding",
          run_name,
          be.fences_done,
          be.fences_with_misses
      );

    if ($test$plusargs("ptw_align") || $test$plusargs("axi_align")) begin
      $display("NOTE %s %0d walks and %0d bursts accepted, %0d walk answers and %0d last beats within two cycles of the end of a rename stall",
               run_name, u_ptw.walks_accepted, u_l2.bursts_accepted, release_walk_answers,
               release_last_beats);
      if ($test$plusargs("ptw_align") && satp_mode != 0)
        cover_point("walk_answer_at_stall_end", release_walk_answers, 1);
      if ($test$plusargs("axi_align"))
        cover_point("last_beat_at_stall_end", release_last_beats, 1);
    end
    if (test_name == "fence" && be.stall_max != 0)
      cover_point("fence_in_rename_stall", be.fences_in_stall, 1);

    if (test_name == "redirects") begin
      $display("NOTE %s %0d redirects in the cycle after another, %0d older mispredicts in the cycle after a younger one, %0d commits of a block named by a mispredict and %0d by a replay or flush in the same cycle",
               run_name, be.back_to_back, be.ooo_next_cycle, be.mispredict_commits,
               be.refetch_commits);
      cover_point("back_to_back_redirects", be.back_to_back, 1);
      cover_point("back_to_back_redirects_naming_one_block", be.back_to_back_same_block, 1);
      cover_point("older_mispredict_after_younger", be.ooo_pairs, 1);
      cover_point("older_mispredict_in_next_cycle", be.ooo_next_cycle, 1);
      cover_point("mispredict_and_commit_of_one_block", be.mispredict_commits, 1);
      cover_point("refetch_and_commit_of_one_block", be.refetch_commits, 1);
    end
    if ($test$plusargs("early_from") && !early_window_read && !be.failed)
      failure("cover", "the early-redirect window was not read before the test ended");
    if (test_name == "pflush" && be.pflush_restart)
      cover_point("restart_after_flush_redirect", be.pflush_restarts, 1);
    if (test_name == "ooo") begin
      $display("NOTE %s %0d younger mispredicts sent ahead of an older one, %0d candidates",
               run_name, be.ooo_pairs, be.ooo_candidates);
      if (be.ooo_pairs < 10 && !be.failed)
        failure("cover", $sformatf("only %0d out-of-order mispredict pairs", be.ooo_pairs));
    end
    if (test_name == "rasovf" && be.done && !be.failed) check_return_stack();
    if (test_name == "ras_empty" && be.done && !be.failed) check_empty_returns();
    if ((test_name == "runoff" || test_name == "badjump" || test_name == "crossjump" ||
         test_name == "directjump") && be.runoff_done < be.runoff_rounds && !be.failed)
      failure("cover", $sformatf("only %0d of %0d faults at %h", be.runoff_done, be.runoff_rounds,
                                 be.runoff_pc));
    if (test_name == "topedge")
      cover_point("fault_at_invalid_fetch_address", be.invalid_faults, 1);
    if (test_name == "smc") begin
      $display("NOTE %s %0d program fences, %0d with bursts outstanding, %0d page remaps", run_name,
               be.program_fences_done, be.fences_i_with_misses, be.remaps_done);
      if (be.remap_page != 0) cover_point("page_remap", be.remaps_done, 1);
      else
        cover_point("trained_branch_overwritten", be.overwritten_branches,
                    $test$plusargs("require_overwrite"));
      cover_point("program_fence", be.program_fences_done, 1);
      cover_point("program_fence_with_misses", be.fences_i_with_misses, 1);
    end
    if (test_name == "asid") begin
      $display("NOTE %s %0d address-space switches, %0d with a walk in flight, %0d stale walk answers, %0d bursts read as zero",
               run_name, be.asid_switches, be.asid_switches_with_walks, u_ptw.stale_answers,
               u_l2.poisoned_bursts);
      if (be.asid_switches < be.asid_switch_max && !be.failed)
        failure("cover", $sformatf("only %0d address-space switches", be.asid_switches));
      cover_point("switch_with_walk_in_flight", be.asid_switches_with_walks, 1);
      if (u_ptw.walks_accepted == walks_at_switch && uops_seen > uops_at_switch)
        switches_without_walk++;
      if (switches_without_walk > 0)
        port_error($sformatf("%0d address-space switches were followed by delivery without a walk",
                             switches_without_walk), 1);
    end
    // a refill under the last ASID shows that the walker and the memory model agree on its space
    if (u_l2.poison_other_spaces)
      cover_point("refill_in_last_space", u_l2.current_space_bursts - bursts_at_switch, 1);
    if (test_name == "straddle_loop" && be.done && !be.failed) check_straddle_branch();
    if (test_name == "ind_loop" && be.done && !be.failed) check_indirect_misses();
    if ($value$plusargs("min_straddle_reuse=%d", value)) begin
      if ($test$plusargs("ctrl_toggle")) $display("NOTE %s %0d writes of CTRL[0]", run_name, ctrl_toggles);
      at_least("reuses of the pointer after a straddle delivered from the micro-op cache",
               straddle_reuses, value);
    end
    if (test_name == "ctx") begin
      $display("NOTE %s %0d context switches", run_name, be.ctx_switches);
      if (be.ctx_switches < be.ctx_switch_max && !be.failed)
        failure("cover", $sformatf("only %0d context switches", be.ctx_switches));
    end

    if (!be.done && !be.failed) be.fail("watchdog", "test ended before the program completed");
    if (sb.checked == 0 && !be.failed) be.fail("scoreboard", "no micro-op was checked");
    if (!be.failed) report_end(measure);

    // block rate over the window, bounded by +max_bubbles cycles a block above one
    if (test_name == "rate" || test_name == "ret_rate" || $test$plusargs("max_bubbles")) begin
      int bubbles;
      bit bounded;
      bounded = $value$plusargs("max_bubbles=%d", bubbles);
      $display(
          "METRIC %s block_rate cycles=%0d blocks=%0d allocs=%0d ftq_full=%0d max_bubbles=%0d",
          run_name, be.window_cycles, be.window_blocks, window_allocs, window_full,
          bounded ? bubbles : -1);
      if (be.window_blocks == 0) failure("cover", "no block was delivered in the rate window");
      else if (bounded && be.window_cycles > be.window_blocks * (1 + bubbles))
        failure("rate", $sformatf(
                "%0d cycles for %0d blocks in the rate window (%0.3f a block), above %0d a block",
                be.window_cycles, be.window_blocks, real'(be.window_cycles) / be.window_blocks,
                1 + bubbles));
    end
    if (test_name == "ret_rate") begin
      $display("METRIC %s window_overrides overrides=%0d", run_name, window_overrides);
      if (!window_overrides_read) failure("setup", "counter 6 was not read around the rate window");
      else if (window_overrides != 0)
        failure("mispredict", $sformatf(
                "%0d F2 overrides in the rate window, where every block hits the micro-BTB",
                window_overrides));
    end
    if (test_name == "rate" && $test$plusargs("one_block_per_cycle")) begin
      if (be.window_blocks == 0) port_error("no block was delivered in the rate window", 1);
      else if (be.window_cycles > be.window_blocks)
        port_error($sformatf("%0d cycles for %0d blocks in the rate window, above 1 cycle per block",
                             be.window_cycles, be.window_blocks), 1);
    end
    // no F2 override in the rate window of a program whose blocks all hit the micro-BTB there
    if ($test$plusargs("quiet_window")) begin
      $display("METRIC %s window_overrides overrides=%0d", run_name, window_overrides);
      if (!window_overrides_read) failure("setup", "counter 6 was not read around the rate window");
      else if (window_overrides != 0)
        failure("mispredict", $sformatf("%0d F2 overrides in the rate window", window_overrides));
    end
    // a return whose target comes from the stage record or the stack top sends no way, so fetch
    // takes the set's last hit way, which is right for both return lines once they are filled
    if (test_name == "ret_way") begin
      $display("METRIC %s window_rereads rereads=%0d", run_name, window_rereads);
      if (!window_rereads_read) failure("setup", "counter 13 was not read around the rate window");
      else if (window_rereads != 0)
        failure("mispredict", $sformatf("%0d icache way rereads in the rate window",
                                        window_rereads));
    end
    if (test_name == "lat_ic" || test_name == "lat_uc" || test_name == "lat_uc_hit" ||
        test_name == "lat_way" || test_name == "lat_lb")
      $display(
          "METRIC %s latency samples=%0d max=%0d mean=%0.2f straddle_samples=%0d straddle_max=%0d",
          run_name,
          be.lat_samples,
          be.lat_max,
          be.lat_samples ? real'(be.lat_sum) / be.lat_samples : 0.0,
          be.lat_straddle_samples,
          be.lat_straddle_max
      );

    report_span();
    if (!be.failed) check_span();
    if ($test$plusargs("hold_cycles") && !be.failed) check_hold();
    if ($test$plusargs("mispredict_pc") && be.done && !be.failed) check_pc_mispredicts();

    if (be.failed) $display("ERROR %s: %s", run_name, be.fail_reason);
    $display("RESULT %s checked=%0d errors=%0d port_errors=%0d", run_name, sb.checked, sb.errors,
             port_errors);
    finish_test();
  endtask

  // counters where the measured span starts and where it ends
`ifdef HF_BUILD_E
  int span_numbers[6] = '{14, 15, 18, 19, 24, 16};
`else
  int span_numbers[5] = '{14, 15, 18, 19, 16};
`endif
  longint unsigned span_counters[int];
  bit span_read;

  task automatic read_span_counters();
    longint unsigned at_start[int];
    while (!(be.span_started || be.failed)) @(posedge clk);
    if (be.failed) return;
    foreach (span_numbers[i]) read_counter(span_numbers[i], at_start[span_numbers[i]]);
    while (!(be.span_ended || be.failed)) @(posedge clk);
    if (be.failed) return;
    foreach (span_numbers[i]) begin
      read_counter(span_numbers[i], span_counters[span_numbers[i]]);
      span_counters[span_numbers[i]] -= at_start[span_numbers[i]];
    end
    span_read = 1;
  endtask

  // loop-buffer share bound of the span, from +min_span_lb_pct or the file of +min_span_lb_file
  function automatic bit span_share_bound(output int bound);
    string path;
    int fd;
    bound = 0;
    if ($value$plusargs("min_span_lb_pct=%d", bound)) return 1;
    if (!$value$plusargs("min_span_lb_file=%s", path)) return 0;
    fd = $fopen(path, "r");
    if (fd == 0) return 0;
    if ($fscanf(fd, "%d", bound) != 1) bound = -1;
    $fclose(fd);
    return bound >= 0;
  endfunction

  task automatic report_span();
    string line;
    longint unsigned base;
`ifdef HF_BUILD_E
    int bound;
`endif
    if (!be.span_ended) return;
    line = $sformatf("METRIC %s span cycles=%0d first=%0d last=%0d", run_name,
                     be.span_end_cycle - be.span_start_cycle, be.span_start_cycle,
                     be.span_end_cycle);
    if ($value$plusargs("base_span=%d", base)) line = {line, $sformatf(" base=%0d", base)};
    if (span_read)
      line = {line, $sformatf(" uc_blocks=%0d ic_blocks=%0d fills=%0d uc_uops=%0d decoded=%0d",
                              span_counters[14], span_counters[15], span_counters[16],
                              span_counters[18], span_counters[19])};
`ifdef HF_BUILD_E
    if (span_read) line = {line, $sformatf(" end_mismatch=%0d", span_counters[24])};
    if (span_share_bound(bound)) line = {line, $sformatf(" share_bound=%0d", bound)};
`endif
    $display("%s", line);
  endtask

  // Cycles over the span against those of a run of the same seed with other settings
  // (+base_span, from the span line of that run), and in E the loop-buffer share of the span.
  task automatic check_span();
    longint unsigned cycles;
    longint unsigned base;
    int bound;
    bit share;
`ifdef HF_BUILD_E
    share = $test$plusargs("min_span_lb_pct") || $test$plusargs("min_span_lb_file");
`else
    share = 0;
`endif
    if (!$test$plusargs("span_from") && !$test$plusargs("base_span") && !share) return;
    if (!be.span_ended) begin
      failure("setup", "the measured span of trace entries was not reached");
      return;
    end
    cycles = be.span_end_cycle - be.span_start_cycle;
    if ($test$plusargs("base_span")) begin
      if (!$value$plusargs("base_span=%d", base) || base == 0)
        failure("setup", "+base_span without the cycle count of the base run");
      else if (cycles > base)
        failure("cycles", $sformatf("%0d cycles over the span, the base run took %0d", cycles,
                                    base));
    end
    if (!share) return;
    if (!span_share_bound(bound))
      failure("setup", "no bound of the loop-buffer share of the measured span");
    else if (!span_read)
      failure("setup", "the loop-buffer counters were not read at both ends of the measured span");
    else if (span_counters[18] + span_counters[19] == 0 ||
             span_counters[18] * 100 < longint'(bound) * (span_counters[18] + span_counters[19]))
      failure("share", $sformatf(
              "loop-buffer share %0d of %0d micro-ops over the measured span, below %0d%%",
              span_counters[18], span_counters[18] + span_counters[19], bound));
  endtask

  // Rename is held for hold_cycles from trace entry hold_at, or from the fault micro-op numbered
  // hold_fault. Counters 6, 7, 9 and 11 are read 400 cycles in and at the end of the hold, and
  // counters 6 and 7 also from its first cycle.
  bit hold_done;
  longint unsigned hold_redirects[2];
  bit hold_group_waiting;
  longint unsigned hold_start;
  longint unsigned hold_counts[2][4];
  int hold_numbers[4] = '{6, 7, 9, 11};

  // walk answers and last refill beats seen within two cycles of the end of a rename stall
  int unsigned release_walk_answers;
  int unsigned release_last_beats;

  always @(posedge clk) begin
    if (rst_n === 1'b1 && hf_tb_pkg::rename_release_edge != 0 &&
        hf_tb_pkg::clock_edges + 3 >= hf_tb_pkg::rename_release_edge &&
        hf_tb_pkg::clock_edges < hf_tb_pkg::rename_release_edge + 2) begin
      if (s_ptw_rsp_valid) release_walk_answers++;
      if (m_axi_rvalid && m_axi_rready && m_axi_rlast) release_last_beats++;
    end
  end

  // walks of the faulting page (+ptw_pf_page) from the restart after the hold's fault
  bit walk_watch;
  bit walk_armed;
  bit walk_tag_watched[2];
  bit [`HF_VPN_W-1:0] walk_page;
  int unsigned page_walks;
  int unsigned page_faults;
  int unsigned page_rewalks;

  always @(posedge clk) begin
    if (!walk_watch) walk_tag_watched = '{0, 0};
    else if (rst_n === 1'b1) begin
      if (s_ptw_rsp_valid && walk_tag_watched[s_ptw_rsp_id]) begin
        walk_tag_watched[s_ptw_rsp_id] = 0;
        if (s_ptw_rsp_status == `HF_PTW_PF) begin
          walk_armed = 1;
          page_faults++;
        end
      end
      if (m_ptw_req_valid && m_ptw_req_ready && m_ptw_req_vpn == walk_page) begin
        walk_tag_watched[m_ptw_req_id] = 1;
        page_walks++;
        if (walk_armed) begin
          page_rewalks++;
          if (page_rewalks <= 5)
            $display("NOTE %s walk of page %h requested %0d cycles into the hold after its fault",
                     run_name, walk_page, tb_cycle - hold_start);
        end
      end
    end
  end

  task automatic hold_rename();
    int at;
    int cycles;
    int saved;
    int unsigned restarts;
    if (!$value$plusargs("hold_cycles=%d", cycles) || cycles < 500) begin
      failure("setup", "+hold_cycles of at least 500 is needed");
      return;
    end
    if ($value$plusargs("hold_at=%d", at))
      while (!(be.exp_idx >= at || be.failed || be.done)) @(posedge clk);
    else if ($value$plusargs("hold_fault=%d", at))
      while (!(be.faults_seen >= at || be.failed || be.done)) @(posedge clk);
    else begin
      failure("setup", "+hold_cycles needs +hold_at or +hold_fault");
      return;
    end
    if (be.failed || be.done) return;

    saved = be.ready_pct;
    be.ready_pct = 0;
    hold_start = tb_cycle;
    restarts = be.restarts;
    $display("NOTE %s rename held from cycle %0d at trace entry %0d", run_name, hold_start,
             be.exp_idx);

    // The reads run beside the wait for the fault's restart, which opens the walk watch, so that
    // no early walk escapes it.
    fork
      begin
        read_counter(6, hold_redirects[0]);
        read_counter(7, hold_redirects[1]);
      end
    join_none
    if ($test$plusargs("hold_fault") && $value$plusargs("ptw_pf_page=%h", walk_page)) begin
      while (!(be.restarts != restarts || tb_cycle > hold_start + 50)) @(posedge clk);
      walk_watch = 1;
    end

    while (tb_cycle < hold_start + 400) @(posedge clk);
    foreach (hold_numbers[n]) read_counter(hold_numbers[n], hold_counts[0][n]);
    while (tb_cycle < hold_start + cycles) @(posedge clk);
    hold_group_waiting = bif.uop_valid != 0;
    foreach (hold_numbers[n]) read_counter(hold_numbers[n], hold_counts[1][n]);
    walk_watch = 0;
    be.ready_pct = saved;
    hold_done = 1;
  endtask

  task automatic check_hold();
    longint unsigned rise[4];
    longint unsigned redirects;
    if (!hold_done) begin
      failure("setup", "rename was not held");
      return;
    end
    foreach (rise[n]) rise[n] = hold_counts[1][n] - hold_counts[0][n];
    redirects = hold_counts[1][0] + hold_counts[1][1] - hold_redirects[0] - hold_redirects[1];
    $display("METRIC %s hold overrides=%0d early=%0d whole_hold_redirects=%0d accesses=%0d way_reads=%0d page_walks=%0d page_faults=%0d rewalks=%0d",
             run_name, rise[0], rise[1], redirects, rise[2], rise[3], page_walks, page_faults,
             page_rewalks);
    if (!hold_group_waiting) failure("cover", "no group waited at rename at the end of the hold");

    // rename held and the queues full, so no icache array is read
    if ($test$plusargs("hold_idle") && (rise[2] != 0 || rise[3] != 0))
      failure("idle", $sformatf(
              "%0d icache accesses and %0d data-way reads from 400 cycles into the hold to its end",
              rise[2], rise[3]));

    // A faulting walk installs nothing, so only a new block that a redirect brings may walk the
    // page again. Counters 6 and 7 count the front-end redirects from the first cycle of the hold.
    if ($test$plusargs("hold_fault")) begin
      cover_point("faulting walk of the page during the hold", page_faults, 0);
      if (page_rewalks != 0 && redirects != 0)
        failure("setup", $sformatf("%0d overrides and early redirects in the hold, so walks after the fault are not judged",
                                   redirects));
      else if (page_rewalks != 0)
        failure("idle", $sformatf("%0d walks of page %h after its walk faulted, of %0d in the hold",
                                  page_rewalks, walk_page, page_walks));
    end
  endtask

  // fillers of the one-block branch loops (and, by position, chains of two, four and eight
  // blocks), and the trip counts of the loop ahead of the indirect jump
  int branch_shapes[3] = '{1, 3, 7};
  int ittage_trips[3] = '{6, 30, 60};

  // nested loop programs, measured over the instructions after NestSpanStart (+span_from)
  localparam int NestLength = 5500;
  localparam int NestSpanStart = 1500;
  // shaped nests lb_nest_<kind>_<n>, in the order of hf_tb_nest::shape_t, and their starts
  string nest_kinds[8] = '{"shared", "short", "sibling", "three", "full", "past", "call", "exit"};
  int nest_kind_starts[8] = '{5, 6, 5, 5, 4, 4, 5, 5};
  // random straddle loops, one per start of the edge_random runs, and the addi ahead of each call
  // into the faulting page
  localparam int EdgeStarts = 30;
  int fault_call_fillers[2] = '{35, 41};
  // seeds of the programs that call into 64 pages
  int page_call_seeds[2] = '{1, 2};

  initial begin
    string gen_dir;

    rst_n = 1'b0;
    context_switch = 1'b0;
    s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;
    s_apb_pwrite = 1'b0;
    s_apb_paddr = '0;
    s_apb_pwdata = '0;
    tb_cycle = 0;
    port_errors = 0;
    window_allocs = 0;
    window_full = 0;
    straddle_reuses = 0;
    ctrl_toggles = 0;
    ctrl_clears = 0;
    ctrl_held = `HF_CTRL_RESET;
    lb_watch = 0;
    lb_on_seen = 0;
    lb_off_reported = 0;
    uops_seen = 0;
    switches_seen = -1;

    sb = new;
    be = new(bif, sb);
`ifdef HF_BUILD_E
    gshare = new(hf_tlm_pkg::hf_pred_build::e());
`else
    gshare = new;
`endif
    if (!$value$plusargs("test=%s", test_name)) test_name = "run";
    if (!$value$plusargs("name=%s", run_name)) run_name = test_name;
    hf_tb_pkg::run_name = run_name;
    read_known();

    if (test_name == "gen") begin
      if (!$value$plusargs("gen_dir=%s", gen_dir)) gen_dir = ".";
      gen_jump_chain(gen_dir, "jchain8", 8, 4000);
      gen_jump_chain(gen_dir, "jchain128", 128, 4096);
      gen_jump_chain(gen_dir, "jchain1", 1, 4000);
      gen_jump_chain(gen_dir, "jchain2", 2, 4000);
      gen_jump_chain(gen_dir, "jchain4", 4, 4000);
      gen_straddle_loop(gen_dir, "straddle", 200);
      gen_straddle_branch(gen_dir, "straddle_branch", 40, 25);
      begin
        hf_tb_directed directed = new();
        if (!directed.gen_bogus_exit(gen_dir, 300) || !directed.gen_loop_exit(gen_dir, 300, 5) ||
            !directed.gen_ftq_reuse(gen_dir, 120) || !directed.gen_straddle(gen_dir, 400) ||
            !directed.gen_alias(gen_dir, 80, 12) || !directed.gen_decay(gen_dir, 3300) ||
            !directed.gen_cold_ubtb(gen_dir, 72, 60) || !directed.gen_stale_way(gen_dir, 24, 60) ||
            !directed.gen_ras_overflow(gen_dir, 36, 60) || !directed.gen_way_cost(gen_dir, 120) ||
            !directed.gen_override_lag(gen_dir, 12) || !directed.gen_ras_empty(gen_dir, 300) ||
            !directed.gen_ras_alternate(gen_dir, "ras_alternate", 400, 2) ||
            !directed.gen_ras_alternate(gen_dir, "ras_alternate_near", 800, 0) ||
            !directed.gen_ret_way(gen_dir, 400) ||
            !directed.gen_straddle_jal(gen_dir, "straddle_chain", 5, 1, 300) ||
            !directed.gen_straddle_jal(gen_dir, "straddle_jal6", 6, 0, 300) ||
            !directed.gen_straddle_ring(gen_dir, 10) || !directed.gen_straddle_fall_ring(gen_dir, 10) ||
            !directed.gen_lb_stale_straddle(gen_dir, 8, 30, 25) ||
            !directed.gen_loop_two_window(gen_dir, 3, 300) ||
            !directed.gen_loop_three_window(gen_dir, 2, 158) ||
            !directed.gen_straddle_windows(gen_dir, "straddle_windows", 60, 400) ||
            !directed.gen_refill_windows(gen_dir, "refill_windows", 65536) ||
            !directed.gen_refill_calls(gen_dir, 400) || !directed.gen_exit_pair(gen_dir, 300, 5) ||
            !directed.gen_overlap_pair(gen_dir, 200))
          failure("setup", "a directed program was not written");
        foreach (branch_shapes[i])
          if (!directed.gen_branch_loop(gen_dir, $sformatf("cbr_loop%0d", branch_shapes[i]),
                                        branch_shapes[i], 4000) ||
              !directed.gen_branch_chain(gen_dir, $sformatf("bne_chain%0d", 2 << i), 2 << i,
                                         4000 / (2 << i)))
            failure("setup", "a block-rate program was not written");
`ifndef HF_BUILD_E
        foreach (ittage_trips[i])
          if (!directed.gen_indirect_loop(gen_dir, $sformatf("ind_loop%0d", ittage_trips[i]),
                                          ittage_trips[i], 500, 0) ||
              !directed.gen_indirect_loop(gen_dir, $sformatf("ind_own%0d", ittage_trips[i]),
                                          ittage_trips[i], 500, 1))
            failure("setup", "an indirect-jump program was not written");
`endif
      end
      begin
        hf_tb_directed directed = new();
        foreach (ind_loop_trips[i])
          if (!directed.gen_ind_loop(gen_dir, $sformatf("ind_loop_%0d", ind_loop_trips[i]),
                                     ind_loop_trips[i], 500))
            failure("setup", "an indirect-jump program was not written");
      end
      begin
        hf_tb_loops loops = new();
        if (!loops.gen_call(gen_dir, 1500) || !loops.gen_mismatch(gen_dir, 1000, 5) ||
            !loops.gen_straight(gen_dir, "lb_max_uops", 48, 200) ||
            !loops.gen_straight(gen_dir, "lb_over_uops", 49, 200) ||
            !loops.gen_chain(gen_dir, "lb_max_blocks", 16, 200) ||
            !loops.gen_chain(gen_dir, "lb_over_blocks", 17, 200) ||
            !loops.gen_straddle(gen_dir, 300) || !loops.gen_exit_overflow(gen_dir, 40) ||
            !loops.gen_edge_straddle(gen_dir, 20000) || !loops.gen_stale_body(gen_dir, 3000))
          failure("setup", "a loop program was not written");
`ifdef HF_BUILD_E
        // placed for the 16-byte windows of E
        if (!loops.gen_wrong_path_overflow(gen_dir, 200))
          failure("setup", "a loop program was not written");
`endif
      end
      // nests placed for the windows of E, written in both builds
      begin
        hf_tb_nest nest = new();
        if (!nest.gen_nest(gen_dir, NestLength))
          failure("setup", "a nested loop program was not written");
        for (int n = 1; n <= 16; n++)
          if (!nest.gen_random(gen_dir, $sformatf("lb_nest_fixed_%0d", n), hf_tb_nest::Fixed, n,
                               NestLength, NestSpanStart))
            failure("setup", "a nested loop program was not written");
        for (int n = 1; n <= 8; n++)
          if (!nest.gen_random(gen_dir, $sformatf("lb_nest_vary_%0d", n), hf_tb_nest::Varying,
                               100 + n, NestLength, NestSpanStart))
            failure("setup", "a nested loop program was not written");
        for (int n = 1; n <= 6; n++)
          if (!nest.gen_random(gen_dir, $sformatf("lb_nest_over_%0d", n), hf_tb_nest::Overflow,
                               200 + n, NestLength, NestSpanStart))
            failure("setup", "a nested loop program was not written");
        foreach (nest_kinds[k])
          for (int n = 1; n <= nest_kind_starts[k]; n++)
            if (!nest.gen_shaped(gen_dir, $sformatf("lb_nest_%s_%0d", nest_kinds[k], n),
                                 hf_tb_nest::shape_t'(k), n, 300 + 100 * k + n, NestLength,
                                 NestSpanStart))
              failure("setup", "a nested loop program was not written");
        for (int n = 1; n <= 8; n++)
          if (!nest.gen_random(gen_dir, $sformatf("lb_nest_cross_%0d", n),
                               n <= 4 ? hf_tb_nest::Straddled : hf_tb_nest::StraddledOver,
                               1100 + n, NestLength, NestSpanStart))
            failure("setup", "a nested loop program was not written");
      end
      begin
        hf_tb_straddle edges = new();
        if (!edges.gen_edge_loop(gen_dir, 6000))
          failure("setup", "a straddle program was not written");
        foreach (fault_call_fillers[i])
          if (!edges.gen_fault_call(gen_dir, $sformatf("fault_call_%0d", fault_call_fillers[i]),
                                    fault_call_fillers[i]))
            failure("setup", "a straddle program was not written");
        for (int n = 1; n <= EdgeStarts; n++)
          if (!edges.gen_edge_random(gen_dir, $sformatf("edge_random_%0d", n), n, 6000))
            failure("setup", "a random straddle loop was not written");
        foreach (page_call_seeds[i])
          if (!edges.gen_page_calls(gen_dir, $sformatf("page_calls_%0d", page_call_seeds[i]),
                                    page_call_seeds[i], 3))
            failure("setup", "a page-call program was not written");
      end
      finish_test();
    end else begin
      run_test();
    end
  end

endmodule
