`include "hf_defs.vh"

// +mem=<file>            $readmemh image of 128-bit words from 0x80000000
// +axi_lat_max=<n>       largest delay in cycles from AR acceptance to the first R beat (default 16)
// +axi_lat_min=<n>       smallest such delay (default 0)
// +axi_arready_pct=<p>   percentage of cycles with ARREADY high (default 70)
// +axi_align=1           time a burst accepted during a rename stall so that, alone on the
//                        R channel, its last beat comes within two cycles of the stall's end
// +axi_err_page=<hex>    PA page (PA[43:12]) answered with SLVERR
// +axi_decerr_page=<hex> PA page answered with DECERR
module hf_tb_axi_l2 (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      s_axi_arvalid,
    output logic                      s_axi_arready,
    input  logic [  `HF_AXI_ID_W-1:0] s_axi_arid,
    input  logic [      `HF_PA_W-1:0] s_axi_araddr,
    input  logic [               7:0] s_axi_arlen,
    input  logic [               2:0] s_axi_arsize,
    input  logic [               1:0] s_axi_arburst,
    input  logic [               3:0] s_axi_arcache,
    input  logic [               2:0] s_axi_arprot,
    output logic                      s_axi_rvalid,
    input  logic                      s_axi_rready,
    output logic [  `HF_AXI_ID_W-1:0] s_axi_rid,
    output logic [`HF_AXI_DATA_W-1:0] s_axi_rdata,
    output logic [               1:0] s_axi_rresp,
    output logic                      s_axi_rlast
);
  import hf_tb_pkg::*;

  localparam int IDS = 1 << `HF_AXI_ID_W;
  localparam int BEATS = 4;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  logic [`HF_AXI_DATA_W-1:0] mem[MEM_WORDS];
  logic [1:0] page_resp[logic [31:0]];

  int lat_max = 16;
  int lat_min = 0;
  int arready_pct = 70;
  bit align_release = 0;

  // fetches of another address space than the current one read as zero after a switch
  int current_space = 0;
  bit poison_other_spaces = 0;
  int poisoned_bursts;
  int current_space_bursts;

  // burst table, one entry per id
  bit burst_poisoned[IDS];
  bit burst_busy[IDS];
  logic [`HF_PA_W-1:0] burst_addr[IDS];
  int burst_beat[IDS];
  longint burst_due[IDS];

  longint cycle;
  bit beat_pending;
  logic [`HF_AXI_ID_W-1:0] beat_id;

  // statistics read by tests
  int bursts_accepted;
  int beats_sent;
  int interleaved_beats;

  initial begin
    string mem_file;
    logic [31:0] page;
    foreach (mem[i]) mem[i] = '0;
    if ($value$plusargs("mem=%s", mem_file)) $readmemh(mem_file, mem);
    else $display("hf_tb_axi_l2: no +mem given, memory reads as zero");
    void'($value$plusargs("axi_lat_max=%d", lat_max));
    void'($value$plusargs("axi_lat_min=%d", lat_min));
    void'($value$plusargs("axi_arready_pct=%d", arready_pct));
    void'($value$plusargs("axi_align=%d", align_release));
    if ($value$plusargs("axi_err_page=%h", page)) page_resp[page] = RESP_SLVERR;
    if ($value$plusargs("axi_decerr_page=%h", page)) page_resp[page] = RESP_DECERR;
  end

  // error injection
  task automatic inject_error(input logic [31:0] page, input logic [1:0] resp);
    page_resp[page] = resp;
  endtask

  task automatic clear_errors();
    page_resp.delete();
  endtask

  function automatic logic [1:0] beat_resp(input logic [`HF_PA_W-1:0] addr);
    logic [63:0] prog_addr;
    logic [31:0] page;
    page = addr[`HF_PA_W-1:12];
    if (page_resp.exists(page)) return page_resp[page];
    if (!pa_to_prog(addr, prog_addr)) return RESP_DECERR;
    if (prog_addr - PROG_BASE >= 64'(MEM_WORDS) * 16) return RESP_DECERR;
    return RESP_OKAY;
  endfunction

  function automatic logic [`HF_AXI_DATA_W-1:0] beat_data(input logic [`HF_PA_W-1:0] addr);
    logic [63:0] prog_addr;
    longint index;
    if (!pa_to_prog(addr, prog_addr)) return '0;
    index = longint'((prog_addr - PROG_BASE) >> 4);
    if (index >= longint'(MEM_WORDS)) return '0;
    return mem[16'(index)];
  endfunction

  // The first beat is set one edge before it is seen and the last three edges after it.
  function automatic longint release_due(input longint due);
    longint ahead;
    ahead = longint'(rename_release_edge) + longint'($urandom_range(4)) - 6 -
        longint'(clock_edges + 1);
    return ahead >= 0 ? cycle + ahead : due;
  endfunction

  // random choice among bursts whose first beat is due
  function automatic int pick_burst();
    int ready_ids[$];
    for (int id = 0; id < IDS; id++)
    if (burst_busy[id] && burst_due[id] <= cycle) ready_ids.push_back(id);
    if (ready_ids.size() == 0) return -1;
    return ready_ids[$urandom_range(ready_ids.size()-1)];
  endfunction

  // model state uses blocking updates, so that a beat taken in this cycle frees its burst
  // for the choice below; the R outputs are registered
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (!rst_n) begin
      cycle = 0;
      beat_pending = 1'b0;
      foreach (burst_busy[i]) burst_busy[i] = 1'b0;
      s_axi_arready <= 1'b0;
      s_axi_rvalid <= 1'b0;
      s_axi_rid <= '0;
      s_axi_rdata <= '0;
      s_axi_rresp <= '0;
      s_axi_rlast <= 1'b0;
    end else begin
      int id;
      int beat;
      logic [`HF_PA_W-1:0] addr;
      cycle++;

      // committed stores of the program
      while (store_queue.size() > 0) begin
        hf_tb_store_t store;
        logic [63:0] offset;
        store  = store_queue.pop_front();
        offset = store.addr - PROG_BASE;
        if (offset < 64'(MEM_WORDS) * 16) mem[16'(offset>>4)][8*offset[3:0]+:8] = store.data;
      end

      // beat taken by the master
      if (beat_pending && s_axi_rready) begin
        beats_sent++;
        burst_beat[beat_id]++;
        if (burst_beat[beat_id] == BEATS) burst_busy[beat_id] = 1'b0;
        beat_pending = 1'b0;
      end

      // address channel
      if (s_axi_arvalid && s_axi_arready) begin
        burst_busy[s_axi_arid] = 1'b1;
        burst_addr[s_axi_arid] = s_axi_araddr;
        burst_beat[s_axi_arid] = 0;
        burst_due[s_axi_arid]  = cycle + longint'($urandom_range(lat_max, lat_min));
        if (align_release) burst_due[s_axi_arid] = release_due(burst_due[s_axi_arid]);
        burst_poisoned[s_axi_arid] = poison_other_spaces && space_of(s_axi_araddr) >= 0 &&
            space_of(s_axi_araddr) != current_space;
        if (burst_poisoned[s_axi_arid]) poisoned_bursts++;
        if (poison_other_spaces && space_of(s_axi_araddr) == current_space) current_space_bursts++;
        bursts_accepted++;
      end
      s_axi_arready <= $urandom_range(99) < arready_pct;

      // next beat, from any burst that is due
      if (!beat_pending) begin
        id = ($urandom_range(9) == 0) ? -1 : pick_burst();
        if (id >= 0) begin
          beat = burst_beat[id];
          addr = burst_addr[id] + `HF_PA_W'(beat * 16);
          for (int other = 0; other < IDS; other++)
          if (other != id && burst_busy[other] && burst_beat[other] > 0) begin
            interleaved_beats++;
            break;
          end
          beat_pending = 1'b1;
          beat_id = id[`HF_AXI_ID_W-1:0];
          s_axi_rvalid <= 1'b1;
          s_axi_rid <= id[`HF_AXI_ID_W-1:0];
          s_axi_rdata <= burst_poisoned[id] ? '0 : beat_data(addr);
          s_axi_rresp <= beat_resp(addr);
          s_axi_rlast <= beat == BEATS - 1;
        end else begin
          s_axi_rvalid <= 1'b0;
          s_axi_rlast  <= 1'b0;
        end
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  // protocol checks on the master
  property ar_field_ok;
    @(posedge clk) disable iff (!rst_n)
    s_axi_arvalid && s_axi_arready |->
      s_axi_arlen == 8'd3 && s_axi_arsize == 3'd4 && s_axi_arburst == 2'b01
      && s_axi_araddr[5:0] == 6'd0 && s_axi_arcache == 4'b0010 && s_axi_arprot == 3'b100;
  endproperty
  a_ar_fields :
  assert property (ar_field_ok)
  else
    $error(
        "hf_tb_axi_l2: bad AR fields len %0d size %0d burst %0d addr %h cache %b prot %b",
        s_axi_arlen,
        s_axi_arsize,
        s_axi_arburst,
        s_axi_araddr,
        s_axi_arcache,
        s_axi_arprot
    );

  a_ar_one_per_id :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_arvalid && s_axi_arready |-> !burst_busy[s_axi_arid])
  else $error("hf_tb_axi_l2: second burst on ARID %0d", s_axi_arid);

  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_arvalid && !s_axi_arready |=> s_axi_arvalid && $stable(
      s_axi_arid
  ) && $stable(
      s_axi_araddr
  ))
  else $error("hf_tb_axi_l2: AR withdrawn or changed before ARREADY");

  a_ar_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(s_axi_arvalid))
  else $error("hf_tb_axi_l2: ARVALID unknown");

  // one cycle of slack after reset, because RREADY may come from a flop
  a_rready :
  assert property (@(posedge clk) rst_n && $past(rst_n) |-> s_axi_rready)
  else $error("hf_tb_axi_l2: RREADY low out of reset");

  // a synchronous reset clears a registered ARVALID one cycle late
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && $past(!rst_n) |-> !s_axi_arvalid)
  else $error("hf_tb_axi_l2: ARVALID high in reset");

  // own R channel
  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid && $stable(
      s_axi_rid
  ) && $stable(
      s_axi_rdata
  ) && $stable(
      s_axi_rlast
  ))
  else $error("hf_tb_axi_l2: R beat changed before RREADY");

endmodule
