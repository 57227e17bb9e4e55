// Pointers are ordered by their distance from a base pointer, normally the train pointer. A
// full queue puts the enqueue pointer one lap ahead of it, where the wrap-bit compare cannot tell
// the order.
function [`HF_FTQ_IDX_W:0] lap_distance;
  input [`HF_FTQ_PTR_W-1:0] ptr;
  input [`HF_FTQ_PTR_W-1:0] base;
  localparam [`HF_FTQ_IDX_W:0] LAP = `HF_FTQ_DEPTH;
  begin
    if (ptr[`HF_FTQ_PTR_W-1] == base[`HF_FTQ_PTR_W-1]) begin
      lap_distance = {1'b0, ptr[`HF_FTQ_IDX_W-1:0]} - {1'b0, base[`HF_FTQ_IDX_W-1:0]};
    end else begin
      lap_distance = {1'b0, ptr[`HF_FTQ_IDX_W-1:0]} + LAP - {1'b0, base[`HF_FTQ_IDX_W-1:0]};
    end
  end
endfunction
