// the including module's redirect inputs decide; hf_ftq_ptr.vh must come first
function dropped;
  input [`HF_FTQ_PTR_W-1:0] ptr;
  begin
    dropped = rd_valid && (rd_all || younger(ptr, rd_ptr) ||
                           (ptr == rd_ptr && (rd_flush_self || !rd_keep)));
  end
endfunction
