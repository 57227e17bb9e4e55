// return-stack push and pop of an exit kind
function [1:0] stack_op;
  input [`HF_CFI_W-1:0] k;
  begin
    stack_op = {k == `HF_CFI_CALL || k == `HF_CFI_ICALL, k == `HF_CFI_RET};
  end
endfunction
