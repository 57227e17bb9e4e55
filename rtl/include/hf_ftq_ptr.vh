// ftq pointer a is younger than b; the wrap bits decide which index range is newer
function younger;
  input [`HF_FTQ_PTR_W-1:0] a;
  input [`HF_FTQ_PTR_W-1:0] b;
  begin
    if (a[`HF_FTQ_PTR_W-1] != b[`HF_FTQ_PTR_W-1]) begin
      younger = a[`HF_FTQ_IDX_W-1:0] < b[`HF_FTQ_IDX_W-1:0];
    end else begin
      younger = a[`HF_FTQ_IDX_W-1:0] > b[`HF_FTQ_IDX_W-1:0];
    end
  end
endfunction
