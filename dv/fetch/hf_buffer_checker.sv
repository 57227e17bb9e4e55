`include "hf_defs.vh"

module hf_buffer_checker #(
    parameter FB_DEPTH = 4,
    parameter FB_W = 2
) (
    input wire clk,
    input wire rst_n,
    input wire new_alloc,
    input wire [`HF_FTQ_PTR_W-1:0] fq_ptr,
    input wire [FB_W-1:0] head_next,
    input wire [2:0] kept,
    input wire [FB_W-1:0] fb_head,
    input wire [2:0] fb_count,
    input wire [FB_DEPTH*`HF_FTQ_PTR_W-1:0] fb_ptrs,
    input wire [FB_DEPTH:0] survive_is
);

  // slots are named by the low bits of the FTQ pointer
  initial begin
    if (`HF_FTQ_DEPTH % FB_DEPTH != 0)
      $fatal(1, "FTQ depth is not a multiple of the fetch buffer depth");
  end

  a_alloc_after_survivors :
  assert property (@(posedge clk) disable iff (!rst_n)
      new_alloc && kept != 3'd0 |-> fq_ptr[FB_W-1:0] == FB_W'(head_next + kept[FB_W-1:0]))
  else
    $error(
        "fetch buffer: block %h allocated after %0d survivors from slot %0d",
        fq_ptr,
        kept,
        head_next
    );

  // a redirect drops a suffix of the buffer, so exactly one survivor count holds
  a_drop_suffix :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(survive_is));

  genvar g;
  generate
    for (g = 0; g < FB_DEPTH; g = g + 1) begin : g_slot
      wire [FB_W-1:0] offset = FB_W'(g) - fb_head;
      a_slot_of_pointer :
      assert property (@(posedge clk) disable iff (!rst_n)
          {1'b0, offset} < fb_count |-> fb_ptrs[g*`HF_FTQ_PTR_W+:FB_W] == FB_W'(g));
    end
  endgenerate

endmodule
