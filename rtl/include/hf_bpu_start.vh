// block-start arithmetic shared by F0 and F2; the including module declares
// VA_W and CFI_W

// A start formed by adding less than 2^46 to a base address overflowed 48 bits exactly
// when the sign flipped between base and result and the result's top two bits differ.
function overflow48;
  input base_msb;
  input [1:0] result_top;
  begin
    overflow48 = base_msb != result_top[1] && result_top[1] != result_top[0];
  end
endfunction

// targets formed by an adder, as opposed to indirect predictions
function relative;
  input taken;
  input [CFI_W-1:0] cfi;
  begin
    relative = !taken || cfi == `HF_CFI_BR || cfi == `HF_CFI_JAL || cfi == `HF_CFI_CALL;
  end
endfunction

// verilator lint_off UNUSEDSIGNAL
// the window offset bits are dropped
function [VA_W-1:0] next_window;
  input [VA_W-1:0] pc;
  begin
    next_window = {pc[VA_W-1:`HF_WIN_OFF_W] + 1'b1, {`HF_WIN_OFF_W{1'b0}}};
  end
endfunction
// verilator lint_on UNUSEDSIGNAL
