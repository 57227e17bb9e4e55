`include "hf_defs.vh"

// blocks delivered from the micro-op cache leave the icache, ITLB, predecode and decoders idle
module hf_uc_power_checker (
    input logic clk,
    input logic rst_n,
    input logic rd_valid,
    input logic rd_all,
    input logic rd_keep,
    input logic rd_flush_self,
    input logic [`HF_FTQ_PTR_W-1:0] rd_ptr,
    input logic alloc_fire,
    input logic [`HF_FTQ_PTR_W-1:0] alloc_ptr,
    input logic if1_valid,
    input logic if1_uc,
    input logic [`HF_FTQ_PTR_W-1:0] if1_ptr,
    input logic [`HF_IC_WAYS-1:0] ic_tag_read,
    input logic [2*`HF_IC_WAYS-1:0] ic_data_read,
    input logic ic_probe,
    input logic ic_reread,
    input logic tlb_lk_valid,
    input logic stage_valid,
    input logic [`HF_FTQ_PTR_W-1:0] stage_ptr,
    input logic uc_pop,
    input logic uc_write,
    input logic pdec_accept,
    input logic [`HF_FTQ_PTR_W-1:0] pdec_ptr,
    input logic ibuf_write,
    input logic [`HF_FTQ_PTR_W-1:0] ibuf_ptr,
    input logic [`HF_DEC_W-1:0] d1_valid,
    input logic [`HF_DEC_W*`HF_FTQ_PTR_W-1:0] d1_ptr,
    input logic [`HF_DEC_W-1:0] d1_live,
    input logic pd_pw_valid,
    input logic uw_valid,
    input logic be_redirect,
    input logic fetch_take
);

  localparam int PTR_W = `HF_FTQ_PTR_W;
  localparam int LANES = `HF_DEC_W;

  function automatic bit younger(logic [PTR_W-1:0] a, logic [PTR_W-1:0] b);
    return a[PTR_W-1] != b[PTR_W-1] ? a[PTR_W-2:0] < b[PTR_W-2:0] : a[PTR_W-2:0] > b[PTR_W-2:0];
  endfunction

  function automatic bit dropped(logic [PTR_W-1:0] p);
    return rd_valid && (rd_all || younger(p, rd_ptr) || (p == rd_ptr && (rd_flush_self || !rd_keep)));
  endfunction

  // blocks held in the delivery stage or already delivered from the micro-op cache
  logic [2**PTR_W-1:0] delivered;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      delivered <= '0;
    end else begin
      for (int p = 0; p < 2 ** PTR_W; p++) begin
        if (dropped(PTR_W'(p)) || (alloc_fire && alloc_ptr == PTR_W'(p))) delivered[p] <= 1'b0;
      end
      if (uc_pop) delivered[stage_ptr] <= 1'b1;
    end
  end

  function automatic bit from_cache(logic [PTR_W-1:0] p);
    return delivered[p] || (stage_valid && stage_ptr == p);
  endfunction

  logic d1_ok;
  always_comb begin
    d1_ok = 1'b1;
    for (int k = 0; k < LANES; k++)
    if (d1_valid[k] && from_cache(d1_ptr[PTR_W*k+:PTR_W])) d1_ok = 1'b0;
  end

  // array reads of a fetch: every tag way unless a prefetch probes, data ways unless a reread
  wire tag_fetch = |ic_tag_read && !ic_probe;
  wire data_fetch = |ic_data_read && !ic_reread;

  a_hit_no_icache :
  assert property (@(posedge clk) disable iff (!rst_n)
      if1_valid && if1_uc |-> !tag_fetch && !data_fetch && !tlb_lk_valid);
  a_delivered_no_icache :
  assert property (@(posedge clk) disable iff (!rst_n) tag_fetch |-> !from_cache(if1_ptr));
  a_data_with_tags :
  assert property (@(posedge clk) disable iff (!rst_n) data_fetch |-> tag_fetch);
  a_delivered_no_predecode :
  assert property (@(posedge clk) disable iff (!rst_n) pdec_accept |-> !from_cache(pdec_ptr));
  a_delivered_no_ibuf :
  assert property (@(posedge clk) disable iff (!rst_n) ibuf_write |-> !from_cache(ibuf_ptr));
  a_delivered_no_decoder :
  assert property (@(posedge clk) disable iff (!rst_n) d1_ok);

  // The two writers of the queue and of the ftq branch positions never meet. In E the write
  // queue's blocks follow D1's lanes in one write, which its own checker covers.
  a_one_queue_writer :
  assert property (@(posedge clk) disable iff (!rst_n)
      `HF_LB_UOPS == 0 |-> !(uc_write && |d1_live));
  a_one_position_writer :
  assert property (@(posedge clk) disable iff (!rst_n) !(pd_pw_valid && uw_valid));

  // the FTQ is rewound a cycle after a backend redirect, so fetch takes nothing from it before
  a_no_take_on_backend_redirect :
  assert property (@(posedge clk) disable iff (!rst_n) be_redirect |-> !fetch_take);

  c_hit_delivered :
  cover property (@(posedge clk) disable iff (!rst_n) uc_pop);

