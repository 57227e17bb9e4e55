// Micro-op cache set of a block from its start address bits above the parcel bit: the window's
// set with the start parcel's pair folded into its low bits, so that the blocks of one window
// spread over several sets. Parcels 0 and 1 share a pair, which keeps a line filled after a
// straddle in the set of a lookup at parcel 1.
function automatic [`HF_UC_SET_W-1:0] uc_set;
  input [`HF_UC_SET_W+`HF_WIN_OFF_W-1:2] va;
  begin
    uc_set = va[`HF_UC_SET_W+`HF_WIN_OFF_W-1:`HF_WIN_OFF_W] ^
        {{(`HF_UC_SET_W - `HF_WIN_OFF_W + 2) {1'b0}}, va[`HF_WIN_OFF_W-1:2]};
  end
endfunction