endmodule

// Array enables of the icache, the ITLB lookup enable and the decoder input
// registers are named here, so a restaging of those registers changes only
// the lines below.
module uc_power_bind;
  bind hf_ifu hf_uc_power_checker u_uc_power_checker (
      .clk(clk),
      .rst_n(rst_n),
      .rd_valid(drop_valid),
      .rd_all(drop_all),
      .rd_keep(drop_keep),
      .rd_flush_self(drop_self),
      .rd_ptr(drop_ptr),
      .alloc_fire(alloc_valid && alloc_ready),
      .alloc_ptr(alloc_ptr),
      .if1_valid(u_fetch.u_issue.if1_valid_reg),
      .if1_uc(u_fetch.if1_uc),
      .if1_ptr(u_fetch.if1_ptr_reg),
      .ic_tag_read({
        u_fetch.u_icache.g_way[3].u_tag.en && !u_fetch.u_icache.g_way[3].u_tag.we,
        u_fetch.u_icache.g_way[2].u_tag.en && !u_fetch.u_icache.g_way[2].u_tag.we,
        u_fetch.u_icache.g_way[1].u_tag.en && !u_fetch.u_icache.g_way[1].u_tag.we,
        u_fetch.u_icache.g_way[0].u_tag.en && !u_fetch.u_icache.g_way[0].u_tag.we
      }),
      .ic_data_read({
        u_fetch.u_icache.g_way[3].u_data_hi.en && !u_fetch.u_icache.g_way[3].u_data_hi.we,
        u_fetch.u_icache.g_way[2].u_data_hi.en && !u_fetch.u_icache.g_way[2].u_data_hi.we,
        u_fetch.u_icache.g_way[1].u_data_hi.en && !u_fetch.u_icache.g_way[1].u_data_hi.we,
        u_fetch.u_icache.g_way[0].u_data_hi.en && !u_fetch.u_icache.g_way[0].u_data_hi.we,
        u_fetch.u_icache.g_way[3].u_data_lo.en && !u_fetch.u_icache.g_way[3].u_data_lo.we,
        u_fetch.u_icache.g_way[2].u_data_lo.en && !u_fetch.u_icache.g_way[2].u_data_lo.we,
        u_fetch.u_icache.g_way[1].u_data_lo.en && !u_fetch.u_icache.g_way[1].u_data_lo.we,
        u_fetch.u_icache.g_way[0].u_data_lo.en && !u_fetch.u_icache.g_way[0].u_data_lo.we
      }),
      .ic_probe(u_fetch.u_icache.rd_probe),
      .ic_reread(u_fetch.u_icache.reread),
      .tlb_lk_valid(u_fetch.u_itlb.lk_valid),
      .stage_valid(uc_busy),
      .stage_ptr(u_uopc.u_deliver.ptr_reg),
      .uc_pop(uc_pop),
      .uc_write(u_uopc.uc_write),
      .pdec_accept(u_pdec.accept),
      .pdec_ptr(fp_ptr),
      .ibuf_write(u_uopc.u_ibuf.write),
      .ibuf_ptr(pd_ptr),
      .d1_valid(u_uopc.u_ibuf.d1_valid_reg),
      .d1_ptr(u_uopc.u_ibuf.d1_ptr_reg),
      .d1_live(u_uopc.d1_live),
      .pd_pw_valid(pd_pw_valid),
      .uw_valid(uw_valid),
      .be_redirect(s_redirect_valid),
      .fetch_take(fq_valid && fq_ready)
  );
endmodule
